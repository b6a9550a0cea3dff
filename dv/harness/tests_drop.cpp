// Top-level test of the dropped-beat records around an abort, a timeout and a change of direction
#include "tests_drop.h"

#include <cstddef>
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

#include "lm_regs.h"
#include "tests.h"
#include "tests_abort.h"

namespace {

constexpr uint64_t kWait = 200000;
constexpr uint32_t kWatchdog = 2500;

struct Feeds {
  SideSource antenna;
  SideSource layer;
  explicit Feeds(Env &env) : antenna(env.bench, env.source, PORT_ANTENNA), layer(env.bench, env.source, PORT_LAYER) {}
  SideSource &of(int direction) { return direction == DIR_UPLINK ? antenna : layer; }
};

std::vector<Beat> job_beats(const Job &job) { return stream_segment(job).beats; }

std::vector<Beat> slice(const std::vector<Beat> &beats, size_t from, size_t to) {
  return std::vector<Beat>(beats.begin() + static_cast<std::ptrdiff_t>(from), beats.begin() + static_cast<std::ptrdiff_t>(to));
}

void wait_completion(Env &env, const Job &job, const std::string &what) {
  uint64_t deadline = env.bench.cycle() + kWait;
  while (!find_completion(env, job)) {
    if (env.bench.cycle() > deadline) env.bench.fail("timed out waiting for the completion of " + what);
    env.bench.ticks(16);
    env.driver.service();
  }
}

void check_drops(Env &env, const lm::Expected &want, uint64_t offered) {
  uint32_t count = env.driver.read(LM_REG_DROP_COUNT);
  std::printf("DROP_COUNT %u, %llu loose beats offered, reference %llu to %llu\n", count,
              static_cast<unsigned long long>(offered), static_cast<unsigned long long>(want.counters_min.drop),
              static_cast<unsigned long long>(want.counters_max.drop));
  if (want.counters_min.drop != offered || want.counters_max.drop != offered)
    env.bench.fail("cover: the reference drops " + std::to_string(want.counters_min.drop) + " to " +
                   std::to_string(want.counters_max.drop) + " beats, the case offers " + std::to_string(offered));
}

JobConfig own_shape(int direction, int variant) {
  if (direction == DIR_UPLINK)
    return variant ? shape(DIR_UPLINK, ALG_ZF, 32, 4, 8, 16, 2, 2) : shape(DIR_UPLINK, ALG_MMSE, 64, 8, 8, 16, 2, 2);
  return variant ? shape(DIR_DOWNLINK, ALG_MMSE, 16, 4, 8, 16, 2, 2) : shape(DIR_DOWNLINK, ALG_RZF, 32, 4, 8, 16, 2, 1);
}

// One case: a reset with the output logs emptied, so that the job numbers
// used again find only their own beats, then the case's jobs fetched, and
// a count of the loose beats it offers. Each job is named by its direction
// and which of the two shapes of own_shape it takes.
class DropCase {
 public:
  DropCase(Env &env, Feeds &feeds, const std::vector<std::pair<int, int>> &shapes, uint32_t watchdog = 0)
      : env_(env), feeds_(feeds) {
    for (StreamSink *sink : {&env.antenna_sink, &env.layer_sink}) {
      sink->beats.clear();
      sink->cycles.clear();
    }
    env.reset(8);
    env.start();
    env.driver.poll(true);
    if (watchdog) env.driver.write(LM_REG_WDOG_LIMIT, watchdog);
    for (const auto &[direction, variant] : shapes) {
      JobConfig config = own_shape(direction, variant);
      jobs.push_back(&env.make_job(config, {}, stream_options(config)));
    }
    submit_and_fetch(env, jobs);
  }

  std::vector<Job *> jobs;
  uint64_t loose = 0;

  SideSource &feed(int direction) { return feeds_.of(direction); }

  // Offers beats on one input and waits until the block has taken them all
  void offer(int direction, const std::vector<Beat> &beats, const std::string &what) {
    SideSource &side = feeds_.of(direction);
    side.push(beats);
    wait_until(env_, kWait, what + " to be taken", [&] { return side.idle(); });
    env_.bench.ticks(40);
  }

  // The same for beats that no job may take, which are counted as loose
  void drop(int direction, const std::vector<Beat> &beats, const std::string &what) {
    offer(direction, beats, what);
    loose += beats.size();
  }

  void drop(int direction, int named, int count, bool start, const std::string &what) {
    drop(direction, stray_beats(env_, direction, named, count, start), what);
  }

  // What the reference is told of a job that the case ends
  void ends(const Job &job, lm::StatusCode code, int64_t taken) {
    env_.outcomes[static_cast<uint32_t>(job.ring_index)] = code;
    env_.stream_ends[static_cast<uint32_t>(job.ring_index)] = taken;
  }

  // Drains both inputs, runs out the jobs and checks them, their outcomes and the drop count
  void close(const std::vector<Outcome> &outcomes) {
    wait_until(env_, kWait, "both inputs to drain", [&] { return feeds_.antenna.idle() && feeds_.layer.idle(); });
    env_.finish(kWait);
    lm::Expected want = env_.check_all();
    check_outcomes(env_, want, outcomes);
    check_drops(env_, want, loose);
  }

 private:
  Env &env_;
  Feeds &feeds_;
};

// Abort with the watchdog off
//
// Jobs 0 to 3 alternate between `direction` and the other one, jobs 4 and 5
// take `direction` and jobs 6 and 7 the other one. Job 0 is aborted in the
// middle of its stream and job 3 in the queue. The rest of job 0's stream, a
// later start of job naming job 0 and job 3's whole stream are discarded
// without a count and touch no record. Job 3 takes the record of its input
// when ingress reaches it and ends it. Job 5's start of job ends job 4 as
// missing. Loose beats come on both inputs before, during and after the
// abort.
void abort_case(Env &env, Feeds &feeds, int direction) {
  int other = 1 - direction;
  DropCase c(env, feeds, {{direction, 0}, {other, 0}, {direction, 1}, {other, 1},
                          {direction, 0}, {direction, 0}, {other, 1}, {other, 1}});
  std::vector<Job *> &jobs = c.jobs;
  Job &first = *jobs[0];

  // An older job number and the beats behind it, ahead of job 0
  c.drop(direction, first.job_number() - 3, 3, true, "loose beats ahead of job 0");

  // Half of job 0, an older job number on the other input, then the abort
  std::vector<Beat> stream = job_beats(first);
  size_t half = stream.size() / 2 / static_cast<size_t>(first.config.beats_per_re()) *
                static_cast<size_t>(first.config.beats_per_re());
  c.offer(direction, slice(stream, 0, half), "the first half of job 0");
  size_t computed = half / static_cast<size_t>(first.config.beats_per_re()) *
                    static_cast<size_t>(first.config.out_beats_per_re());
  wait_until(env, kWait, "the outputs of the first half of job 0", [&] { return beats_of(env, first).size() >= computed; });
  c.drop(other, first.job_number() - 4, 2, true, "loose beats on the other input during job 0");
  env.driver.write(LM_REG_ABORT, LM_ABORT(first.job_number()));
  c.ends(first, lm::kStatusAborted, static_cast<int64_t>(half));
  c.offer(direction, slice(stream, half, stream.size()), "the second half of job 0");

  // A start of job naming the aborted job, while job 1 waits on the other input
  c.offer(direction, stray_beats(env, direction, first.job_number(), 2, true), "a start of job naming aborted job 0");
  env.driver.write(LM_REG_ABORT, LM_ABORT(jobs[3]->job_number()));
  c.ends(*jobs[3], lm::kStatusAborted, 0);
  c.offer(other, job_beats(*jobs[1]), "the stream of job 1");

  // Job 1's number again on its input while job 2 waits, then jobs 2 and 3
  c.drop(other, jobs[1]->job_number(), 2, true, "a start of job naming ended job 1");
  c.offer(direction, job_beats(*jobs[2]), "the stream of job 2");
  uint64_t reached = env.input_beats(other);
  env.end_inputs[static_cast<uint32_t>(jobs[3]->ring_index)] = {reached, reached};
  c.offer(other, job_beats(*jobs[3]), "the stream of aborted job 3");

  // An older job number ahead of job 4, which job 5's start of job then ends as missing, and
  // one on the other input that neither of them may take
  c.drop(direction, first.job_number() - 2, 2, true, "loose beats ahead of job 4");
  c.drop(other, first.job_number() - 6, 1, true, "an older job number on the other input while job 4 waits");
  c.offer(direction, job_beats(*jobs[5]), "the stream of job 5");

  // Beats without a start of job ahead of job 6 only
  c.drop(other, 0, 2, false, "beats without a start of job ahead of job 6");
  c.offer(other, job_beats(*jobs[6]), "the stream of job 6");
  c.offer(other, job_beats(*jobs[7]), "the stream of job 7");

  c.close({{jobs[0], LM_ST_ABORTED, true},
           {jobs[1], LM_ST_OK, true},
           {jobs[2], LM_ST_OK, false},
           {jobs[3], LM_ST_ABORTED, true},
           {jobs[4], LM_ST_OK, true},
           {jobs[5], LM_ST_OK, false},
           {jobs[6], LM_ST_OK, true},
           {jobs[7], LM_ST_OK, false}});
  if (!(find_completion(env, *jobs[4])->words[0] & (LM_FLAG_MISSING << 16)))
    env.bench.fail("MISMATCH job 4, passed by job 5's start of job, completed without MISSING");
  // Every RE of the first half was out before the abort, so none comes out aborted
  CancelledOutputs mid = check_cut_outputs(env, first, half, half);
  if (mid.cancelled || mid.normal != computed)
    env.bench.fail("MISMATCH job 0 gave " + std::to_string(mid.normal) + " computed and " + std::to_string(mid.cancelled) +
                   " aborted beats, expected the " + std::to_string(computed) + " of its first half, computed before the abort");
  if (!beats_of(env, *jobs[3]).empty()) env.bench.fail("MISMATCH job 3, aborted in the queue, gave output beats");
}

// Watchdog timeouts
//
// Job 0 times out in the middle of its stream and job 2 before its stream
// starts. The rest of job 0 and the whole stream of job 2 come after their
// timeouts and are dropped. Job 3 is aborted in the queue, so it ends as soon
// as ingress reaches it, without a timeout, and takes the record of its
// input. Its stream comes after its completion and is discarded without a
// count or a record.
void timeout_case(Env &env, Feeds &feeds, int direction) {
  int other = 1 - direction;
  DropCase c(env, feeds, {{direction, 0}, {other, 1}, {direction, 1}, {other, 0}, {direction, 0}, {other, 1}},
             kWatchdog);
  std::vector<Job *> &jobs = c.jobs;
  Job &first = *jobs[0];

  c.drop(direction, first.job_number() - 5, 3, true, "loose beats ahead of job 0");
  env.driver.write(LM_REG_ABORT, LM_ABORT(jobs[3]->job_number()));

  // Job 0 stops after five REs of its second symbol and times out
  std::vector<Beat> stream = job_beats(first);
  size_t taken = static_cast<size_t>((first.config.nsc + 5) * first.config.beats_per_re());
  c.offer(direction, slice(stream, 0, taken), "the first part of job 0");
  wait_completion(env, first, "job 0 by the watchdog");
  c.ends(first, lm::kStatusTimeout, static_cast<int64_t>(taken));

  // Its rest is dropped while job 1 waits on the other input
  c.drop(direction, slice(stream, taken, stream.size()), "the rest of timed-out job 0");
  c.offer(other, job_beats(*jobs[1]), "the stream of job 1");
  wait_completion(env, *jobs[2], "job 2 by the watchdog");
  c.ends(*jobs[2], lm::kStatusTimeout, 0);
  uint64_t reached = env.input_beats(other);
  env.end_inputs[static_cast<uint32_t>(jobs[3]->ring_index)] = {reached, reached};

  // Job 2's stream after its timeout, and an older number on the other input, while job 3 waits
  c.drop(direction, job_beats(*jobs[2]), "the stream of timed-out job 2");
  c.drop(other, jobs[1]->job_number(), 2, true, "a start of job naming ended job 1");
  wait_completion(env, *jobs[3], "aborted job 3");
  c.ends(*jobs[3], lm::kStatusAborted, 0);
  c.feed(other).push(job_beats(*jobs[3]));

  c.feed(direction).push(job_beats(*jobs[4]));
  c.feed(other).push(job_beats(*jobs[5]));
  c.close({{jobs[0], LM_ST_TIMEOUT, true},
           {jobs[1], LM_ST_OK, false},
           {jobs[2], LM_ST_TIMEOUT, false},
           {jobs[3], LM_ST_ABORTED, false},
           {jobs[4], LM_ST_OK, true},
           {jobs[5], LM_ST_OK, true}});
  size_t taken_res = taken / static_cast<size_t>(first.config.beats_per_re());
  CancelledOutputs cut = check_cancelled(env, first, true);
  if (cut.normal != taken_res * static_cast<size_t>(first.config.out_beats_per_re()))
    env.bench.fail("job 0 gave " + std::to_string(cut.normal) + " computed beats for the " + std::to_string(taken_res) +
                   " REs it took before the timeout");
  for (int i : {2, 3})
    if (!beats_of(env, *jobs[static_cast<size_t>(i)]).empty())
      env.bench.fail("job " + std::to_string(i) + ", timed out before its stream, gave output beats");
}

// A start of job that ends a stream short while a job of the other
// direction is next. Job 0 sends one of its two symbols and job 2's start
// of job follows at once on the same input, while job 1 of the other
// direction has not yet had its stream. Job 1 must still take its stream,
// because a start of job on the other input never ends the waiting job.
void short_case(Env &env, Feeds &feeds, int direction) {
  int other = 1 - direction;
  DropCase c(env, feeds, {{direction, 0}, {other, 1}, {direction, 0}});
  std::vector<Job *> &jobs = c.jobs;
  Job &first = *jobs[0];
  std::vector<Beat> stream = job_beats(first);
  size_t symbol = static_cast<size_t>(first.config.nsc * first.config.beats_per_re());
  c.drop(direction, first.job_number() - 7, 1, true, "an older job number ahead of job 0");
  c.offer(direction, slice(stream, 0, symbol), "the first symbol of job 0");
  c.feed(direction).push(job_beats(*jobs[2]));
  c.offer(other, job_beats(*jobs[1]), "the stream of job 1");
  c.close({{jobs[0], LM_ST_OK, true}, {jobs[1], LM_ST_OK, false}, {jobs[2], LM_ST_OK, false}});
}

}  // namespace

void test_drop_abort(Env &env) {
  env.memory.timing.read_latency_min = 4;
  env.memory.timing.read_latency_max = 24;
  env.layer_sink.ready = 0.9;
  env.antenna_sink.ready = 0.9;
  Feeds feeds(env);
  for (int direction : {DIR_UPLINK, DIR_DOWNLINK}) {
    std::printf("short stream, %s job first\n", direction == DIR_UPLINK ? "uplink" : "downlink");
    short_case(env, feeds, direction);
    std::printf("abort, %s job first\n", direction == DIR_UPLINK ? "uplink" : "downlink");
    abort_case(env, feeds, direction);
    std::printf("timeouts, %s job first\n", direction == DIR_UPLINK ? "uplink" : "downlink");
    timeout_case(env, feeds, direction);
  }
}
