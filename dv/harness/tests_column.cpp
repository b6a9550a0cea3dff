// Top-level test of the array column under its tightest traffic
#include "tests_column.h"

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "lm_regs.h"
#include "tests.h"
#include "tests_verify.h"

namespace {

constexpr uint64_t kHangCycles = 150000;

// Uplink line rate in cycles per RE
constexpr double kLineRatePeriod = 3.8;

// Array beats of one RE, in either direction
int array_beats(const JobConfig &config) { return (config.m + 31) / 32; }

// Blocks on the odd squares of a time and frequency checkerboard get 0.3 of the amplitude, about
// three binades less on the Gram diagonal. Every swap then changes exponents and gains, so a word
// or a gain of the wrong set shows in the outputs.
Job &column_job(Env &env, const JobConfig &config) {
  Job &job = env.make_job(config, {}, stream_options(config));
  for (int b = 0; b < config.blocks(); ++b) {
    if ((b % config.nfb() + b / config.nfb()) % 2 == 0) continue;
    ChannelBlock &block = job.channel[static_cast<size_t>(b)];
    for (int a = 0; a < config.m; ++a)
      for (int j = 0; j < config.k; ++j)
        for (int part = 0; part < 2; ++part)
          block.h[a][j][part] = static_cast<int16_t>(std::lround(block.h[a][j][part] * 0.3));
  }
  job.symbols = make_symbols(env.bench, job.config, job.channel, stream_options(config));
  return job;
}

void tick_until(Env &env, const std::string &what, const std::function<bool()> &done) {
  uint64_t deadline = env.bench.cycle() + kHangCycles;
  while (!done()) {
    if (env.bench.cycle() > deadline) env.bench.fail("timed out waiting for " + what);
    env.bench.tick();
  }
}

// Every job must complete OK in the reference without a short or missing stream, so that a change
// of the stimulus cannot leave its outputs unchecked
void require_ok(Env &env, const lm::Expected &want, const std::vector<Job *> &jobs) {
  for (const Job *job : jobs) expect_status(env, want, *job, lm::kStatusOk, 0, LM_FLAG_SHORT | LM_FLAG_MISSING);
}

// Uplink at line rate, the next time blocks built meanwhile

void line_rate_phase(Env &env) {
  env.memory.timing.read_latency_min = 20;
  env.memory.timing.read_latency_max = 20;
  env.layer_sink.ready = 1.0;
  env.antenna_sink.ready = 1.0;

  // The slot's shape on 20 frequency blocks, so the build of a time block against its filter keeps
  // the slot's ratio. A downlink and a small uplink job behind it build during its last time block.
  JobConfig up = shape(DIR_UPLINK, ALG_MMSE, 64, 16, 16, 320, 14, 5);
  JobConfig down = shape(DIR_DOWNLINK, ALG_RZF, 64, 16, 16, 320, 2, 1);
  JobConfig small = shape(DIR_UPLINK, ALG_ZF, 8, 8, 4, 40, 3, 1);
  std::vector<Job *> jobs = {&column_job(env, up), &column_job(env, down), &column_job(env, small)};
  submit_and_fetch(env, jobs);
  env.stream(*jobs[0], kLineRatePeriod, 0.0, true);
  env.stream(*jobs[1]);
  env.stream(*jobs[2]);

  wait_time_blocks(env, *jobs[0], 1);
  uint64_t start = env.bench.cycle();
  size_t segments = env.source.segments_left();
  uint64_t stalls_before = env.source.stalls(PORT_ANTENNA);
  env.source.release();
  env.source.count_stalls(true);
  tick_until(env, "the end of the line-rate stream", [&] { return env.source.segments_left() < segments; });
  env.source.count_stalls(false);
  uint64_t cycles = env.bench.cycle() - start;
  uint64_t stalls = env.source.stalls(PORT_ANTENNA) - stalls_before;

  env.finish(4 * kHangCycles);
  lm::Expected want = env.check_all();
  require_ok(env, want, jobs);
  std::printf("line rate: %d REs in %llu cycles, %llu cycles with tvalid high and tready low, phase ends at cycle %llu\n",
              up.nsc * up.nsym, static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(stalls),
              static_cast<unsigned long long>(env.bench.cycle()));
  if (stalls) env.bench.fail("the antenna input was back-pressured for " + std::to_string(stalls) + " cycles at line rate");
}

// Visits bound by their loads, in both directions

struct VisitResult : VisitTiming {
  std::string name;
};

VisitResult run_visits(Env &env, const JobConfig &config, std::vector<uint64_t> &accepted) {
  Job &job = column_job(env, config);
  submit_and_fetch(env, {&job});
  StreamSink &sink = config.direction == DIR_UPLINK ? env.layer_sink : env.antenna_sink;
  size_t first_beat = accepted.size();
  size_t first_output = sink.beats.size();

  // Both time blocks in the store, then the stream at full rate
  env.stream(job, 0.0, 0.0, true);
  wait_time_blocks(env, job, static_cast<uint32_t>(config.ntb()));
  env.source.release();
  tick_until(env, "the end of the stream of " + job.label, [&] { return env.source.idle(); });
  env.finish(kHangCycles);

  VisitResult result;
  result.name = job.label;
  size_t in_beats = static_cast<size_t>(config.beats_per_re());
  size_t out_beats = static_cast<size_t>(config.out_beats_per_re());
  size_t res = static_cast<size_t>(config.nsc * config.nsym);
  if (accepted.size() - first_beat != res * in_beats)
    env.bench.fail(result.name + ": " + std::to_string(accepted.size() - first_beat) + " input beats taken for " +
                   std::to_string(res) + " REs");
  std::vector<uint64_t> arrive(res), out;
  for (size_t r = 0; r < res; ++r) arrive[r] = accepted[first_beat + (r + 1) * in_beats - 1];
  for (size_t i = first_output; i < sink.beats.size(); ++i)
    if ((sink.beats[i].user >> 8) == job.job_number()) out.push_back(sink.cycles[i]);
  if (out.size() != res * out_beats)
    env.bench.fail(result.name + ": " + std::to_string(out.size()) + " output beats for " + std::to_string(res) + " REs");
  std::vector<uint64_t> leave(res);
  for (size_t r = 0; r < res; ++r) leave[r] = out[r * out_beats];

  uint64_t latency = UINT64_MAX;
  for (size_t r = 0; r < res; ++r) latency = std::min(latency, leave[r] - arrive[r]);

  static_cast<VisitTiming &>(result) =
      time_visits(config, arrive, leave, static_cast<uint64_t>(array_beats(config)), latency);
  std::printf("visits %s: %d visits of %d to %d cycles (expected %d), %d to the next bank, %d wrong, %d wrong gaps, "
              "%d not timed, latency %llu\n",
              result.name.c_str(), result.visits, result.shortest, result.longest, kLoadBoundVisit, result.crossings,
              result.wrong_visits, result.wrong_gaps, result.not_waiting, static_cast<unsigned long long>(latency));
  return result;
}

void visit_phase(Env &env) {
  env.memory.timing.read_latency_min = 20;
  env.memory.timing.read_latency_max = 20;
  env.layer_sink.ready = 1.0;
  env.antenna_sink.ready = 1.0;

  std::vector<uint64_t> accepted;
  auto model_accept = env.source.on_accept;
  env.source.on_accept = [&env, &accepted, model_accept](const Beat &beat) {
    model_accept(beat);
    accepted.push_back(env.bench.cycle());
  };

  // Two-pass downlink REs whose drain words take every group, a downlink job on group 0 alone,
  // and uplink jobs with one live group and with group 3 part live
  const std::vector<JobConfig> shapes = {
      shape(DIR_DOWNLINK, ALG_RZF, 64, 16, 1, 12, 4, 2), shape(DIR_DOWNLINK, ALG_MMSE, 32, 16, 3, 12, 4, 2),
      shape(DIR_DOWNLINK, ALG_ZF, 8, 8, 2, 12, 4, 2),    shape(DIR_UPLINK, ALG_MMSE, 8, 2, 5, 12, 4, 2),
      shape(DIR_UPLINK, ALG_RZF, 64, 13, 2, 12, 4, 2),   shape(DIR_DOWNLINK, ALG_MMSE, 64, 2, 2, 12, 4, 2),
      shape(DIR_DOWNLINK, ALG_RZF, 40, 5, 1, 12, 4, 2)};
  std::vector<VisitResult> results;
  for (const JobConfig &config : shapes) {
    if (config.nb * array_beats(config) >= kLoadBoundVisit)
      env.bench.fail("cover: a visit of " + config.text() + " is not bound by its load");
    results.push_back(run_visits(env, config, accepted));
  }
  env.source.on_accept = model_accept;

  std::vector<Job *> jobs;
  for (size_t i = env.first_job; i < env.jobs.size(); ++i) jobs.push_back(&env.jobs[i]);
  lm::Expected want = env.check_all();
  require_ok(env, want, jobs);

  std::string failures;
  for (const VisitResult &result : results) {
    if (result.crossings != 1)
      failures += "; " + result.name + ": cover: " + std::to_string(result.crossings) + " visits to the next bank timed";
    if (result.not_waiting)
      failures += "; " + result.name + ": cover: " + std::to_string(result.not_waiting) + " of " +
                  std::to_string(result.visits - 1) + " visits not timed";
    if (result.wrong_visits || result.wrong_gaps)
      failures += "; " + result.name + ": " + std::to_string(result.wrong_visits) + " visits not " +
                  std::to_string(kLoadBoundVisit) + " cycles and " + std::to_string(result.wrong_gaps) +
                  " gaps inside a visit wrong, first " + result.first_wrong;
  }
  std::printf("visits: %zu jobs, phase ends at cycle %llu\n", results.size(),
              static_cast<unsigned long long>(env.bench.cycle()));
  if (!failures.empty()) env.bench.fail("load-bound visits" + failures);
}

// Queues of jobs of alternating direction, streams at full rate

void run_queue(Env &env, const std::vector<JobConfig> &shapes, const char *name);

void mixed_queue_phase(Env &env) {
  env.memory.timing.read_latency_min = 4;
  env.memory.timing.read_latency_max = 12;
  env.layer_sink.ready = 1.0;
  env.antenna_sink.ready = 1.0;

  // At least three time blocks or many narrow blocks each, so builds, drains and loads run beside
  // filter beats; K = 16 and small K, M = 64, 40, 32, 16 and 8, band-edge blocks of 8 and 4
  const std::vector<JobConfig> shapes = {
      shape(DIR_UPLINK, ALG_MMSE, 64, 16, 2, 10, 6, 2),  shape(DIR_DOWNLINK, ALG_RZF, 64, 16, 3, 9, 3, 1),
      shape(DIR_UPLINK, ALG_ZF, 8, 8, 1, 6, 3, 1),       shape(DIR_DOWNLINK, ALG_MMSE, 8, 2, 2, 8, 6, 2),
      shape(DIR_UPLINK, ALG_RZF, 64, 13, 3, 12, 4, 1),   shape(DIR_DOWNLINK, ALG_ZF, 40, 16, 1, 5, 3, 1),
      shape(DIR_UPLINK, ALG_MMSE, 32, 16, 4, 16, 3, 1),  shape(DIR_DOWNLINK, ALG_RZF, 64, 4, 2, 8, 3, 1),
      shape(DIR_UPLINK, ALG_MMSE, 64, 1, 1, 4, 3, 1),    shape(DIR_DOWNLINK, ALG_MMSE, 16, 16, 5, 15, 4, 2),
      shape(DIR_UPLINK, ALG_MMSE, 64, 16, 16, 40, 3, 1), shape(DIR_DOWNLINK, ALG_RZF, 64, 16, 16, 36, 3, 1)};
  run_queue(env, shapes, "mixed queue");
}

// Random shapes of alternating direction, downlink first, each with two time blocks or more
void random_queue_phase(Env &env) {
  Bench &bench = env.bench;
  std::vector<JobConfig> shapes;
  for (int i = 0; i < 12; ++i) {
    for (;;) {
      int m = 8 * bench.uniform(1, 8);
      JobConfig config = shape(i % 2 ? DIR_UPLINK : DIR_DOWNLINK, bench.uniform(0, 2), m,
                               bench.uniform(1, std::min(16, m)), bench.uniform(1, 16), bench.uniform(1, 32),
                               bench.uniform(2, 8), bench.uniform(1, 4));
      if (config.ntb() >= 2 && config.blocks() <= 24 && config.nsc * config.nsym <= 160) {
        shapes.push_back(config);
        break;
      }
    }
  }
  run_queue(env, shapes, "random queue");
}

void run_queue(Env &env, const std::vector<JobConfig> &shapes, const char *name) {
  std::vector<Job *> jobs;
  int blocks = 0;
  for (const JobConfig &config : shapes) {
    jobs.push_back(&column_job(env, config));
    blocks += config.blocks();
  }
  uint64_t start = env.bench.cycle();
  submit_and_fetch(env, jobs);
  for (Job *job : jobs) env.stream(*job);
  env.finish(4 * kHangCycles);
  if (!env.source.idle()) env.bench.fail("input beats left over after the last completion");
  lm::Expected want = env.check_all();
  require_ok(env, want, jobs);
  std::printf("%s: %zu jobs, %d blocks in %llu cycles, phase ends at cycle %llu\n", name, jobs.size(), blocks,
              static_cast<unsigned long long>(env.bench.cycle() - start),
              static_cast<unsigned long long>(env.bench.cycle()));
}

}  // namespace

void test_column_stress(Env &env) {
  env.reset(10);
  env.start();
  line_rate_phase(env);

  env.next_batch();
  env.driver.write(LM_REG_COUNTER_CLEAR, 1);
  mixed_queue_phase(env);

  env.next_batch();
  env.driver.write(LM_REG_COUNTER_CLEAR, 1);
  random_queue_phase(env);

  env.next_batch();
  env.driver.write(LM_REG_COUNTER_CLEAR, 1);
  visit_phase(env);
}
