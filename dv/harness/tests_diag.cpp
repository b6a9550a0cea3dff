// Downlink spread tests that need each block's own Gram diagonal
#include "tests_diag.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "lm_regs.h"
#include "spread_outcome.h"
#include "tests.h"
#include "tests_abort.h"

namespace {

// Every downlink block has layer 0 and one copy layer, and the copy layer changes from block to
// block, so a block handed any other block's diagonal sees a strong layer where its own is faint.
constexpr int kAntennas = 32;
constexpr int kLayers = 8;
constexpr int kRescuedDivisor = 16;
constexpr int kSpreadDivisor = 64;
constexpr double kSpreadLoadingLog2 = -17.5;
constexpr int kFaintSourceDivisor = 64;
constexpr int kFaintCopyDivisor = 512;

// Blocks whose weak mask must change when the spread test is given the previous block's diagonal.
// The stimulus below gives 51 of 76 with seed 41, all of the rescued copies after their first
// block and every excluded copy that follows a faint block.
constexpr int kMinSensitiveBlocks = 45;

constexpr uint64_t kWaitLimit = 400000;

class CopyLayers {
 public:
  int take() {
    int layer = next_;
    next_ = next_ % (kLayers - 1) + 1;
    return layer;
  }
  int peek() const { return next_; }

 private:
  int next_ = 1;
};

int16_t random_sample(Bench &bench, int divisor) {
  return static_cast<int16_t>(bench.uniform(-20000, 20000) / divisor);
}

void random_block(Bench &bench, ChannelBlock &block) {
  std::memset(&block, 0, sizeof block);
  for (int a = 0; a < kAntennas; ++a)
    for (int j = 0; j < kLayers; ++j)
      for (int part = 0; part < 2; ++part) block.h[a][j][part] = random_sample(bench, 1);
}

// Layer copy is exactly layer 0 over the divisor, with layer 0 on a grid of the divisor
void copy_block(Bench &bench, ChannelBlock &block, int copy, int divisor) {
  random_block(bench, block);
  int grid = std::max(16, divisor);
  int reach = 32767 / grid;
  for (int a = 0; a < kAntennas; ++a) {
    for (int part = 0; part < 2; ++part) {
      int base = grid * bench.uniform(-reach, reach);
      block.h[a][0][part] = static_cast<int16_t>(base);
      block.h[a][copy][part] = static_cast<int16_t>(base / divisor);
    }
  }
}

// Independent layers, all faint but one, with layer 0 and the given layer fainter still
void faint_block(Bench &bench, ChannelBlock &block, int faint) {
  random_block(bench, block);
  int strong = faint % (kLayers - 1) + 1;
  for (int a = 0; a < kAntennas; ++a) {
    for (int j = 0; j < kLayers; ++j) {
      if (j == strong) continue;
      int divisor = j == 0 || j == faint ? kFaintCopyDivisor : kFaintSourceDivisor;
      for (int part = 0; part < 2; ++part) block.h[a][j][part] = random_sample(bench, divisor);
    }
  }
}

void relabel(Env &env, Job &job, const std::string &kind) {
  job.descriptor = encode_descriptor(job.config);
  job.symbols = make_symbols(env.bench, job.config, job.channel, stream_options(job.config));
  job.label = kind + ", " + job.config.text();
}

// ZF copies over 16, which fail the first attempt and are rescued by one retry. With its own
// diagonal every copy column stays live.
Job &rescued_job(Env &env, CopyLayers &layers, int nb, int nsc, int nsym, int nt) {
  JobConfig config = shape(DIR_DOWNLINK, ALG_ZF, kAntennas, kLayers, nb, nsc, nsym, nt);
  Job &job = env.make_job(config, {}, stream_options(config));
  for (ChannelBlock &block : job.channel) copy_block(env.bench, block, layers.take(), kRescuedDivisor);
  relabel(env, job, "rescued copies");
  return job;
}

// RZF at 2^-17.5 of the largest diagonal. Even blocks hold copies over 64, most of which the
// spread test excludes. Odd blocks are faint blocks whose faintest layers are layer 0 and the next
// block's copy layer, so that the next block would keep its copy with their diagonal.
Job &spread_job(Env &env, CopyLayers &layers, int nb, int nsc, int nsym, int nt) {
  JobConfig config = shape(DIR_DOWNLINK, ALG_RZF, kAntennas, kLayers, nb, nsc, nsym, nt);
  Job &job = env.make_job(config, {}, stream_options(config));
  double largest = 0.0;
  for (size_t b = 0; b < job.channel.size(); ++b) {
    ChannelBlock &block = job.channel[b];
    if (b % 2 == 0)
      copy_block(env.bench, block, layers.take(), kSpreadDivisor);
    else
      faint_block(env.bench, block, layers.peek());
    for (int j = 0; j < kLayers; ++j) {
      double power = 0.0;
      for (int a = 0; a < kAntennas; ++a)
        for (int part = 0; part < 2; ++part) power += static_cast<double>(block.h[a][j][part]) * block.h[a][j][part];
      largest = std::max(largest, power);
    }
  }
  job.config.reg_term = static_cast<uint32_t>(std::max(1.0, std::round(largest * std::pow(2.0, kSpreadLoadingLog2))));
  relabel(env, job, "excluded copies between faint layers");
  return job;
}

Job &uplink_job(Env &env, int algorithm, int m, int k) {
  JobConfig config = shape(DIR_UPLINK, algorithm, m, k, 8, 16, 2, 2);
  return env.make_job(config, {}, stream_options(config));
}

// The spread test of a block with its own diagonal or that of another block of the same shape
SpreadOutcome block_outcome(const JobConfig &config, const ChannelBlock &block, const ChannelBlock &diagonal,
                            int diagonal_s) {
  return spread_outcome(block.h, config.m, config.k, config.algorithm, config.noise_var, config.reg_term, diagonal.h,
                        diagonal_s);
}

// Counts the downlink blocks whose weak mask changes when the spread test takes the previous
// block's diagonal, both in the block's own scale and in that of the previous block
class Sensitivity {
 public:
  explicit Sensitivity(Env &env) : env_(env) {}

  void add(const Job &job, const Job *before) {
    const JobConfig &config = job.config;
    int changed = 0, retried = 0, excluded = 0;
    for (size_t b = 0; b < job.channel.size(); ++b) {
      const ChannelBlock &block = job.channel[b];
      SpreadOutcome own = block_outcome(config, block, block, -1);
      retried += own.retries > 0;
      excluded += own.weak != 0;
      if (config.algorithm == ALG_ZF && (own.retries != 1 || own.weak))
        env_.bench.fail("cover: rescued copy block " + std::to_string(b) + " of job " + std::to_string(job.ring_index) +
                        " has " + std::to_string(own.retries) + " retries and weak mask " + hex(own.weak) +
                        ", built for one retry and no weak layer");

      const ChannelBlock *previous = b ? &job.channel[b - 1] : before ? &before->channel.back() : nullptr;
      if (!previous) continue;
      if (before && !b && (before->config.m != config.m || before->config.k != config.k))
        env_.bench.fail("jobs " + std::to_string(before->ring_index) + " and " + std::to_string(job.ring_index) +
                        " differ in shape, so their blocks cannot be compared");
      const JobConfig &previous_config = b ? config : before->config;
      int previous_s = block_outcome(previous_config, *previous, *previous, -1).s;
      uint32_t in_own_scale = block_outcome(config, block, *previous, -1).weak;
      uint32_t in_previous_scale = block_outcome(config, block, *previous, previous_s).weak;
      ++pairs_;
      if (in_own_scale != own.weak) ++own_scale_;
      if (in_previous_scale != own.weak) ++previous_scale_;
      if (in_own_scale != own.weak && in_previous_scale != own.weak) ++changed;
    }
    changed_ += changed;
    std::printf("job %d (%s): %zu blocks, %d retried, %d with a weak layer, %d of them change with the previous "
                "block's diagonal\n",
                job.ring_index, job.label.c_str(), job.channel.size(), retried, excluded, changed);
  }

  void require(int least) {
    std::printf("%d of %d blocks change their weak mask with the previous block's diagonal (%d in their own scale, "
                "%d in the previous block's), at least %d required\n",
                changed_, pairs_, own_scale_, previous_scale_, least);
    if (changed_ < least)
      env_.bench.fail("cover: only " + std::to_string(changed_) + " blocks depend on their own diagonal, " +
                      std::to_string(least) + " required");
  }

 private:
  Env &env_;
  int pairs_ = 0;
  int changed_ = 0;
  int own_scale_ = 0;
  int previous_scale_ = 0;
};

// Running

void submit(Env &env, const std::vector<Job *> &jobs) {
  submit_and_fetch(env, jobs);
  for (Job *job : jobs) env.stream(*job, 0.0, 0.1);
}

uint32_t progress_of(Env &env, const Job &job) {
  uint32_t progress = env.driver.read(LM_REG_PROGRESS);
  if (!(progress & LM_PROGRESS_VALID) || LM_PROGRESS_JOB(progress) != static_cast<uint32_t>(job.job_number()))
    env.bench.fail("PROGRESS " + hex(progress, 8) + " does not name job " + std::to_string(job.job_number()));
  return progress;
}

template <typename Done>
void wait_for(Env &env, const std::string &what, Done done) {
  uint64_t deadline = env.bench.cycle() + kWaitLimit;
  while (!done()) {
    if (env.bench.cycle() > deadline) env.bench.fail("timed out waiting for " + what);
    env.bench.ticks(16);
    env.driver.service();
  }
}

void abort_job(Env &env, const Job &job, const char *when) {
  std::printf("abort of job %d %s at cycle %llu, PROGRESS 0x%08x, RETRY_COUNT %u\n", job.job_number(), when,
              static_cast<unsigned long long>(env.bench.cycle()), env.driver.read(LM_REG_PROGRESS),
              env.driver.read(LM_REG_RETRY_COUNT));
  env.driver.write(LM_REG_ABORT, LM_ABORT(job.job_number()));
  env.outcomes[static_cast<uint32_t>(job.ring_index)] = lm::kStatusAborted;
}

void next_epoch(Env &env) {
  env.next_batch();
  env.driver.write(LM_REG_COUNTER_CLEAR, 1);
}

}  // namespace

void test_dlcol_own_diag(Env &env) {
  busy_traffic(env, 0.8);
  env.reset(10);
  env.start();
  CopyLayers layers;
  Sensitivity sensitivity(env);
  const uint32_t kLive = LM_FLAG_SHORT | LM_FLAG_MISSING | LM_FLAG_DEAD;

  // Uplink and downlink jobs back to back
  Job &up = uplink_job(env, ALG_MMSE, kAntennas, kLayers);
  Job &rescued = rescued_job(env, layers, 4, 16, 4, 2);
  Job &narrow_up = uplink_job(env, ALG_ZF, 16, 4);
  Job &spread = spread_job(env, layers, 4, 16, 4, 2);
  Job &rescued_after = rescued_job(env, layers, 4, 12, 2, 1);
  Job &spread_after = spread_job(env, layers, 4, 16, 2, 1);
  submit(env, {&up, &rescued, &narrow_up, &spread, &rescued_after, &spread_after});
  env.finish(kWaitLimit);
  lm::Expected want = env.check_all();
  expect_status(env, want, up, lm::kStatusOk, 0, kLive);
  expect_status(env, want, rescued, lm::kStatusOk, LM_FLAG_RETRIED, kLive | LM_FLAG_WEAK);
  expect_status(env, want, spread, lm::kStatusOk, LM_FLAG_WEAK, kLive);
  expect_status(env, want, rescued_after, lm::kStatusOk, LM_FLAG_RETRIED, kLive | LM_FLAG_WEAK);
  sensitivity.add(rescued, nullptr);
  sensitivity.add(spread, nullptr);
  sensitivity.add(rescued_after, &spread);
  sensitivity.add(spread_after, &rescued_after);

  // Abort of a job of 64 blocks while its third time block waits in the weight path for a bank.
  // Its stream stops inside the first time block, so both banks stay taken.
  next_epoch(env);
  Job &cut = rescued_job(env, layers, 2, 32, 8, 2);
  Job &behind = rescued_job(env, layers, 4, 16, 4, 2);
  Job &up_behind = uplink_job(env, ALG_MMSE, kAntennas, kLayers);
  Job &spread_behind = spread_job(env, layers, 4, 16, 4, 2);
  Job &rescued_last = rescued_job(env, layers, 4, 16, 2, 2);
  uint64_t stop = env.source.accepted() + static_cast<uint64_t>(cut.config.nsc + 4);
  env.source.pause_after(stop);
  submit(env, {&cut, &behind, &up_behind, &spread_behind, &rescued_last});
  wait_for(env, "two full banks of the job to abort", [&] {
    return env.source.accepted() >= stop && LM_PROGRESS_TBS(progress_of(env, cut)) >= 2;
  });
  env.bench.ticks(2000);
  uint32_t progress = progress_of(env, cut);
  if (LM_PROGRESS_TBS(progress) >= static_cast<uint32_t>(cut.config.ntb()))
    env.bench.fail("cover: every time block of the job to abort is built, PROGRESS " + hex(progress, 8));
  abort_job(env, cut, "with its third time block in the weight path");
  size_t cut_taken = static_cast<size_t>(cut.config.nsc + 4);
  env.stream_ends[static_cast<uint32_t>(cut.ring_index)] = static_cast<int64_t>(cut_taken);
  env.source.pause_after(UINT64_MAX);
  env.finish(kWaitLimit);
  want = env.check_all();
  expect_status(env, want, cut, lm::kStatusAborted, 0, 0);
  expect_status(env, want, behind, lm::kStatusOk, LM_FLAG_RETRIED, kLive | LM_FLAG_WEAK);
  expect_status(env, want, spread_behind, lm::kStatusOk, LM_FLAG_WEAK, kLive);
  // Its stream stopped on an RE boundary, and the rest, sent after the abort, is discarded
  CancelledOutputs cut_outputs = check_cut_outputs(env, cut, cut_taken, cut_taken);
  if (!cut_outputs.normal) env.bench.fail("cover: the aborted job gave no computed beat before the abort");
  sensitivity.add(behind, nullptr);
  sensitivity.add(spread_behind, nullptr);
  sensitivity.add(rescued_last, &spread_behind);

  // Abort as soon as two blocks of a job have been decomposed, before its first time block is built
  next_epoch(env);
  Job &early = rescued_job(env, layers, 2, 16, 4, 2);
  Job &after_early = rescued_job(env, layers, 4, 16, 4, 2);
  Job &spread_early = spread_job(env, layers, 4, 16, 2, 1);
  Job &up_last = uplink_job(env, ALG_ZF, 16, 4);
  submit(env, {&early, &after_early, &spread_early, &up_last});
  wait_for(env, "two retried blocks of the job to abort", [&] { return env.driver.read(LM_REG_RETRY_COUNT) >= 2; });
  progress = progress_of(env, early);
  if (progress & LM_PROGRESS_FIRST_TB)
    env.bench.fail("cover: the first time block of the job to abort is already built, PROGRESS " + hex(progress, 8));
  abort_job(env, early, "before its first time block is built");
  env.finish(kWaitLimit);
  want = env.check_all();
  expect_status(env, want, early, lm::kStatusAborted, 0, 0);
  expect_status(env, want, after_early, lm::kStatusOk, LM_FLAG_RETRIED, kLive | LM_FLAG_WEAK);
  expect_status(env, want, spread_early, lm::kStatusOk, LM_FLAG_WEAK, kLive);
  check_cancelled(env, early, true);
  sensitivity.add(after_early, nullptr);
  sensitivity.add(spread_early, &after_early);

  // A stream that ends after 3 of 8 symbols, held there until two time blocks are built, so the
  // cancel finds the rest of the job in the weight path
  next_epoch(env);
  Job &cut_short = rescued_job(env, layers, 2, 16, 8, 2);
  cut_short.symbols.resize(3);
  Job &after_short = rescued_job(env, layers, 4, 16, 4, 2);
  Job &spread_short = spread_job(env, layers, 4, 16, 4, 2);
  uint64_t short_end = env.source.accepted() + 3u * static_cast<uint64_t>(cut_short.config.nsc);
  env.source.pause_after(short_end);
  submit(env, {&cut_short});
  wait_for(env, "two full banks of the short job", [&] {
    return env.source.accepted() >= short_end && LM_PROGRESS_TBS(progress_of(env, cut_short)) >= 2;
  });
  std::printf("stream of job %d ends after 3 symbols at cycle %llu, PROGRESS 0x%08x\n", cut_short.job_number(),
              static_cast<unsigned long long>(env.bench.cycle()), env.driver.read(LM_REG_PROGRESS));
  env.source.pause_after(UINT64_MAX);
  submit(env, {&after_short, &spread_short});
  env.finish(kWaitLimit);
  want = env.check_all();
  expect_status(env, want, cut_short, lm::kStatusOk, LM_FLAG_SHORT | LM_FLAG_RETRIED, LM_FLAG_MISSING | LM_FLAG_WEAK);
  expect_status(env, want, after_short, lm::kStatusOk, LM_FLAG_RETRIED, kLive | LM_FLAG_WEAK);
  expect_status(env, want, spread_short, lm::kStatusOk, LM_FLAG_WEAK, kLive);
  sensitivity.add(after_short, nullptr);
  sensitivity.add(spread_short, &after_short);

  sensitivity.require(kMinSensitiveBlocks);
}
