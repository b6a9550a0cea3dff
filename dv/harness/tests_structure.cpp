// Top-level tests of the registered paths between units
#include "tests_structure.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>

#include "lm_regs.h"
#include "tests.h"
#include "tests_abort.h"

namespace {

// Below the testbench's own idle limit, so that a hang is reported with the block's state
constexpr uint64_t kHangCycles = 150000;

size_t input_beats(const Job &job) {
  size_t beats = 0;
  for (const Symbol &symbol : job.symbols) beats += symbol.size() * static_cast<size_t>(job.config.beats_per_re());
  return beats;
}

size_t input_res(const Job &job) {
  size_t res = 0;
  for (const Symbol &symbol : job.symbols) res += symbol.size();
  return res;
}

// Pushes each job's stream once its descriptor has been read, so that a job
// behind a full queue never sees its start of job before it is in the queue
class StreamFeeder {
 public:
  explicit StreamFeeder(Env &env) : env_(env) {}

  void add(const Job &job, double idle = 0.0) { queue_.push_back({&job, idle}); }
  bool done() const { return next_ == queue_.size(); }

  void poll() {
    if (done() || env_.bench.cycle() < next_poll_) return;
    next_poll_ = env_.bench.cycle() + 32;
    uint32_t head = env_.driver.read(LM_REG_DESC_HEAD) & 0xffff;
    while (!done()) {
      const Entry &entry = queue_[next_];
      if (static_cast<uint16_t>(head - static_cast<uint32_t>(entry.job->ring_index) - 1) >= 0x8000) break;
      env_.stream(*entry.job, 0.0, entry.idle);
      ++next_;
    }
  }

 private:
  struct Entry {
    const Job *job;
    double idle;
  };
  Env &env_;
  std::vector<Entry> queue_;
  size_t next_ = 0;
  uint64_t next_poll_ = 0;
};

void step(Env &env, StreamFeeder *feeder) {
  env.bench.tick();
  env.driver.service();
  if (feeder) feeder->poll();
}

void wait_for(Env &env, StreamFeeder *feeder, uint64_t limit, const std::string &what, const std::function<bool()> &done) {
  uint64_t deadline = env.bench.cycle() + limit;
  while (!done()) {
    if (env.bench.cycle() > deadline) env.bench.fail("timed out waiting for " + what);
    step(env, feeder);
  }
}

void report_hang(Env &env, size_t count) {
  std::printf("hang: %zu of %zu completions; STATUS 0x%08x PROGRESS 0x%08x DESC_HEAD %u CPL_HEAD %u\n",
              env.driver.completions.size(), count, env.driver.read(LM_REG_STATUS), env.driver.read(LM_REG_PROGRESS),
              env.driver.read(LM_REG_DESC_HEAD), env.driver.read(LM_REG_CPL_HEAD));
  std::printf("hang: %llu input beats taken, %zu segments left\n",
              static_cast<unsigned long long>(env.source.accepted()), env.source.segments_left());
  for (size_t i = env.first_job; i < env.jobs.size(); ++i) {
    const Job &job = env.jobs[i];
    std::printf("hang: job %d (%s): %zu input beats, %zu output beats\n", job.ring_index, job.label.c_str(),
                input_beats(job), beats_of(env, job).size());
  }
  env.bench.fail("no completion for " + std::to_string(kHangCycles) + " cycles");
}

// Runs to the last completion of the epoch. A gap between completions longer
// than the hang limit fails with the block's state.
void run_out(Env &env, StreamFeeder *feeder) {
  size_t count = env.jobs.size() - env.first_job;
  size_t seen = env.driver.completions.size();
  uint64_t deadline = env.bench.cycle() + kHangCycles;
  while (env.driver.completions.size() < count) {
    if (env.driver.completions.size() != seen) {
      seen = env.driver.completions.size();
      deadline = env.bench.cycle() + kHangCycles;
    }
    if (env.bench.cycle() > deadline) report_hang(env, count);
    step(env, feeder);
  }
  for (int i = 0; i < 64; ++i) step(env, feeder);
  if (feeder && !feeder->done()) env.bench.fail("streams left unsent after the last completion");
  if (!env.source.idle()) env.bench.fail("input beats left over after the last completion");
}

void submit_all(Env &env, const std::vector<Job *> &jobs) {
  for (Job *job : jobs) env.submit(*job);
  env.driver.doorbell();
}

// Status code and flags that the reference gives the job
int model_status(const lm::Expected &want, const Job &job, uint32_t *flags) {
  for (const lm::Completion &completion : want.completions) {
    if (completion.job_index != static_cast<uint32_t>(job.ring_index)) continue;
    *flags = completion.bytes[2] | (static_cast<uint32_t>(completion.bytes[3]) << 8);
    return completion.bytes[1] & 0xf;
  }
  *flags = 0;
  return -1;
}

// The reference must give the job the status it was built for, so that a
// change of the stimulus cannot lose the case unnoticed
void require_status(Env &env, const lm::Expected &want, const Job &job, int code, uint32_t flags,
                    uint32_t forbidden = 0) {
  uint32_t got = 0;
  int got_code = model_status(want, job, &got);
  if (got_code == code && (got & flags) == flags && !(got & forbidden)) return;
  env.bench.fail("cover: job " + std::to_string(job.ring_index) + " (" + job.label + ") has code " +
                 std::to_string(got_code) + " flags " + flag_text(got) + " in the reference, built for code " +
                 std::to_string(code) + " flags " + flag_text(flags));
}

void print_completions(Env &env) {
  for (const Completion &completion : env.driver.completions) {
    uint32_t word = completion.words[0];
    std::printf("job %3u ring %5u: code %u flags %s\n", word & 0xff, completion.words[1], (word >> 8) & 0xf,
                flag_text(word >> 16).c_str());
  }
}

// Holds one output stream off for long stretches and then takes a beat in
// every cycle, with now and then a release of a few cycles only
class OutputHold : public Component {
 public:
  OutputHold(Env &env, StreamPort port) : env_(env), port_(port) {}

  uint64_t held_with_data = 0;
  uint64_t input_stalls_held = 0;
  uint64_t holds = 0;
  uint64_t longest_run = 0;

  void start() {
    active_ = true;
    holding_ = false;
    window_end_ = 0;
  }
  void stop() {
    active_ = false;
    holding_ = false;
    sink().ready = 1.0;
  }

  void sample(Vlm_top &top) override {
    if (!top.i_rst_n) return;
    bool valid = port_ == PORT_ANTENNA ? top.o_mant_tvalid : top.o_mlyr_tvalid;
    bool ready = port_ == PORT_ANTENNA ? top.i_mant_tready : top.i_mlyr_tready;
    bool stalled = (top.i_sant_tvalid && !top.o_sant_tready) || (top.i_slyr_tvalid && !top.o_slyr_tready);
    if (valid && !ready) ++held_with_data;
    if (holding_ && stalled) ++input_stalls_held;
    run_ = valid && ready ? run_ + 1 : 0;
    longest_run = std::max(longest_run, run_);

    if (!active_ || env_.bench.cycle() < window_end_) return;
    Bench &bench = env_.bench;
    holding_ = !holding_;
    int length = 1;
    if (holding_) {
      length = bench.uniform(200, 900);
      ++holds;
    } else {
      int kind = bench.uniform(0, 19);
      length = kind < 12 ? bench.uniform(100, 400) : kind < 17 ? bench.uniform(2, 6) : 1;
    }
    window_end_ = bench.cycle() + static_cast<uint64_t>(length);
    sink().ready = holding_ ? 0.0 : 1.0;
  }
  void drive(Vlm_top &) override {}

 private:
  StreamSink &sink() { return port_ == PORT_ANTENNA ? env_.antenna_sink : env_.layer_sink; }

  Env &env_;
  StreamPort port_;
  bool active_ = false;
  bool holding_ = false;
  uint64_t window_end_ = 0;
  uint64_t run_ = 0;
};

void quick_memory(Env &env) {
  env.memory.timing.read_latency_min = 4;
  env.memory.timing.read_latency_max = 12;
  env.layer_sink.ready = 1.0;
  env.antenna_sink.ready = 1.0;
}

// Dense queue of mixed shapes

constexpr int kPackRounds = 6;
constexpr int kPackJobs = 44;
constexpr int kPackAbortMid = 9;
constexpr int kPackAbortQueued = 14;
constexpr int kPackTimeout = 24;
constexpr uint32_t kPackWatchdog = 6000;

// A shape whose every descriptor field differs from the previous job's
JobConfig next_shape(Bench &bench, const JobConfig *previous, int direction, int least_res) {
  for (;;) {
    JobConfig config;
    config.direction = direction;
    config.algorithm = bench.uniform(0, 2);
    config.m = 8 * bench.uniform(1, 8);
    config.k = bench.uniform(1, std::min(16, config.m));
    config.nb = bench.uniform(1, 16);
    config.nt = bench.uniform(1, 14);
    config.nsym = bench.uniform(1, 14);
    config.nsc = bench.uniform(1, 48);
    config.noise_var = static_cast<uint32_t>(bench.uniform(256, 4096));
    config.reg_term = static_cast<uint32_t>(bench.uniform(512, 8192));
    int nominal = direction == DIR_DOWNLINK ? 0 : config.algorithm == ALG_ZF ? 14 : 12;
    config.out_shift = nominal + bench.uniform(-1, 1);
    if (config.blocks() > 12 || config.nsc * config.nsym > 120 || config.nsc * config.nsym < least_res) continue;
    if (previous &&
        (config.algorithm == previous->algorithm || config.m == previous->m || config.k == previous->k ||
         config.nb == previous->nb || config.nt == previous->nt || config.nsym == previous->nsym ||
         config.nsc == previous->nsc || config.noise_var == previous->noise_var ||
         config.reg_term == previous->reg_term || config.out_shift == previous->out_shift))
      continue;
    return config;
  }
}

void pack_fields_differ(Env &env, const Job &job, const Job &previous) {
  const JobConfig &a = job.config;
  const JobConfig &b = previous.config;
  bool differ = a.direction != b.direction && a.algorithm != b.algorithm && a.m != b.m && a.k != b.k && a.nb != b.nb &&
                a.nt != b.nt && a.nsc != b.nsc && a.nsym != b.nsym && a.out_shift != b.out_shift &&
                a.noise_var != b.noise_var && a.reg_term != b.reg_term && a.h_stride != b.h_stride &&
                a.record_base != b.record_base && a.h_base != b.h_base;
  if (!differ) env.bench.fail("cover: jobs " + std::to_string(previous.ring_index) + " and " +
                              std::to_string(job.ring_index) + " share a descriptor field");
}

void pack_round(Env &env) {
  Bench &bench = env.bench;

  // Directions alternate, so the timed-out job (even) is uplink
  std::vector<Job *> jobs;
  for (int i = 0; i < kPackJobs; ++i) {
    const JobConfig *previous = jobs.empty() ? nullptr : &jobs.back()->config;
    bool cut = i == kPackAbortMid || i == kPackTimeout;
    JobConfig config = next_shape(bench, previous, i % 2, cut ? 6 : 1);
    Job &job = env.make_job(config, {}, stream_options(config));
    if (previous && job.config.h_stride == previous->h_stride) {
      int slack = static_cast<int>((job.config.h_stride - job.config.block_bytes()) / 32);
      env.place(job.config, (slack + 1) % 4);
      job.descriptor = encode_descriptor(job.config);
    }
    jobs.push_back(&job);
  }

  submit_all(env, jobs);
  StreamFeeder feeder(env);
  std::vector<size_t> stream_start;
  size_t total = env.source.accepted();
  for (Job *job : jobs) {
    stream_start.push_back(total);
    total += input_beats(*job);
    feeder.add(*job, 0.05);
  }
  for (size_t i = 1; i < jobs.size(); ++i) pack_fields_differ(env, *jobs[i], *jobs[i - 1]);

  // Abort one job in the middle of its stream and a queued one before its stream
  Job &mid = *jobs[kPackAbortMid];
  Job &queued = *jobs[kPackAbortQueued];
  size_t mid_stop = stream_start[kPackAbortMid] +
                    input_res(mid) / 2 * static_cast<size_t>(mid.config.beats_per_re());
  env.source.pause_after(mid_stop);
  wait_for(env, &feeder, kHangCycles, "the middle of job " + std::to_string(kPackAbortMid) + "'s stream",
           [&] { return env.source.accepted() >= mid_stop; });
  wait_for(env, &feeder, kHangCycles, "the first output of job " + std::to_string(kPackAbortMid),
           [&] { return !beats_of(env, mid).empty(); });
  uint32_t head = env.driver.read(LM_REG_DESC_HEAD) & 0xffff;
  if (head <= static_cast<uint32_t>(queued.ring_index))
    env.bench.fail("cover: the job to abort in the queue was not fetched");
  std::printf("abort of jobs %d and %d at cycle %llu, %llu input beats taken, PROGRESS 0x%08x\n", mid.job_number(),
              queued.job_number(), static_cast<unsigned long long>(bench.cycle()),
              static_cast<unsigned long long>(env.source.accepted()), env.driver.read(LM_REG_PROGRESS));
  env.driver.write(LM_REG_ABORT, LM_ABORT(mid.job_number()));
  env.driver.write(LM_REG_ABORT, LM_ABORT(queued.job_number()));
  env.outcomes[static_cast<uint32_t>(mid.ring_index)] = lm::kStatusAborted;
  env.outcomes[static_cast<uint32_t>(queued.ring_index)] = lm::kStatusAborted;
  size_t mid_taken = mid_stop - stream_start[kPackAbortMid];
  env.stream_ends[static_cast<uint32_t>(mid.ring_index)] = static_cast<int64_t>(mid_taken);
  env.stream_ends[static_cast<uint32_t>(queued.ring_index)] = 0;

  // Stop another stream on an RE boundary until the watchdog ends its job
  Job &late = *jobs[kPackTimeout];
  size_t late_res = input_res(late) / 2;
  size_t late_stop = stream_start[kPackTimeout] + late_res * static_cast<size_t>(late.config.beats_per_re());
  env.source.pause_after(late_stop);
  wait_for(env, &feeder, 4 * kHangCycles, "the timeout of job " + std::to_string(kPackTimeout), [&] {
    for (const Completion &completion : env.driver.completions)
      if ((completion.words[0] & 0xff) == static_cast<uint32_t>(late.job_number())) return true;
    return false;
  });
  if (env.source.accepted() != late_stop) env.bench.fail("the source did not stop inside the timed-out job's stream");
  env.outcomes[static_cast<uint32_t>(late.ring_index)] = lm::kStatusTimeout;
  env.source.pause_after(UINT64_MAX);
  run_out(env, &feeder);

  lm::Expected want = env.check_all();
  print_completions(env);
  for (int i = 0; i < kPackJobs; ++i) {
    const Job &job = *jobs[static_cast<size_t>(i)];
    if (i == kPackAbortMid || i == kPackAbortQueued)
      require_status(env, want, job, lm::kStatusAborted, 0);
    else if (i == kPackTimeout)
      require_status(env, want, job, lm::kStatusTimeout, 0);
    else
      require_status(env, want, job, lm::kStatusOk, 0, LM_FLAG_SHORT | LM_FLAG_MISSING);
  }
  // The rest of the cut stream is discarded. Beats that the port took may still wait for the FIFO
  // when the abort comes, and are discarded with it.
  CancelledOutputs mid_out = check_cut_outputs(env, mid, 0, mid_taken);
  if (!mid_out.normal)
    env.bench.fail("cover: job " + std::to_string(kPackAbortMid) + " gave no computed beat before the abort");
  // The queued job ends without a stream, and its stream is discarded
  if (!beats_of(env, queued).empty())
    env.bench.fail("job " + std::to_string(kPackAbortQueued) + ", aborted before its stream, gave output beats");
  CancelledOutputs late_out = check_cancelled(env, late, true);
  if (late_out.normal != late_res * static_cast<size_t>(late.config.out_beats_per_re()))
    env.bench.fail("the timed-out job gave " + std::to_string(late_out.normal) + " computed beats for its " +
                   std::to_string(late_res) + " REs");
  std::printf("%d jobs of alternating shapes checked\n", kPackJobs);
}

}  // namespace

void test_pack_shapes(Env &env) {
  env.memory.timing.read_latency_min = 4;
  env.memory.timing.read_latency_max = 30;
  env.memory.timing.r_valid = 0.9;
  env.memory.timing.w_ready = 0.8;
  env.layer_sink.ready = 0.85;
  env.antenna_sink.ready = 0.85;
  env.reset(10);
  env.start(6, 6);
  env.driver.write(LM_REG_WDOG_LIMIT, kPackWatchdog);
  for (int round = 0; round < kPackRounds; ++round) {
    if (round) {
      env.next_batch();
      env.driver.write(LM_REG_COUNTER_CLEAR, 1);
    }
    std::printf("round %d from ring index %zu\n", round, env.jobs.size());
    pack_round(env);
  }
}

// Output back-pressure

namespace {

constexpr size_t kHeldMissing = 8;

void run_held(Env &env, StreamPort port, const std::vector<JobConfig> &shapes) {
  quick_memory(env);
  env.reset(10);
  env.start();
  OutputHold hold(env, port);
  OutputHold other(env, port == PORT_LAYER ? PORT_ANTENNA : PORT_LAYER);
  env.bench.add(&hold);
  env.bench.add(&other);

  std::vector<Job *> jobs;
  for (const JobConfig &config : shapes) jobs.push_back(&env.make_job(config, {}, stream_options(config)));
  submit_all(env, jobs);

  // One small job gets no stream, so its end marker comes from the next start of job
  const Job *missing = jobs[kHeldMissing];
  StreamFeeder feeder(env);
  for (Job *job : jobs)
    if (job != missing) feeder.add(*job);
  hold.start();
  other.start();
  env.source.count_stalls(true);
  run_out(env, &feeder);
  hold.stop();
  other.stop();
  env.source.count_stalls(false);

  lm::Expected want = env.check_all();
  print_completions(env);
  for (const Job *job : jobs)
    if (job == missing)
      require_status(env, want, *job, lm::kStatusOk, LM_FLAG_MISSING);
    else
      require_status(env, want, *job, lm::kStatusOk, 0, LM_FLAG_SHORT | LM_FLAG_MISSING);
  std::printf("output held %llu times, %llu cycles with a beat waiting, %llu input stall cycles while held, "
              "%llu beats in the longest run\n",
              static_cast<unsigned long long>(hold.holds), static_cast<unsigned long long>(hold.held_with_data),
              static_cast<unsigned long long>(hold.input_stalls_held), static_cast<unsigned long long>(hold.longest_run));

  // The hold must reach back to the input, and a release must drain at one beat per cycle
  if (hold.input_stalls_held < 1000) env.bench.fail("cover: the output holds did not back-pressure the input");
  if (hold.longest_run < 16) env.bench.fail("cover: no release drained 16 beats in consecutive cycles");
}

// Large and small jobs, one of the other direction, and a run of one- and
// two-RE jobs whose end markers follow each other closely
std::vector<JobConfig> held_shapes(int direction) {
  bool up = direction == DIR_UPLINK;
  std::vector<JobConfig> shapes = {
      shape(direction, ALG_MMSE, 64, 16, 12, 96, up ? 8 : 6, 2), shape(direction, ALG_ZF, 8, 2, 4, 40, 6, 3),
      shape(direction, ALG_RZF, 64, 16, 16, 64, 4, 1),            shape(direction, ALG_MMSE, 16, 4, 8, 6, 2, 2),
      shape(direction, ALG_MMSE, 8, 1, 3, 3, 14, 7),              shape(direction, ALG_ZF, 40, 6, 8, 48, 4, 2),
      shape(1 - direction, ALG_RZF, 64, 8, 8, 32, 4, 2)};
  for (int i = 0; i < 6; ++i)
    shapes.push_back(shape(direction, i % 3, 8 * (1 + i % 8), 1 + i % 4, 2, 1 + i % 2, 1, 1));
  shapes.push_back(shape(direction, ALG_MMSE, 64, 16, 16, 96, 6, 3));
  return shapes;
}

}  // namespace

void test_backpressure_ul(Env &env) { run_held(env, PORT_LAYER, held_shapes(DIR_UPLINK)); }

void test_backpressure_dl(Env &env) { run_held(env, PORT_ANTENNA, held_shapes(DIR_DOWNLINK)); }

// Builds between block visits, and loads after every swap

namespace {

void run_grant_spacing(Env &env, int direction) {
  env.memory.timing.read_latency_min = 20;
  env.memory.timing.read_latency_max = 20;
  env.layer_sink.ready = 1.0;
  env.antenna_sink.ready = 1.0;
  env.reset(10);
  env.start();

  // At least three time blocks each, so a bank must be freed by the filter before
  // the third one builds. Streams are offered at once and at full rate, so a filter
  // beat waits at every grant.
  const std::vector<JobConfig> interleaved = {
      shape(direction, ALG_MMSE, 64, 16, 2, 13, 5, 2), shape(direction, ALG_MMSE, 64, 16, 1, 9, 4, 1),
      shape(direction, ALG_RZF, 24, 3, 1, 10, 4, 1),  shape(direction, ALG_ZF, 16, 1, 2, 7, 6, 2),
      shape(direction, ALG_MMSE, 32, 8, 1, 6, 3, 1),  shape(direction, ALG_RZF, 48, 12, 1, 5, 4, 1)};
  // One time block each, so the filter moves to a new block at every RE
  const std::vector<JobConfig> narrow = {
      shape(direction, ALG_MMSE, 64, 16, 1, 16, 3, 3), shape(direction, ALG_ZF, 8, 2, 1, 24, 4, 4),
      shape(direction, ALG_MMSE, 64, 4, 1, 12, 2, 2),  shape(direction, ALG_RZF, 16, 16, 1, 10, 2, 2),
      shape(direction, ALG_MMSE, 40, 5, 1, 14, 3, 3)};

  for (const std::vector<JobConfig> *part : {&interleaved, &narrow}) {
    if (part == &narrow) {
      env.next_batch();
      env.driver.write(LM_REG_COUNTER_CLEAR, 1);
    }
    std::vector<Job *> jobs;
    for (const JobConfig &config : *part) jobs.push_back(&env.make_job(config, {}, stream_options(config)));
    submit_all(env, jobs);
    StreamFeeder feeder(env);
    for (Job *job : jobs) feeder.add(*job);
    uint64_t start = env.bench.cycle();
    run_out(env, &feeder);
    lm::Expected want = env.check_all();
    print_completions(env);
    for (const Job *job : jobs) require_status(env, want, *job, lm::kStatusOk, 0, LM_FLAG_SHORT | LM_FLAG_MISSING);
    int blocks = 0;
    for (const Job *job : jobs) blocks += job->config.blocks();
    std::printf("%s: %zu jobs, %d blocks in %llu cycles\n", part == &narrow ? "narrow blocks" : "builds between visits",
                jobs.size(), blocks, static_cast<unsigned long long>(env.bench.cycle() - start));
  }
}

}  // namespace

void test_grant_spacing(Env &env) { run_grant_spacing(env, DIR_UPLINK); }

void test_grant_spacing_dl(Env &env) { run_grant_spacing(env, DIR_DOWNLINK); }

// Zeroed, excess and aborted REs between weighted ones, two-pass downlink REs,
// and narrow blocks behind them

void test_issue_tags(Env &env) {
  env.memory.timing.read_latency_min = 6;
  env.memory.timing.read_latency_max = 30;
  env.memory.timing.r_valid = 0.9;
  env.layer_sink.ready = 0.7;
  env.antenna_sink.ready = 0.7;
  env.reset(10);
  env.start();

  auto poison = [&](Job &job, int t, int f, int beat) {
    uint64_t address = block_address(job.config, t, f) + 32u * static_cast<uint64_t>(beat);
    env.memory.faults.push_back(AxiFault{address, address + 32, true, false, AXI_SLVERR, 0});
  };
  JobConfig shape0 = shape(DIR_UPLINK, ALG_MMSE, 64, 16, 1, 6, 2, 2);
  JobConfig shape1 = shape(DIR_DOWNLINK, ALG_RZF, 40, 6, 2, 9, 3, 1);
  JobConfig shape2 = shape(DIR_DOWNLINK, ALG_ZF, 64, 8, 1, 5, 2, 2);
  JobConfig shape3 = shape(DIR_UPLINK, ALG_ZF, 32, 4, 3, 10, 3, 3);
  JobConfig shape4 = shape(DIR_UPLINK, ALG_MMSE, 64, 16, 1, 8, 2, 1);
  JobConfig shape5 = shape(DIR_DOWNLINK, ALG_MMSE, 64, 16, 1, 8, 2, 2);
  Job &poisoned_up = env.make_job(shape0, {}, stream_options(shape0));
  Job &poisoned_down = env.make_job(shape1, {}, stream_options(shape1));
  Job &excess_down = env.make_job(shape2, {}, stream_options(shape2));
  Job &aborted = env.make_job(shape3, {}, stream_options(shape3));
  Job &narrow_up = env.make_job(shape4, {}, stream_options(shape4));
  Job &narrow_down = env.make_job(shape5, {}, stream_options(shape5));

  poison(poisoned_up, 0, 2, 9);
  poisoned_up.symbols[0].push_back(poisoned_up.symbols[0][1]);
  poisoned_up.symbols[0].push_back(poisoned_up.symbols[0][3]);
  poison(poisoned_down, 2, 3, 0);
  poisoned_down.symbols[1].resize(5);
  excess_down.symbols[1].push_back(excess_down.symbols[1][0]);
  excess_down.symbols[1].push_back(excess_down.symbols[1][4]);

  std::vector<Job *> jobs = {&poisoned_up, &poisoned_down, &excess_down, &aborted, &narrow_up, &narrow_down};
  submit_all(env, jobs);
  StreamFeeder feeder(env);
  for (Job *job : jobs) feeder.add(*job);

  // Abort in the middle of the fourth stream
  size_t aborted_stop = env.source.accepted();
  for (Job *job : jobs) {
    if (job == &aborted) break;
    aborted_stop += input_beats(*job);
  }
  aborted_stop += (input_res(aborted) / 2) * static_cast<size_t>(aborted.config.beats_per_re());
  env.source.pause_after(aborted_stop);
  wait_for(env, &feeder, kHangCycles, "the middle of the stream of the job to abort",
           [&] { return env.source.accepted() >= aborted_stop; });
  env.driver.write(LM_REG_ABORT, LM_ABORT(aborted.job_number()));
  env.outcomes[static_cast<uint32_t>(aborted.ring_index)] = lm::kStatusAborted;
  size_t aborted_taken = (input_res(aborted) / 2) * static_cast<size_t>(aborted.config.beats_per_re());
  env.stream_ends[static_cast<uint32_t>(aborted.ring_index)] = static_cast<int64_t>(aborted_taken);
  env.source.pause_after(UINT64_MAX);
  run_out(env, &feeder);

  lm::Expected want = env.check_all();
  print_completions(env);
  for (const AxiFault &fault : env.memory.faults)
    if (!fault.hits) env.bench.fail("cover: the error response at " + hex(fault.low) + " was never returned");
  require_status(env, want, poisoned_up, lm::kStatusOk, LM_FLAG_H_ERR | LM_FLAG_EXCESS);
  require_status(env, want, poisoned_down, lm::kStatusOk, LM_FLAG_H_ERR | LM_FLAG_SHORT);
  require_status(env, want, excess_down, lm::kStatusOk, LM_FLAG_EXCESS);
  require_status(env, want, aborted, lm::kStatusAborted, 0);
  require_status(env, want, narrow_up, lm::kStatusOk, 0, LM_FLAG_SHORT | LM_FLAG_MISSING);
  require_status(env, want, narrow_down, lm::kStatusOk, 0, LM_FLAG_SHORT | LM_FLAG_MISSING);
  CancelledOutputs cut = check_cut_outputs(env, aborted, 0, aborted_taken);
  if (!cut.cancelled) env.bench.fail("cover: no beat of the aborted job came out aborted");

  // Zeroed REs must sit between weighted ones on both outputs
  for (const Job *job : {&poisoned_up, &poisoned_down}) {
    size_t zeroed = 0;
    for (const Beat &beat : beats_of(env, *job))
      if (beat.user & kUserZeroBlock) ++zeroed;
    if (!zeroed) env.bench.fail("cover: job " + std::to_string(job->ring_index) + " gave no zeroed-block beat");
  }
}

// Reset in the middle of a narrow-block stream, then narrow blocks again

void test_swap_reset(Env &env) {
  env.memory.timing.read_latency_min = 6;
  env.memory.timing.read_latency_max = 20;
  env.layer_sink.ready = 0.8;
  env.antenna_sink.ready = 0.8;
  env.reset(10);
  env.start();

  JobConfig cut_shape = shape(DIR_UPLINK, ALG_MMSE, 64, 16, 1, 12, 4, 4);
  Job &cut = env.make_job(cut_shape, {}, stream_options(cut_shape));
  submit_all(env, {&cut});
  StreamFeeder feeder(env);
  feeder.add(cut);

  // Stop between the two beats of an RE in the second symbol, once some REs have come out
  size_t stop = static_cast<size_t>((cut_shape.nsc + 5) * cut.config.beats_per_re() + 1);
  env.source.pause_after(stop);
  wait_for(env, &feeder, kHangCycles, "the first REs of the cut job", [&] {
    return env.source.accepted() >= stop && env.layer_sink.beats.size() >= static_cast<size_t>(cut_shape.nsc);
  });
  lm::Expected before = env.expected();
  env.check_outputs(before, true);
  size_t beats_before = env.layer_sink.beats.size();

  env.bench.set_reset(true);
  env.source.pause_after(UINT64_MAX);
  env.bench.ticks(5);
  env.new_epoch();
  env.bench.set_reset(false);
  env.bench.tick();
  env.start();

  JobConfig up = shape(DIR_UPLINK, ALG_ZF, 32, 8, 1, 10, 3, 3);
  JobConfig down = shape(DIR_DOWNLINK, ALG_RZF, 64, 16, 1, 9, 2, 2);
  JobConfig again = shape(DIR_UPLINK, ALG_MMSE, 64, 16, 1, 12, 4, 4);
  std::vector<Job *> jobs = {&env.make_job(up, {}, stream_options(up)), &env.make_job(down, {}, stream_options(down)),
                             &env.make_job(again, {}, stream_options(again))};
  submit_all(env, jobs);
  StreamFeeder after(env);
  for (Job *job : jobs) after.add(*job);
  run_out(env, &after);
  lm::Expected want = env.check_all();
  print_completions(env);
  for (const Job *job : jobs) require_status(env, want, *job, lm::kStatusOk, 0, LM_FLAG_SHORT | LM_FLAG_MISSING);
  std::printf("reset after %zu output beats of the cut job\n", beats_before);
}
