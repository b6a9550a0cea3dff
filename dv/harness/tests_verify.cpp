// Top-level tests of the block as its user sees it
#include "tests_verify.h"

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "lm_regs.h"
#include "tests.h"

namespace {

constexpr uint64_t kHangCycles = 150000;

void wait_first_time_block(Env &env, const Job &job) {
  uint64_t deadline = env.bench.cycle() + kHangCycles;
  for (;;) {
    uint32_t progress = env.driver.read(LM_REG_PROGRESS);
    if ((progress & LM_PROGRESS_FIRST_TB) && (progress & LM_PROGRESS_VALID) &&
        LM_PROGRESS_JOB(progress) == static_cast<uint32_t>(job.job_number()))
      return;
    if (env.bench.cycle() > deadline)
      env.bench.fail("first time block of job " + std::to_string(job.ring_index) + " not ready, PROGRESS " +
                     hex(progress, 8));
  }
}

// Narrow frequency blocks at the line rate

constexpr double kLinePeriod = 3.8;
constexpr int kNarrowSubcarriers = 48;
constexpr int kNarrowSymbols = 3;

// A load takes 36 + S cycles from its request to its last word, S being the
// delay of the swap-done pulse, and a visit that filters for fewer cycles
// lasts as long as its load
constexpr int kSwapDoneDelay = 4;
constexpr int kLoadCycles = 36 + kSwapDoneDelay;
constexpr int kLoadWords = 32;

// An RE counts as waiting for the filter when it arrived this much earlier
// than it could have left without queueing
constexpr uint64_t kWaitMargin = 4;

struct NarrowShape {
  int m;
  int k;
  int nb;
};

struct NarrowResult {
  NarrowShape shape;
  int per_re = 1;
  int visits = 0;
  int measured = 0;
  int stall_min = 0;
  int stall_median = 0;
  int stall_max = 0;
  int stall_bound = 0;
  int longest_visit = 0;
  int visit_bound = 0;
  uint64_t input_stalls = 0;
};

NarrowResult run_narrow(Env &env, const NarrowShape &narrow, std::vector<uint64_t> &accepted) {
  JobConfig config = shape(DIR_UPLINK, ALG_MMSE, narrow.m, narrow.k, narrow.nb, kNarrowSubcarriers, kNarrowSymbols,
                           kNarrowSymbols);
  Job &job = env.make_job(config, {}, stream_options(config));
  env.submit(job);
  env.driver.doorbell();
  env.driver.wait_fetched();

  size_t first_beat = accepted.size();
  size_t first_output = env.layer_sink.beats.size();
  env.stream(job, kLinePeriod, 0.0, true);
  wait_first_time_block(env, job);
  uint64_t stalls_before = env.source.stalls(PORT_ANTENNA);
  env.source.release();
  env.source.count_stalls(true);
  while (!env.source.idle()) env.bench.tick();
  env.source.count_stalls(false);
  env.finish(kHangCycles);

  // Arrival of each RE's last beat and departure of its layer beat
  NarrowResult result;
  result.shape = narrow;
  result.per_re = config.beats_per_re();
  result.input_stalls = env.source.stalls(PORT_ANTENNA) - stalls_before;
  size_t res = static_cast<size_t>(config.nsc * config.nsym);
  if (accepted.size() - first_beat != res * static_cast<size_t>(result.per_re))
    env.bench.fail("narrow nb " + std::to_string(narrow.nb) + ": " + std::to_string(accepted.size() - first_beat) +
                   " input beats taken for " + std::to_string(res) + " REs");
  std::vector<uint64_t> arrive(res), leave;
  for (size_t r = 0; r < res; ++r) arrive[r] = accepted[first_beat + (r + 1) * static_cast<size_t>(result.per_re) - 1];
  for (size_t i = first_output; i < env.layer_sink.beats.size(); ++i)
    if ((env.layer_sink.beats[i].user >> 8) == job.job_number()) leave.push_back(env.layer_sink.cycles[i]);
  if (leave.size() != res)
    env.bench.fail("narrow nb " + std::to_string(narrow.nb) + ": " + std::to_string(leave.size()) +
                   " layer beats for " + std::to_string(res) + " REs");

  // An RE that could have left before its predecessor did waited for the filter
  uint64_t latency = UINT64_MAX;
  for (size_t r = 0; r < res; ++r) latency = std::min(latency, leave[r] - arrive[r]);
  std::vector<bool> waited(res, false);
  for (size_t r = 1; r < res; ++r) waited[r] = arrive[r] + latency + kWaitMargin <= leave[r - 1];

  // A visit runs from its first RE's layer beat to the next visit's, and
  // counts when every RE after its first, and the next visit's first, waited
  int n = narrow.nb;
  int filter_cycles = n * result.per_re;
  result.visit_bound = std::max(filter_cycles, kLoadCycles);
  result.stall_bound = result.visit_bound - filter_cycles;
  std::vector<int> stalls;
  size_t visits = res / static_cast<size_t>(n);
  result.visits = static_cast<int>(visits);
  for (size_t v = 0; v + 1 < visits; ++v) {
    size_t first = v * static_cast<size_t>(n);
    size_t next = first + static_cast<size_t>(n);
    bool measured = true;
    for (size_t r = first + 1; r <= next; ++r) measured = measured && waited[r];
    if (!measured) continue;
    int length = static_cast<int>(leave[next] - leave[first]);
    result.longest_visit = std::max(result.longest_visit, length);
    stalls.push_back(length - filter_cycles);
  }
  result.measured = static_cast<int>(stalls.size());
  if (!stalls.empty()) {
    std::sort(stalls.begin(), stalls.end());
    result.stall_min = stalls.front();
    result.stall_median = stalls[stalls.size() / 2];
    result.stall_max = stalls.back();
  }
  std::printf("narrow M %d K %d nb %d: %d visits, %d measured, stall per boundary min %d median %d max %d "
              "(bound %d), longest visit %d cycles (bound %d), %llu input stall cycles, latency %llu\n",
              narrow.m, narrow.k, narrow.nb, result.visits, result.measured, result.stall_min, result.stall_median,
              result.stall_max, result.stall_bound, result.longest_visit, result.visit_bound,
              static_cast<unsigned long long>(result.input_stalls), static_cast<unsigned long long>(latency));
  return result;
}

}  // namespace

// Uplink jobs of one time block whose frequency blocks hold 1 to 16
// subcarriers, offered at the line rate once their weights are ready. With
// fewer filter cycles per visit than a load takes, the REs back up and the
// layer beats show the length of every visit.
void test_narrow_blocks(Env &env) {
  env.memory.timing.read_latency_min = 20;
  env.memory.timing.read_latency_max = 20;
  env.layer_sink.ready = 1.0;
  env.antenna_sink.ready = 1.0;
  env.reset(10);
  env.start();

  std::vector<uint64_t> accepted;
  auto model_accept = env.source.on_accept;
  env.source.on_accept = [&env, &accepted, model_accept](const Beat &beat) {
    model_accept(beat);
    accepted.push_back(env.bench.cycle());
  };

  const NarrowShape shapes[] = {{64, 16, 1}, {64, 16, 2}, {64, 16, 3}, {64, 16, 4},  {64, 16, 6}, {64, 16, 8},
                                {64, 16, 12}, {64, 16, 16}, {32, 4, 1}, {32, 4, 2}, {32, 4, 4},  {32, 4, 8}};
  std::vector<NarrowResult> results;
  for (const NarrowShape &narrow : shapes) results.push_back(run_narrow(env, narrow, accepted));

  env.check_all();
  print_cycles(env);

  std::string failures;
  for (const NarrowResult &result : results) {
    const NarrowShape &narrow = result.shape;
    std::string name = "M " + std::to_string(narrow.m) + " nb " + std::to_string(narrow.nb);
    // The REs must back up whenever the line brings them faster than the load words alone can pass
    if (!result.measured && kLinePeriod * narrow.nb < kLoadWords)
      failures += "; " + name + ": no visit waited for the filter, so none was measured";
    if (result.measured && result.longest_visit > result.visit_bound)
      failures += "; " + name + ": a visit took " + std::to_string(result.longest_visit) + " cycles, over " +
                  std::to_string(result.visit_bound) + " (stall up to " + std::to_string(result.stall_max) +
                  " per boundary, bound " + std::to_string(result.stall_bound) + ")";
  }
  if (!failures.empty()) env.bench.fail("narrow blocks" + failures);
}

// APB write strobes, address bits [1:0], and the strobe rules of IRQ_STATUS,
// ABORT and COUNTER_CLEAR

namespace {

struct Writable {
  const char *name;
  uint32_t address;
  uint32_t mask;
  uint32_t reset;
};

// Read-write registers and their fields. CTRL comes last, once DESC_TAIL is back at 0.
const Writable kWritable[] = {
    {"DESC_BASE_LO", LM_REG_DESC_BASE_LO, 0xffffffc0u, 0}, {"DESC_BASE_HI", LM_REG_DESC_BASE_HI, 0xffu, 0},
    {"DESC_SIZE", LM_REG_DESC_SIZE, 0xfu, 0},              {"DESC_TAIL", LM_REG_DESC_TAIL, 0xffffu, 0},
    {"CPL_BASE_LO", LM_REG_CPL_BASE_LO, 0xffffffe0u, 0},   {"CPL_BASE_HI", LM_REG_CPL_BASE_HI, 0xffu, 0},
    {"CPL_SIZE", LM_REG_CPL_SIZE, 0xfu, 0},                {"CPL_TAIL", LM_REG_CPL_TAIL, 0xffffu, 0},
    {"IRQ_ENABLE", LM_REG_IRQ_ENABLE, 0x7u, 0},            {"IRQ_COAL_COUNT", LM_REG_IRQ_COAL_COUNT, 0xffu, 1},
    {"IRQ_COAL_TIMER", LM_REG_IRQ_COAL_TIMER, 0xffffffu, 0}, {"WDOG_LIMIT", LM_REG_WDOG_LIMIT, 0xffffffffu, 0},
    {"CTRL", LM_REG_CTRL, 0x1u, 0}};

uint32_t byte_mask(uint8_t strobe) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; ++byte)
    if ((strobe >> byte) & 1) mask |= 0xffu << (8 * byte);
  return mask;
}

uint32_t read_checked(Env &env, uint32_t address, const std::string &what) {
  uint32_t value = env.driver.read(address);
  if (env.driver.last_error()) env.bench.fail("PSLVERR reading " + what);
  return value;
}

void write_checked(Env &env, uint32_t address, uint32_t value, uint8_t strobe, const std::string &what) {
  env.driver.write(address, value, strobe);
  if (env.driver.last_error()) env.bench.fail("PSLVERR writing " + what);
}

void check_register_strobes(Env &env) {
  int writes = 0;
  for (const Writable &reg : kWritable) {
    for (uint8_t strobe = 0; strobe < 16; ++strobe) {
      uint32_t before = static_cast<uint32_t>(env.bench.rng()());
      uint32_t value = static_cast<uint32_t>(env.bench.rng()());
      if (reg.address == LM_REG_CTRL) {
        before = strobe & 1;
        value = ~before;
      }
      write_checked(env, reg.address, before, 0xf, reg.name);
      write_checked(env, reg.address, value, strobe, reg.name);
      uint32_t want = ((before & ~byte_mask(strobe)) | (value & byte_mask(strobe))) & reg.mask;
      uint32_t got = read_checked(env, reg.address, reg.name);
      if (got != want)
        env.bench.fail(std::string("MISMATCH ") + reg.name + " after " + hex(before, 8) + " then " + hex(value, 8) +
                       " with strobes " + hex(strobe, 1) + ": expected " + hex(want, 8) + " got " + hex(got, 8));
      ++writes;
    }
    write_checked(env, reg.address, reg.reset, 0xf, reg.name);
  }

  // Address bits [1:0] are ignored
  for (uint32_t low = 1; low < 4; ++low) {
    uint32_t id = read_checked(env, LM_REG_ID | low, "ID at " + hex(LM_REG_ID | low, 3));
    if (id != LM_ID_VALUE) env.bench.fail("MISMATCH ID read at " + hex(LM_REG_ID | low, 3) + ": got " + hex(id, 8));
    uint32_t value = 0x00a5c300u | (low << 4);
    std::string where = "IRQ_COAL_TIMER at " + hex(LM_REG_IRQ_COAL_TIMER | low, 3);
    write_checked(env, LM_REG_IRQ_COAL_TIMER | low, value, 0xf, where);
    uint32_t got = read_checked(env, LM_REG_IRQ_COAL_TIMER, "IRQ_COAL_TIMER");
    if (got != value)
      env.bench.fail("MISMATCH IRQ_COAL_TIMER written at " + hex(LM_REG_IRQ_COAL_TIMER | low, 3) + ": expected " +
                     hex(value, 8) + " got " + hex(got, 8));
  }
  write_checked(env, LM_REG_IRQ_COAL_TIMER, 0, 0xf, "IRQ_COAL_TIMER");
  std::printf("strobes: %d partial writes to %zu registers read back as expected\n", writes,
              sizeof kWritable / sizeof kWritable[0]);
}

// Beats of no job: the first carries a start of job for the given number, or none if it is negative
StreamSegment stray_segment(StreamPort port, int count, int job_number) {
  StreamSegment stray;
  stray.port = port;
  int lanes = port == PORT_ANTENNA ? kAntennaLanes : kLayerLanes;
  for (int i = 0; i < count; ++i) {
    Beat beat;
    beat.lanes.assign(static_cast<size_t>(lanes), 0x00010001u * static_cast<uint32_t>(i + 1));
    beat.last = i + 1 == count;
    beat.user = user_word(i == 0 && job_number >= 0 ? kUserStart : 0, std::max(job_number, 0));
    stray.beats.push_back(beat);
  }
  stray.label = "stray beats";
  return stray;
}

void expect_irq_status(Env &env, uint32_t want, const std::string &when) {
  uint32_t got = read_checked(env, LM_REG_IRQ_STATUS, "IRQ_STATUS") & 0x7u;
  if (got != want) env.bench.fail("MISMATCH IRQ_STATUS " + when + ": expected " + hex(want, 1) + " got " + hex(got, 1));
}

}  // namespace

void test_apb_strobes(Env &env) {
  env.memory.timing.read_latency_min = 6;
  env.memory.timing.read_latency_max = 20;
  env.layer_sink.ready = 0.8;
  env.antenna_sink.ready = 0.8;
  env.reset(10);
  check_register_strobes(env);

  // A job sets COMPLETE and TB_READY, which the driver leaves alone while polling
  env.start();
  env.driver.write(LM_REG_IRQ_ENABLE, 0);
  env.driver.poll(true);
  JobConfig small = shape(DIR_UPLINK, ALG_MMSE, 8, 2, 4, 8, 2, 2);
  Job &first = env.make_job(small, {}, stream_options(small));
  env.submit(first);
  env.driver.doorbell();
  env.driver.wait_fetched();
  env.stream(first);
  env.finish(kHangCycles);
  const uint32_t raised = LM_IRQ_COMPLETE | LM_IRQ_TB_READY;
  expect_irq_status(env, raised, "after one job");
  write_checked(env, LM_REG_IRQ_STATUS, 0xffffffffu, 0xe, "IRQ_STATUS");
  expect_irq_status(env, raised, "after a write of ones with the strobe of byte 0 low");
  write_checked(env, LM_REG_IRQ_STATUS, LM_IRQ_COMPLETE, 0x1, "IRQ_STATUS");
  expect_irq_status(env, LM_IRQ_TB_READY, "after clearing COMPLETE");
  write_checked(env, LM_REG_IRQ_STATUS, 0xffu, 0x1, "IRQ_STATUS");
  expect_irq_status(env, 0, "after clearing every bit");

  // ABORT takes a byte with its strobe low as 0: without byte 3 there is no
  // go, and without byte 0 the job number is 0, whose job has completed
  JobConfig kept_shape = shape(DIR_UPLINK, ALG_ZF, 16, 4, 2, 12, 3, 3);
  JobConfig cut_shape = shape(DIR_DOWNLINK, ALG_RZF, 16, 4, 2, 12, 3, 3);
  Job &kept = env.make_job(kept_shape, {}, stream_options(kept_shape));
  Job &cut = env.make_job(cut_shape, {}, stream_options(cut_shape));
  env.submit(kept);
  env.submit(cut);
  env.driver.doorbell();
  env.driver.wait_fetched();
  if (first.job_number() != 0 || kept.job_number() == 0 || cut.job_number() == 0)
    env.bench.fail("cover: the strobe cases of ABORT need the finished job to be number 0");
  env.source.push(stray_segment(PORT_ANTENNA, 3, -1));
  env.stream(kept, 0.0, 0.0, true);
  env.stream(cut, 0.0, 0.0, true);
  env.bench.ticks(200);
  write_checked(env, LM_REG_ABORT, LM_ABORT(kept.job_number()), 0x7, "ABORT");
  write_checked(env, LM_REG_ABORT, LM_ABORT(kept.job_number()), 0x8, "ABORT");
  write_checked(env, LM_REG_ABORT, LM_ABORT(cut.job_number()), 0x9, "ABORT");
  env.outcomes[static_cast<uint32_t>(cut.ring_index)] = lm::kStatusAborted;
  while (!env.source.idle()) {
    env.source.release();
    env.bench.tick();
  }
  env.finish(kHangCycles);
  lm::Expected want = env.check_all();
  CancelledOutputs cut_out = check_cancelled(env, cut, false);
  if (cut_out.normal || !cut_out.cancelled)
    env.bench.fail("the job aborted before its stream gave " + std::to_string(cut_out.normal) + " computed beats and " +
                   std::to_string(cut_out.cancelled) + " aborted ones");
  for (const lm::Completion &completion : want.completions) {
    int code = completion.bytes[1] & 0xf;
    bool aborted = completion.job_index == static_cast<uint32_t>(cut.ring_index);
    if (code != (aborted ? lm::kStatusAborted : lm::kStatusOk))
      env.bench.fail("cover: job " + std::to_string(completion.job_index) + " has code " + std::to_string(code) +
                     " in the reference");
  }

  // COUNTER_CLEAR clears whatever its strobes
  uint32_t dropped = read_checked(env, LM_REG_DROP_COUNT, "DROP_COUNT");
  if (!dropped) env.bench.fail("cover: no beat was dropped ahead of the first job's stream");
  write_checked(env, LM_REG_COUNTER_CLEAR, 0, 0x0, "COUNTER_CLEAR");
  uint32_t cleared = read_checked(env, LM_REG_DROP_COUNT, "DROP_COUNT");
  if (cleared) env.bench.fail("DROP_COUNT " + std::to_string(cleared) + " after COUNTER_CLEAR with no strobe");
  std::printf("DROP_COUNT %u before COUNTER_CLEAR with no strobe, 0 after it\n", dropped);
}

// Beats that arrive while no job waits for a stream are dropped and counted:
// after reset, and after an uplink and a downlink job on both inputs
void test_idle_drop(Env &env) {
  env.memory.timing.read_latency_min = 6;
  env.memory.timing.read_latency_max = 20;
  env.reset(10);
  env.start();

  const int count = 6;
  uint32_t dropped = 0;
  auto offer = [&](StreamPort port, int job_number, const std::string &when) {
    uint64_t taken = env.source.accepted();
    env.source.push(stray_segment(port, count, job_number));
    uint64_t deadline = env.bench.cycle() + 2000;
    while (env.source.accepted() < taken + count && env.bench.cycle() < deadline) env.bench.tick();
    env.bench.ticks(20);
    uint64_t got = env.source.accepted() - taken;
    uint32_t now = read_checked(env, LM_REG_DROP_COUNT, "DROP_COUNT");
    std::printf("%s: %llu of %d beats on %s taken in 2,000 cycles, DROP_COUNT %u to %u\n", when.c_str(),
                static_cast<unsigned long long>(got), count, port == PORT_ANTENNA ? "sant" : "slyr", dropped, now);
    if (got != static_cast<uint64_t>(count))
      env.bench.fail(when + ": " + std::to_string(got) + " of " + std::to_string(count) +
                     " beats taken while no job waits for a stream");
    if (now != dropped + count)
      env.bench.fail(when + ": DROP_COUNT " + std::to_string(now) + " after " + std::to_string(dropped) + " and " +
                     std::to_string(count) + " dropped beats");
    dropped = now;
  };

  offer(PORT_ANTENNA, 0xc0, "after reset");
  offer(PORT_LAYER, 0xc0, "after reset");

  // The reference starts again with the jobs
  env.reset(10);
  env.start();
  dropped = 0;

  JobConfig up = shape(DIR_UPLINK, ALG_MMSE, 16, 4, 4, 8, 2, 2);
  JobConfig down = shape(DIR_DOWNLINK, ALG_RZF, 16, 4, 4, 8, 2, 2);
  std::vector<Job *> jobs = {&env.make_job(up, {}, stream_options(up)), &env.make_job(down, {}, stream_options(down))};
  for (Job *job : jobs) env.submit(*job);
  env.driver.doorbell();
  env.driver.wait_fetched();
  for (Job *job : jobs) env.stream(*job);
  env.finish(kHangCycles);
  env.check_all();

  // The jobs have ended, so a start of job naming the first is older than any job to come
  offer(PORT_LAYER, jobs[0]->job_number(), "after a downlink job");
  offer(PORT_ANTENNA, jobs[0]->job_number(), "after a downlink job");
}

// A descriptor ring of four entries filled to its size, and descriptor
// fetch held off and resumed with CTRL.ENABLE
void test_ring_control(Env &env) {
  env.memory.timing.read_latency_min = 6;
  env.memory.timing.read_latency_max = 24;
  env.layer_sink.ready = 0.8;
  env.antenna_sink.ready = 0.8;
  env.reset(10);
  env.start(2, 6);

  // Three rounds of four jobs, each round with DESC_TAIL a whole ring ahead of DESC_HEAD
  const int ring = 4;
  for (int round = 0; round < 3; ++round) {
    std::vector<Job *> jobs;
    for (int i = 0; i < ring; ++i) {
      JobConfig config = shape(i % 2 ? DIR_DOWNLINK : DIR_UPLINK, (round + i) % 3, 8 * (1 + (round + i) % 4), 2, 2, 6,
                               2, 1);
      jobs.push_back(&env.make_job(config, {}, stream_options(config)));
    }
    uint32_t head = read_checked(env, LM_REG_DESC_HEAD, "DESC_HEAD");
    for (Job *job : jobs) env.submit(*job);
    if (((static_cast<uint32_t>(jobs.back()->ring_index) + 1 - head) & 0xffff) != static_cast<uint32_t>(ring))
      env.bench.fail("cover: DESC_TAIL is not a whole ring ahead of DESC_HEAD " + std::to_string(head));
    env.driver.doorbell();
    env.driver.wait_fetched();
    for (Job *job : jobs) env.stream(*job, 0.0, 0.1);
    env.finish(kHangCycles);
  }
  env.check_all();
  std::printf("ring of %d: %zu jobs in three full rounds\n", ring, env.jobs.size() - env.first_job);

  // CTRL.ENABLE cleared two accesses after the doorbell: reads under way complete, and no new one starts
  env.next_batch();
  std::vector<Job *> jobs;
  for (int i = 0; i < ring; ++i) {
    JobConfig config = shape(i % 2 ? DIR_UPLINK : DIR_DOWNLINK, ALG_MMSE, 16, 4, 4, 8, 2, 2);
    jobs.push_back(&env.make_job(config, {}, stream_options(config)));
  }
  for (Job *job : jobs) env.submit(*job);
  uint32_t tail = (static_cast<uint32_t>(jobs.back()->ring_index) + 1) & 0xffff;
  env.apb.post(true, LM_REG_DESC_TAIL, tail);
  auto stop = env.apb.post(true, LM_REG_CTRL, 0);
  while (!stop->done) env.bench.tick();
  env.bench.ticks(400);
  uint32_t held = read_checked(env, LM_REG_DESC_HEAD, "DESC_HEAD");
  env.bench.ticks(3000);
  uint32_t later = read_checked(env, LM_REG_DESC_HEAD, "DESC_HEAD");
  std::printf("CTRL.ENABLE cleared: DESC_HEAD %u, %u after 3,000 cycles, DESC_TAIL %u\n", held, later, tail);
  if (later != held) env.bench.fail("DESC_HEAD moved from " + std::to_string(held) + " to " + std::to_string(later) +
                                    " with CTRL.ENABLE clear");
  if (held == tail) env.bench.fail("cover: every descriptor was read before CTRL.ENABLE was cleared");
  uint32_t status = read_checked(env, LM_REG_STATUS, "STATUS");
  uint32_t fetched = (held - static_cast<uint32_t>(jobs.front()->ring_index)) & 0xffff;
  if (LM_STATUS_JOBS(status) > fetched)
    env.bench.fail("STATUS " + hex(status, 8) + " counts more jobs than the " + std::to_string(fetched) +
                   " descriptors read");

  // Streams of the jobs read so far, then fetch again
  size_t streamed = 0;
  for (; streamed < fetched; ++streamed) env.stream(*jobs[streamed], 0.0, 0.1);
  write_checked(env, LM_REG_CTRL, LM_CTRL_ENABLE, 0xf, "CTRL");
  env.driver.wait_fetched();
  for (; streamed < jobs.size(); ++streamed) env.stream(*jobs[streamed], 0.0, 0.1);
  env.finish(kHangCycles);
  env.check_all();
}

// Random bits in every descriptor word and field position that the block ignores
void test_descriptor_garbage(Env &env) {
  env.memory.timing.read_latency_min = 6;
  env.memory.timing.read_latency_max = 30;
  env.memory.timing.r_valid = 0.9;
  env.layer_sink.ready = 0.8;
  env.antenna_sink.ready = 0.8;
  env.reset(10);
  env.start();

  // Bits that carry a field, per descriptor word
  Descriptor used{};
  used[0] = LM_DESC_CFG(~0u, ~0u, ~0u, ~0u, ~0u);
  used[1] = LM_DESC_SHAPE(~0u, ~0u, ~0u);
  used[2] = used[3] = used[6] = used[10] = used[12] = ~0u;
  used[4] = used[7] = used[11] = 0xffu;
  used[8] = 0xffffffu;

  std::vector<Job *> jobs;
  for (int i = 0; i < 8; ++i) {
    int direction = i % 2 ? DIR_DOWNLINK : DIR_UPLINK;
    JobConfig config = shape(direction, i % 3, 8 * (1 + (3 * i) % 8), 1 + (5 * i) % 8, 1 + (7 * i) % 16,
                             5 + 3 * i, 1 + i % 4, 1 + i % 3);
    config.k = std::min(config.k, config.m);
    Job &job = env.make_job(config, {}, stream_options(config));
    for (size_t word = 0; word < job.descriptor.size(); ++word)
      job.descriptor[word] |= static_cast<uint32_t>(env.bench.rng()()) & ~used[word];
    if (descriptor_malformed(job.descriptor)) env.bench.fail("cover: job " + std::to_string(i) + " is malformed");
    jobs.push_back(&job);
  }
  for (Job *job : jobs) env.submit(*job);
  env.driver.doorbell();
  env.driver.wait_fetched();
  for (Job *job : jobs) env.stream(*job, 0.0, 0.1);
  env.finish(kHangCycles);
  lm::Expected want = env.check_all();
  for (const lm::Completion &completion : want.completions)
    if ((completion.bytes[1] & 0xf) != lm::kStatusOk)
      env.bench.fail("cover: job " + std::to_string(completion.job_index) + " is not OK in the reference");
  std::printf("%zu jobs with random ignored descriptor bits match the reference\n", jobs.size());
}
