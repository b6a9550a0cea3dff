// Top-level tests of the block as its user sees it
#include "tests_verify.h"

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "lm_regs.h"
#include "tests.h"
#include "tests_abort.h"

namespace {

constexpr uint64_t kHangCycles = 150000;

// Narrow frequency blocks with the input backed up

constexpr int kNarrowSubcarriers = 48;
constexpr int kNarrowSymbols = 4;
constexpr int kNarrowTimeBlock = 2;

struct NarrowShape {
  int m;
  int k;
  int nb;
};

struct NarrowResult : VisitTiming {
  NarrowShape shape;
  int per_re = 1;
  uint64_t latency = 0;
  uint64_t first_latency = 0;
  uint64_t input_stalls = 0;
};

NarrowResult run_narrow(Env &env, const NarrowShape &narrow, std::vector<uint64_t> &accepted) {
  JobConfig config = shape(DIR_UPLINK, ALG_MMSE, narrow.m, narrow.k, narrow.nb, kNarrowSubcarriers, kNarrowSymbols,
                           kNarrowTimeBlock);
  Job &job = env.make_job(config, {}, stream_options(config));
  env.submit(job);
  env.driver.doorbell();
  env.driver.wait_fetched();

  // The stream waits at full rate until both time blocks are in the store
  size_t first_beat = accepted.size();
  size_t first_output = env.layer_sink.beats.size();
  env.stream(job, 0.0, 0.0, true);
  wait_time_blocks(env, job, static_cast<uint32_t>(config.ntb()));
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
  std::string name = "M " + std::to_string(narrow.m) + " nb " + std::to_string(narrow.nb);
  size_t res = static_cast<size_t>(config.nsc * config.nsym);
  if (accepted.size() - first_beat != res * static_cast<size_t>(result.per_re))
    env.bench.fail(name + ": " + std::to_string(accepted.size() - first_beat) + " input beats taken for " +
                   std::to_string(res) + " REs");
  std::vector<uint64_t> arrive(res), leave;
  for (size_t r = 0; r < res; ++r) arrive[r] = accepted[first_beat + (r + 1) * static_cast<size_t>(result.per_re) - 1];
  for (size_t i = first_output; i < env.layer_sink.beats.size(); ++i)
    if ((env.layer_sink.beats[i].user >> 8) == job.job_number()) leave.push_back(env.layer_sink.cycles[i]);
  if (leave.size() != res)
    env.bench.fail(name + ": " + std::to_string(leave.size()) + " layer beats for " + std::to_string(res) + " REs");

  // The shortest passage of an RE is its latency with its weights in place
  result.latency = UINT64_MAX;
  for (size_t r = 0; r < res; ++r) result.latency = std::min(result.latency, leave[r] - arrive[r]);
  result.first_latency = leave[0] - arrive[0];

  static_cast<VisitTiming &>(result) =
      time_visits(config, arrive, leave, static_cast<uint64_t>(result.per_re), result.latency);
  std::printf("narrow M %d K %d nb %d: %d visits of %d to %d cycles (expected %d), %d to the next bank, %d wrong, "
              "%d wrong gaps inside a visit, %llu input stall cycles, latency %llu, first RE %llu\n",
              narrow.m, narrow.k, narrow.nb, result.visits, result.shortest, result.longest, kLoadBoundVisit,
              result.crossings, result.wrong_visits, result.wrong_gaps,
              static_cast<unsigned long long>(result.input_stalls),
              static_cast<unsigned long long>(result.latency), static_cast<unsigned long long>(result.first_latency));
  return result;
}

}  // namespace

void wait_time_blocks(Env &env, const Job &job, uint32_t count) {
  uint64_t deadline = env.bench.cycle() + kHangCycles;
  for (;;) {
    uint32_t progress = env.driver.read(LM_REG_PROGRESS);
    if ((progress & LM_PROGRESS_VALID) && LM_PROGRESS_JOB(progress) == static_cast<uint32_t>(job.job_number()) &&
        LM_PROGRESS_TBS(progress) >= count)
      return;
    if (env.bench.cycle() > deadline)
      env.bench.fail(std::to_string(count) + " time blocks of job " + std::to_string(job.ring_index) +
                     " not ready, PROGRESS " + hex(progress, 8));
  }
}

VisitTiming time_visits(const JobConfig &config, const std::vector<uint64_t> &arrive,
                        const std::vector<uint64_t> &leave, uint64_t per_re, uint64_t latency) {
  VisitTiming timing;
  size_t res = leave.size();
  std::vector<size_t> starts;
  for (int symbol = 0; symbol < config.nsym; ++symbol)
    for (int sc = 0; sc < config.nsc; sc += config.nb) starts.push_back(static_cast<size_t>(symbol * config.nsc + sc));
  starts.push_back(res);
  timing.visits = static_cast<int>(starts.size()) - 1;
  for (size_t v = 0; v + 1 < starts.size(); ++v) {
    size_t first = starts[v];
    size_t next = starts[v + 1];

    // Inside a visit the filter takes one beat per cycle
    for (size_t r = first + 1; r < next; ++r) {
      if (leave[r] - leave[r - 1] == per_re) continue;
      ++timing.wrong_gaps;
      if (timing.first_wrong.empty())
        timing.first_wrong = "RE " + std::to_string(r) + " left " + std::to_string(leave[r] - leave[r - 1]) +
                             " cycles after RE " + std::to_string(r - 1) + " of its visit, expected " +
                             std::to_string(per_re);
    }
    if (next == res) continue;

    if (leave[next] - arrive[next] <= latency) {
      ++timing.not_waiting;
      continue;
    }
    if (first / static_cast<size_t>(config.nsc * config.nt) != next / static_cast<size_t>(config.nsc * config.nt))
      ++timing.crossings;
    int length = static_cast<int>(leave[next] - leave[first]);
    timing.shortest = std::min(timing.shortest, length);
    timing.longest = std::max(timing.longest, length);
    if (length != kLoadBoundVisit) {
      ++timing.wrong_visits;
      if (timing.first_wrong.empty())
        timing.first_wrong = "visit " + std::to_string(v) + " (REs " + std::to_string(first) + " to " +
                             std::to_string(next - 1) + ") took " + std::to_string(length) + " cycles, expected " +
                             std::to_string(kLoadBoundVisit);
    }
  }
  return timing;
}

// Uplink jobs of two time blocks with 1 to 16 subcarriers per frequency
// block, offered back to back once both banks are full. Every visit filters
// fewer beats than a load takes, so the REs back up and the layer beats show
// the length of every visit, the one that crosses to the second bank
// included.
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

  std::vector<NarrowShape> shapes;
  for (int nb = 1; nb <= 16; ++nb) shapes.push_back({64, 16, nb});
  for (int nb = 1; nb <= 16; ++nb) shapes.push_back({32, 4, nb});
  std::vector<NarrowResult> results;
  for (const NarrowShape &narrow : shapes) {
    if (narrow.nb * ((narrow.m + 31) / 32) >= kLoadBoundVisit)
      env.bench.fail("cover: a visit of nb " + std::to_string(narrow.nb) + " is not bound by its load");
    results.push_back(run_narrow(env, narrow, accepted));
  }

  env.check_all();
  print_cycles(env);

  std::string failures;
  int visits = 0;
  for (const NarrowResult &result : results) {
    const NarrowShape &narrow = result.shape;
    std::string name = "M " + std::to_string(narrow.m) + " nb " + std::to_string(narrow.nb);
    visits += result.visits;
    if (result.crossings != 1)
      failures += "; " + name + ": cover: " + std::to_string(result.crossings) + " visits to the next bank timed";
    if (result.not_waiting)
      failures += "; " + name + ": " + std::to_string(result.not_waiting) +
                  " visits were followed by an RE that did not wait for its weights, so they were not timed";
    if (result.wrong_visits || result.wrong_gaps)
      failures += "; " + name + ": " + std::to_string(result.wrong_visits) + " of " +
                  std::to_string(result.visits - 1) + " visits not " + std::to_string(kLoadBoundVisit) +
                  " cycles and " + std::to_string(result.wrong_gaps) + " gaps inside a visit wrong, first " +
                  result.first_wrong;
  }
  std::printf("narrow blocks: %zu jobs, %d visits\n", results.size(), visits);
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
  env.stream_ends[static_cast<uint32_t>(cut.ring_index)] = 0;
  while (!env.source.idle()) {
    env.source.release();
    env.bench.tick();
  }
  env.finish(kHangCycles);
  lm::Expected want = env.check_all();
  // The job ends without a stream, and its stream, released after the abort, is discarded
  if (!beats_of(env, cut).empty())
    env.bench.fail("the job aborted before its stream gave " + std::to_string(beats_of(env, cut).size()) + " output beats");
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
  submit_and_fetch(env, jobs);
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
  submit_and_fetch(env, jobs);
  for (Job *job : jobs) env.stream(*job, 0.0, 0.1);
  env.finish(kHangCycles);
  lm::Expected want = env.check_all();
  for (const lm::Completion &completion : want.completions)
    if ((completion.bytes[1] & 0xf) != lm::kStatusOk)
      env.bench.fail("cover: job " + std::to_string(completion.job_index) + " is not OK in the reference");
  std::printf("%zu jobs with random ignored descriptor bits match the reference\n", jobs.size());
}

// Watchdog timeout cycle

namespace {

// One uplink job of one time block with REs of one beat. Its stream stops
// mid-symbol, and the test either resumes it or writes ABORT at a set cycle
// after the job's last progress at the ports.
struct CutCase {
  int resume = -1;
  int abort = -1;
  bool meets_timeout = false;  // the abort falls in the cycle of the timeout
};

struct CutOutcome {
  uint64_t last_progress = 0;
  uint64_t resumed = 0;
  uint64_t aborted = 0;
  uint32_t code = 0;
  size_t outputs = 0;
  uint32_t drops = 0;
};

constexpr size_t kCutTaken = 21;

JobConfig cut_shape() { return shape(DIR_UPLINK, ALG_MMSE, 16, 4, 4, 16, 2, 2); }

void tick_to(Env &env, uint64_t cycle) {
  if (env.bench.cycle() > cycle)
    env.bench.fail("cycle " + std::to_string(cycle) + " is already past, now " + std::to_string(env.bench.cycle()));
  while (env.bench.cycle() < cycle) env.bench.tick();
}

uint32_t completion_code(Env &env, const Job &job) {
  for (const Completion &completion : env.driver.completions)
    if ((completion.words[1] & 0xffff) == static_cast<uint32_t>(job.ring_index))
      return LM_CPL_CODE(completion.words[0]);
  env.bench.fail("no completion for job " + std::to_string(job.ring_index));
}

std::string code_name(uint32_t code) {
  const char *names[] = {"OK", "MALFORMED", "DESC_ERR", "ABORTED", "TIMEOUT"};
  return code < 5 ? names[code] : "code " + std::to_string(code);
}

CutOutcome run_cut(Env &env, const CutCase &plan, std::vector<uint64_t> &accepted) {
  JobConfig config = cut_shape();
  Job &job = env.make_job(config, {}, stream_options(config));
  env.submit(job);
  env.driver.doorbell();
  env.driver.wait_fetched();

  uint64_t base = env.source.accepted();
  size_t first_accept = accepted.size();
  env.source.pause_after(base + kCutTaken);
  env.stream(job);
  uint64_t deadline = env.bench.cycle() + kHangCycles;
  while (env.source.accepted() < base + kCutTaken || beats_of(env, job).size() < kCutTaken) {
    if (env.bench.cycle() > deadline) env.bench.fail("the first " + std::to_string(kCutTaken) + " REs did not pass");
    env.bench.tick();
  }

  // Last progress: the later of the last beat in and the last beat out
  CutOutcome outcome;
  outcome.last_progress = std::max(env.layer_sink.cycles.back(), accepted.back() - 1);
  if (accepted.size() - first_accept != kCutTaken) env.bench.fail("cover: the cut stream took more beats than planned");
  uint32_t drops_before = env.driver.read(LM_REG_DROP_COUNT);

  // An APB access posted in cycle c has its access phase in c + 2
  if (plan.abort >= 0) {
    tick_to(env, outcome.last_progress + static_cast<uint64_t>(plan.abort) - 2);
    auto abort = env.apb.post(true, LM_REG_ABORT, LM_ABORT(job.job_number()));
    while (!abort->done) env.bench.tick();
    outcome.aborted = abort->done_cycle - 1;
  }
  if (plan.resume >= 0) {
    tick_to(env, outcome.last_progress + static_cast<uint64_t>(plan.resume) - 1);
    env.source.pause_after(UINT64_MAX);
    size_t before = accepted.size();
    while (accepted.size() == before) env.bench.tick();
    outcome.resumed = accepted[before] - 1;
  }

  env.finish(kHangCycles);
  outcome.code = completion_code(env, job);
  outcome.outputs = beats_of(env, job).size();

  // Late data once the job has completed
  if (plan.resume < 0) {
    env.source.pause_after(UINT64_MAX);
    while (!env.source.idle()) env.bench.tick();
    env.bench.ticks(64);
  }
  outcome.drops = env.driver.read(LM_REG_DROP_COUNT) - drops_before;
  if (beats_of(env, job).size() != outcome.outputs)
    env.bench.fail("job " + std::to_string(job.ring_index) + " gave output beats after its completion");
  if (outcome.code != LM_ST_OK) {
    env.outcomes[static_cast<uint32_t>(job.ring_index)] =
        outcome.code == LM_ST_ABORTED ? lm::kStatusAborted : lm::kStatusTimeout;
    if (outcome.code == LM_ST_ABORTED && plan.meets_timeout)
      env.timeout_streams.insert(static_cast<uint32_t>(job.ring_index));
    CancelledOutputs outputs = check_cancelled(env, job, true);
    if (outputs.normal < kCutTaken)
      env.bench.fail("job " + std::to_string(job.ring_index) + " gave " + std::to_string(outputs.normal) +
                     " computed REs of the " + std::to_string(kCutTaken) + " it took before its stream stopped");
  }
  return outcome;
}

// Sinks always ready and fixed read latency, a completion ring of two
// entries, and the cycle of every input beat taken
void watchdog_setup(Env &env, std::vector<uint64_t> &accepted) {
  env.memory.timing.read_latency_min = 20;
  env.memory.timing.read_latency_max = 20;
  env.layer_sink.ready = 1.0;
  env.antenna_sink.ready = 1.0;
  env.reset(10);
  env.start(6, 1);
  auto model_accept = env.source.on_accept;
  env.source.on_accept = [&env, &accepted, model_accept](const Beat &beat) {
    model_accept(beat);
    accepted.push_back(env.bench.cycle());
  };
}

// Failures are printed before the reference check, which stops at its first mismatch
void watchdog_finish(Env &env, const std::string &failures) {
  if (!failures.empty()) std::printf("watchdog failures%s\n", failures.c_str());
  env.check_all();
  if (!failures.empty()) env.bench.fail("watchdog" + failures);
}

}  // namespace

// The cycle of a watchdog timeout, found by an ABORT written around it, then
// a job that waits for completion-ring room far longer than the limit
void test_watchdog_cycle(Env &env) {
  std::vector<uint64_t> accepted;
  watchdog_setup(env, accepted);
  const size_t rest = static_cast<size_t>(cut_shape().nsc * cut_shape().nsym) - kCutTaken;
  std::string failures;

  // With its last progress an RE in cycle p, the job times out in cycle
  // p + WDOG_LIMIT + the restart delay. An ABORT in that cycle or before it
  // wins, a later one does not.
  const uint32_t abort_limit = 1000;
  env.driver.write(LM_REG_WDOG_LIMIT, abort_limit);
  const uint64_t timeout = abort_limit + kWatchdogRestartDelay;
  std::string abort_text;
  for (int offset = -3; offset <= 3; ++offset) {
    CutCase plan;
    plan.abort = static_cast<int>(timeout) + offset;
    plan.meets_timeout = offset == 0;
    CutOutcome outcome = run_cut(env, plan, accepted);
    uint32_t want = offset <= 0 ? LM_ST_ABORTED : LM_ST_TIMEOUT;
    abort_text += " " + std::to_string(plan.abort) + ":" + code_name(outcome.code);
    if (outcome.aborted != outcome.last_progress + static_cast<uint64_t>(plan.abort))
      env.bench.fail("cover: ABORT landed " + std::to_string(outcome.aborted - outcome.last_progress) +
                     " cycles after the last progress, planned " + std::to_string(plan.abort));
    if (outcome.code != want)
      failures += "; ABORT " + std::to_string(plan.abort) + " cycles after the last RE with WDOG_LIMIT " +
                  std::to_string(abort_limit) + ": " + code_name(outcome.code) + ", expected " + code_name(want) +
                  " for a timeout " + std::to_string(timeout) + " cycles after it";
    // The late beats of an aborted job are discarded, those of a timed-out one dropped, also when
    // the abort meets the timeout
    size_t counted = offset < 0 ? 0 : rest;
    if (outcome.drops != counted || outcome.outputs != kCutTaken)
      failures += "; ABORT " + std::to_string(plan.abort) + ": the late beats gave " +
                  std::to_string(outcome.outputs - kCutTaken) + " outputs and " + std::to_string(outcome.drops) +
                  " drops, expected 0 and " + std::to_string(counted);
  }
  std::printf("watchdog limit %u: outcome by ABORT cycle after the last RE:%s\n", abort_limit, abort_text.c_str());

  // The oldest job waits for completion-ring room for ten limits
  const uint32_t ring_limit = 1000;
  env.driver.write(LM_REG_WDOG_LIMIT, ring_limit);
  std::vector<Job *> held;
  for (int i = 0; i < 4; ++i) {
    JobConfig config = shape(i % 2 ? DIR_DOWNLINK : DIR_UPLINK, ALG_MMSE, 16, 4, 8, 8, 2, 2);
    held.push_back(&env.make_job(config, {}, stream_options(config)));
  }
  submit_and_fetch(env, held);
  for (Job *job : held) env.stream(*job);
  uint32_t consumed = static_cast<uint32_t>(env.driver.completions.size());
  const Job &waiting = *held[2];
  size_t waiting_beats =
      static_cast<size_t>(waiting.config.nsc * waiting.config.nsym * waiting.config.out_beats_per_re());
  uint64_t deadline = env.bench.cycle() + kHangCycles;
  while (!(beats_of(env, waiting).size() >= waiting_beats && env.source.idle() &&
           (env.driver.read(LM_REG_CPL_HEAD) & 0xffff) == ((consumed + 2) & 0xffff))) {
    if (env.bench.cycle() > deadline) env.bench.fail("the completion ring did not fill");
    env.bench.tick();
  }
  env.bench.ticks(10 * ring_limit);
  uint32_t head = env.driver.read(LM_REG_CPL_HEAD) & 0xffff;
  uint32_t progress = env.driver.read(LM_REG_PROGRESS);
  std::printf("ring full for %u cycles with WDOG_LIMIT %u: CPL_HEAD %u, PROGRESS 0x%08x\n", 10 * ring_limit,
              ring_limit, head, progress);
  if (head != ((consumed + 2) & 0xffff)) env.bench.fail("CPL_HEAD " + std::to_string(head) + " moved past a full ring");
  if (LM_PROGRESS_JOB(progress) != static_cast<uint32_t>(waiting.job_number()) || !(progress & LM_PROGRESS_VALID))
    env.bench.fail("cover: PROGRESS " + hex(progress, 8) + " does not name the job waiting for room");
  env.finish(kHangCycles);
  for (const Job *job : held)
    if (completion_code(env, *job) != LM_ST_OK)
      failures += "; job " + std::to_string(job->ring_index) + " behind a full completion ring completed " +
                  code_name(completion_code(env, *job));

  watchdog_finish(env, failures);
}

// An RE taken in around the timeout: before it, the job goes on; after it,
// the job times out and its later beats are dropped
void test_watchdog_late(Env &env) {
  std::vector<uint64_t> accepted;
  watchdog_setup(env, accepted);
  const size_t rest = static_cast<size_t>(cut_shape().nsc * cut_shape().nsym) - kCutTaken;
  std::string failures;

  // The last progress is an output RE, so the job times out WDOG_LIMIT plus
  // the output delay after it. An RE taken in q cycles after it is reported
  // q plus the input delay after it, and a report in the timeout's own cycle
  // still restarts the count, so the last q that saves the job is
  // WDOG_LIMIT - 1. Beats taken in before the timeout come out as REs of the
  // timed-out job, and beats after it are dropped.
  const uint32_t resume_limit = 1003;
  env.driver.write(LM_REG_WDOG_LIMIT, resume_limit);
  const int resume_timeout = static_cast<int>(resume_limit + kWatchdogRestartDelay);
  const int last_saving = resume_timeout - static_cast<int>(kWatchdogInputDelay);
  std::string resume_text;
  for (int offset = -2; offset <= static_cast<int>(kWatchdogInputDelay) + 1; ++offset) {
    CutCase plan;
    plan.resume = last_saving + offset;
    CutOutcome outcome = run_cut(env, plan, accepted);
    std::string name = "stream resumed " + std::to_string(plan.resume) + " cycles after the last RE with WDOG_LIMIT " +
                       std::to_string(resume_limit);
    resume_text += " " + std::to_string(plan.resume) + ":" + code_name(outcome.code);
    if (outcome.resumed != outcome.last_progress + static_cast<uint64_t>(plan.resume))
      env.bench.fail("cover: the stream resumed " + std::to_string(outcome.resumed - outcome.last_progress) +
                     " cycles after the last progress, planned " + std::to_string(plan.resume));
    if (offset <= 0 && outcome.code != LM_ST_OK) {
      failures += "; " + name + ": " + code_name(outcome.code) + ", expected OK";
      continue;
    }
    if (offset > 0 && outcome.code != LM_ST_TIMEOUT) {
      failures += "; " + name + ": " + code_name(outcome.code) + ", expected TIMEOUT";
      continue;
    }
    if (outcome.code == LM_ST_OK) {
      if (outcome.outputs != kCutTaken + rest || outcome.drops)
        failures += "; " + name + ": OK with " + std::to_string(outcome.outputs) + " outputs and " +
                    std::to_string(outcome.drops) + " drops, expected " + std::to_string(kCutTaken + rest) + " and 0";
      continue;
    }
    if (outcome.code != LM_ST_TIMEOUT) {
      failures += "; " + name + ": " + code_name(outcome.code);
      continue;
    }

    // One late beat a cycle from p + resume on; the beat in the timeout's cycle may go either way
    size_t before = static_cast<size_t>(std::max(0, resume_timeout - plan.resume));
    size_t late = outcome.outputs - kCutTaken;
    if (late < before || late > before + 1 || outcome.drops != rest - late)
      failures += "; " + name + ": TIMEOUT, " + std::to_string(late) + " late beats came out and " +
                  std::to_string(outcome.drops) + " were dropped, expected the " + std::to_string(before) +
                  " taken before the timeout out, or one more, and the rest dropped";
  }
  std::printf("watchdog limit %u: outcome by the cycle the stream resumed after the last RE:%s\n", resume_limit,
              resume_text.c_str());
  watchdog_finish(env, failures);
}
