// Top-level test of aborts that end a job's stream at once
#include "tests_abort.h"

#include <algorithm>
#include <array>
#include <cstddef>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "lm_regs.h"
#include "tests.h"

namespace {

// An awaited completion or transfer that takes longer than this many cycles is a hang. The small
// jobs here complete within a few thousand cycles of their last input.
constexpr uint64_t kHang = 30000;

// Cycles from the return of a descriptor read to the abort of its job
constexpr int kAbortDelay = 50;

// Cycles from the last beat before a cut to the abort, long enough for ingress to take every beat
constexpr int kSettle = 200;

const char *direction_name(int direction) { return direction == DIR_UPLINK ? "uplink" : "downlink"; }

// The cycle in which the last beat of each read burst returned, by the burst's address
class ReadReturns : public Component {
 public:
  explicit ReadReturns(Bench &bench) : bench_(bench) { bench.add(this); }

  uint64_t returned(uint64_t address) const {
    for (const Read &read : reads_)
      if (read.address == address && read.done) return read.done;
    return 0;
  }

  void sample(Vlm_top &top) override {
    // The memory drops its reads in reset, like the block
    if (!top.i_rst_n) {
      reads_.clear();
      next_ = 0;
      return;
    }
    if (top.o_axi_arvalid && top.i_axi_arready) reads_.push_back({top.o_axi_araddr, 0});
    if (top.i_axi_rvalid && top.o_axi_rready && top.i_axi_rlast && next_ < reads_.size())
      reads_[next_++].done = bench_.cycle();
  }
  void drive(Vlm_top &) override {}

 private:
  struct Read {
    uint64_t address;
    uint64_t done;
  };
  Bench &bench_;
  std::vector<Read> reads_;
  size_t next_ = 0;
};

struct Rig {
  SideSource antenna;
  SideSource layer;
  ReadReturns reads;
  explicit Rig(Env &env)
      : antenna(env.bench, env.source, PORT_ANTENNA), layer(env.bench, env.source, PORT_LAYER), reads(env.bench) {}
  SideSource &of(int direction) { return direction == DIR_UPLINK ? antenna : layer; }
};

std::vector<Beat> stream_of(const Job &job) { return stream_segment(job).beats; }

std::vector<Beat> part(const std::vector<Beat> &beats, size_t from, size_t to) {
  return std::vector<Beat>(beats.begin() + static_cast<std::ptrdiff_t>(from), beats.begin() + static_cast<std::ptrdiff_t>(to));
}

uint32_t model_word(const lm::Completion &completion) {
  return completion.bytes[0] | (completion.bytes[1] << 8) | (completion.bytes[2] << 16) |
         (static_cast<uint32_t>(completion.bytes[3]) << 24);
}

uint32_t beat_lane(const lm::Beat &beat, size_t lane) {
  uint32_t value = 0;
  for (int b = 0; b < 4; ++b) value |= static_cast<uint32_t>(beat.data[4 * lane + static_cast<size_t>(b)]) << (8 * b);
  return value;
}

// One case: a reset with the output logs emptied, so that the job numbers used again find only
// their own beats, the watchdog off, and the case's jobs in the ring. Every job is checked
// against the reference, and DROP_COUNT must equal the beats that the case offered to be dropped.
class Case {
 public:
  Case(Env &env, Rig &rig, const std::string &title, const std::vector<JobConfig> &shapes,
       const std::vector<Job> *copies = nullptr)
      : env_(env), rig_(rig) {
    std::printf("case: %s\n", title.c_str());
    std::fflush(stdout);
    for (StreamSink *sink : {&env.antenna_sink, &env.layer_sink}) {
      sink->beats.clear();
      sink->cycles.clear();
    }
    env.reset(8);
    env.start();
    env.driver.write(LM_REG_WDOG_LIMIT, 0);
    if (copies) {
      for (const Job &job : *copies) env.jobs.push_back(job);
      for (size_t i = 0; i < copies->size(); ++i) jobs.push_back(&env.jobs[env.jobs.size() - copies->size() + i]);
    } else {
      for (const JobConfig &config : shapes) jobs.push_back(&env.make_job(config, {}, stream_options(config)));
    }
    for (Job *job : jobs) env.submit(*job);
    env.driver.doorbell();
  }

  std::vector<Job *> jobs;
  uint64_t dropped = 0;

  void step() {
    env_.bench.tick();
    env_.driver.service();
  }

  void wait(const std::string &what, const std::function<bool()> &done) {
    uint64_t deadline = env_.bench.cycle() + kHang;
    while (!done()) {
      if (env_.bench.cycle() > deadline) {
        std::printf("hang: STATUS 0x%08x PROGRESS 0x%08x DESC_HEAD %u CPL_HEAD %u DROP_COUNT %u, %zu completions\n",
                    env_.driver.read(LM_REG_STATUS), env_.driver.read(LM_REG_PROGRESS),
                    env_.driver.read(LM_REG_DESC_HEAD), env_.driver.read(LM_REG_CPL_HEAD),
                    env_.driver.read(LM_REG_DROP_COUNT), env_.driver.completions.size());
        env_.bench.fail("no " + what + " within " + std::to_string(kHang) + " cycles");
      }
      step();
    }
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

  void push(int direction, const std::vector<Beat> &beats) { rig_.of(direction).push(beats); }

  // Offers beats and waits until the block has taken them all
  void send(int direction, const std::vector<Beat> &beats, const std::string &what) {
    SideSource &side = rig_.of(direction);
    side.push(beats);
    wait(what + " taken", [&] { return side.idle(); });
    idle(40);
  }

  // The same for beats that must be dropped and counted
  void drop(int direction, const std::vector<Beat> &beats, const std::string &what) {
    send(direction, beats, what);
    dropped += beats.size();
  }

  // An abort before the job's stream ends it where its input stands, or later when ingress reaches
  // it; the cases send no beat on that input in between
  void abort(const Job &job, int64_t taken) {
    env_.driver.write(LM_REG_ABORT, LM_ABORT(job.job_number()));
    uint32_t index = static_cast<uint32_t>(job.ring_index);
    env_.outcomes[index] = lm::kStatusAborted;
    env_.stream_ends[index] = taken;
    if (!taken) {
      uint64_t beats = env_.input_beats(job.config.direction);
      env_.end_inputs[index] = {beats, beats};
    }
    std::printf("[%llu] ABORT of job %d after %lld beats of its stream\n", static_cast<unsigned long long>(env_.bench.cycle()),
                job.ring_index, static_cast<long long>(taken));
  }

  // ABORT a set number of cycles after the job's descriptor read has returned, before its stream
  void abort_after_fetch(const Job &job) {
    uint64_t slot = env_.driver.slot_address(job.ring_index);
    wait("return of the descriptor read of job " + std::to_string(job.ring_index),
         [&] { return rig_.reads.returned(slot) != 0; });
    while (env_.bench.cycle() < rig_.reads.returned(slot) + kAbortDelay) step();
    abort(job, 0);
  }

  // Waits for the weights of the job's first time block, so that ingress takes its beats at once
  void wait_weights(const Job &job) {
    wait("first time block of job " + std::to_string(job.ring_index), [&] {
      uint32_t progress = env_.driver.read(LM_REG_PROGRESS);
      return LM_PROGRESS_JOB(progress) == static_cast<uint32_t>(job.job_number()) &&
             (progress & LM_PROGRESS_FIRST_TB);
    });
  }

  void wait_completion(const Job &job) {
    wait("completion of job " + std::to_string(job.ring_index), [&] { return find_completion(env_, job) != nullptr; });
  }

  // Sends the first `count` beats of the job's stream and aborts it once they have settled
  void cut(const Job &job, size_t count) {
    send(job.config.direction, part(stream_of(job), 0, count), "the first " + std::to_string(count) + " beats of job " +
                                                                   std::to_string(job.ring_index));
    idle(kSettle);
    abort(job, static_cast<int64_t>(count));
  }

  // Runs out every completion, then checks the jobs against the reference and the outcomes, which
  // the reference must give too, so that a changed stimulus cannot lose its case
  lm::Expected close(const std::vector<Outcome> &outcomes) {
    wait("drain of both inputs", [&] { return rig_.antenna.idle() && rig_.layer.idle(); });
    for (const Job *job : jobs) wait_completion(*job);
    idle(64);
    lm::Expected want = env_.check_all();
    check_outcomes(env_, want, outcomes);
    uint32_t count = env_.driver.read(LM_REG_DROP_COUNT);
    std::printf("DROP_COUNT %u, %llu beats offered to be dropped\n", count, static_cast<unsigned long long>(dropped));
    if (want.counters_min.drop != dropped || want.counters_max.drop != dropped)
      env_.bench.fail("cover: the reference drops " + std::to_string(want.counters_min.drop) + " to " +
                      std::to_string(want.counters_max.drop) + " beats, the case offers " + std::to_string(dropped));
    if (count != dropped) env_.bench.fail("MISMATCH DROP_COUNT " + std::to_string(count) + ", expected " + std::to_string(dropped));
    return want;
  }

 private:
  Env &env_;
  Rig &rig_;
};

void check_no_outputs(Env &env, const Job &job) {
  size_t count = beats_of(env, job).size();
  if (count)
    env.bench.fail("MISMATCH job " + std::to_string(job.ring_index) + ", aborted before its stream, gave " +
                   std::to_string(count) + " output beats");
}

// Shapes. The first is the uplink job of the failing case, one subcarrier block per RE.
JobConfig tiny(int direction) { return shape(direction, ALG_MMSE, 8, 1, 1, 4, 1, 1); }
JobConfig small(int direction, int variant) {
  if (direction == DIR_UPLINK)
    return variant ? shape(DIR_UPLINK, ALG_ZF, 16, 4, 4, 8, 2, 2) : shape(DIR_UPLINK, ALG_RZF, 32, 4, 4, 8, 2, 1);
  return variant ? shape(DIR_DOWNLINK, ALG_RZF, 16, 4, 4, 8, 2, 1) : shape(DIR_DOWNLINK, ALG_MMSE, 32, 8, 8, 8, 2, 2);
}
// Two beats to an uplink RE, so a cut can fall inside one
JobConfig wide(int direction) {
  return direction == DIR_UPLINK ? shape(DIR_UPLINK, ALG_MMSE, 64, 4, 4, 8, 2, 1)
                                 : shape(DIR_DOWNLINK, ALG_MMSE, 64, 4, 4, 8, 2, 1);
}
// Beats of the wide job before its abort: five REs and, on the uplink, half of the sixth
size_t cut_beats(const Job &job) { return 5 * static_cast<size_t>(job.config.beats_per_re()) + (job.config.beats_per_re() > 1); }

int older(const Job &job, int by) { return (job.job_number() - by) & 0xff; }

// A job that waits for its stream is aborted and its stream never comes, with the watchdog off.
// Behind it comes a job of the other direction, whose stream is offered from the doorbell on, or
// two jobs, the first of its own direction. Beats of an ended job dropped ahead of the aborted one
// on its input then flag it, because it takes the record when ingress ends it. The stream of the
// job behind it on the same input comes only after the abort, because its start of job would
// otherwise pass the aborted job as missing.
void waiting_case(Env &env, Rig &rig, int direction, bool same) {
  int behind = same ? direction : 1 - direction;
  std::vector<JobConfig> shapes = {tiny(direction), small(behind, 1)};
  if (same) shapes.push_back(small(1 - direction, 0));
  Case c(env, rig, std::string("abort of the ") + direction_name(direction) + " job waiting for a stream that never comes, " +
                       direction_name(behind) + " job behind",
         shapes);
  Job &aborted = *c.jobs[0];
  Job &next = *c.jobs[1];
  if (same)
    c.drop(direction, stray_beats(env, direction, older(aborted, 3), 2, true), "beats of an ended job");
  else
    c.push(behind, stream_of(next));
  c.abort_after_fetch(aborted);
  if (same) {
    c.push(behind, stream_of(next));
    c.push(1 - direction, stream_of(*c.jobs[2]));
  }
  c.wait_completion(aborted);
  std::vector<Outcome> outcomes = {{&aborted, LM_ST_ABORTED, same}, {&next, LM_ST_OK, false}};
  if (same) outcomes.push_back({c.jobs[2], LM_ST_OK, false});
  c.close(outcomes);
  check_no_outputs(env, aborted);
}

// A job is aborted while it takes its stream, inside an uplink RE. The rest of its stream, beats
// without a start of job behind it and a later start of job naming it come later and must be
// discarded without a count. It took the record of the beats dropped ahead of it, so the jobs
// behind it are clear.
void cut_case(Env &env, Rig &rig, int direction) {
  int other = 1 - direction;
  Case c(env, rig, std::string("abort of the ") + direction_name(direction) + " job taking its stream",
         {wide(direction), small(direction, 0), small(other, 1)});
  Job &aborted = *c.jobs[0];
  c.drop(direction, stray_beats(env, direction, older(aborted, 5), 3, true), "beats of an ended job");
  c.wait_weights(aborted);
  size_t taken = cut_beats(aborted);
  c.cut(aborted, taken);
  std::vector<Beat> stream = stream_of(aborted);
  c.send(direction, part(stream, taken, stream.size()), "the rest of the aborted stream");
  c.send(direction, stray_beats(env, direction, 0, 3, false), "beats without a start of job behind it");
  c.send(direction, stray_beats(env, direction, aborted.job_number(), 2, true), "a start of job naming the aborted job");
  c.push(direction, stream_of(*c.jobs[1]));
  c.push(other, stream_of(*c.jobs[2]));
  c.close({{&aborted, LM_ST_ABORTED, true}, {c.jobs[1], LM_ST_OK, false}, {c.jobs[2], LM_ST_OK, false}});
  check_cut_outputs(env, aborted, taken, taken);
}

// A job of the other direction is aborted in the queue while the job ahead of it takes its stream.
// Ingress reaches it later and ends it without a stream. Beats of an ended job on its input while
// the first job runs leave a record, which it takes. Its stream comes late or never, and the jobs
// behind it see the same either way.
void queued_case(Env &env, Rig &rig, int direction, bool late_stream) {
  int other = 1 - direction;
  Case c(env, rig, std::string("abort of the queued ") + direction_name(other) + " job behind the " + direction_name(direction) +
                       " job, its stream " + (late_stream ? "late" : "never sent"),
         {small(direction, 0), small(other, 0), small(other, 1), small(direction, 1)});
  Job &first = *c.jobs[0];
  Job &aborted = *c.jobs[1];
  std::vector<Beat> stream = stream_of(first);
  c.send(direction, part(stream, 0, stream.size() / 2), "the first half of job 0");
  c.drop(other, stray_beats(env, other, older(first, 2), 2, true), "beats of an ended job on the other input");
  c.abort(aborted, 0);
  c.send(direction, part(stream, stream.size() / 2, stream.size()), "the second half of job 0");
  if (late_stream) c.send(other, stream_of(aborted), "the late stream of the aborted job");
  c.push(other, stream_of(*c.jobs[2]));
  c.push(direction, stream_of(*c.jobs[3]));
  c.close({{&first, LM_ST_OK, false},
           {&aborted, LM_ST_ABORTED, true},
           {c.jobs[2], LM_ST_OK, false},
           {c.jobs[3], LM_ST_OK, false}});
  check_no_outputs(env, aborted);
}

// The stream of a job aborted before it comes after the job's completion, while the next job of
// its input waits. Beats of an ended job dropped before (`stale_first`) or after it flag the next
// job, because the late stream touches no record. Beats without a start of job behind the late
// stream belong to it and are discarded.
void late_case(Env &env, Rig &rig, int direction, bool stale_first) {
  int other = 1 - direction;
  Case c(env, rig, std::string("late ") + direction_name(direction) + " stream of an aborted job, beats of an ended job " +
                       (stale_first ? "before" : "after") + " it",
         {small(direction, 1), small(direction, 0), small(other, 0)});
  Job &aborted = *c.jobs[0];
  c.abort_after_fetch(aborted);
  c.wait_completion(aborted);
  if (stale_first) c.drop(direction, stray_beats(env, direction, older(aborted, 9), 2, true), "beats of an ended job");
  c.send(direction, stream_of(aborted), "the late stream of the aborted job");
  c.send(direction, stray_beats(env, direction, 0, 2, false), "beats without a start of job behind it");
  if (!stale_first) c.drop(direction, stray_beats(env, direction, older(aborted, 9), 2, true), "beats of an ended job");
  c.push(direction, stream_of(*c.jobs[1]));
  c.push(other, stream_of(*c.jobs[2]));
  c.close({{&aborted, LM_ST_ABORTED, false}, {c.jobs[1], LM_ST_OK, true}, {c.jobs[2], LM_ST_OK, false}});
  check_no_outputs(env, aborted);
}

// What the jobs behind the first one give: completions, outputs and block records
struct Trace {
  std::vector<std::array<uint32_t, 8>> completions;
  std::vector<std::vector<Beat>> outputs;
  std::vector<std::vector<uint8_t>> records;
  uint32_t drop_count = 0;
};

Trace trace_behind(Env &env, const std::vector<Job *> &jobs) {
  Trace trace;
  for (size_t i = 1; i < jobs.size(); ++i) {
    const Job &job = *jobs[i];
    trace.completions.push_back(find_completion(env, job)->words);
    trace.outputs.push_back(beats_of(env, job));
    std::vector<uint8_t> bytes(128u * static_cast<size_t>(job.config.blocks()));
    env.memory.read(job.config.record_base, bytes.data(), bytes.size());
    trace.records.push_back(bytes);
  }
  trace.drop_count = env.driver.read(LM_REG_DROP_COUNT);
  return trace;
}

void compare_traces(Env &env, const Trace &plain, const Trace &run, const std::string &what) {
  std::string name = "MISMATCH " + what + ": ";
  if (run.drop_count != plain.drop_count)
    env.bench.fail(name + "DROP_COUNT " + std::to_string(run.drop_count) + ", without the abort " +
                   std::to_string(plain.drop_count));
  for (size_t i = 0; i < plain.completions.size(); ++i) {
    std::string job = "job " + std::to_string(i + 1);
    if (run.completions[i] != plain.completions[i])
      env.bench.fail(name + job + " completed " + status_text(run.completions[i][0]) + ", without the abort " +
                     status_text(plain.completions[i][0]));
    if (run.outputs[i].size() != plain.outputs[i].size())
      env.bench.fail(name + job + " gave " + std::to_string(run.outputs[i].size()) + " beats, without the abort " +
                     std::to_string(plain.outputs[i].size()));
    for (size_t b = 0; b < plain.outputs[i].size(); ++b) {
      const Beat &x = run.outputs[i][b];
      const Beat &y = plain.outputs[i][b];
      if (x.lanes != y.lanes || x.last != y.last || x.user != y.user)
        env.bench.fail(name + job + " beat " + std::to_string(b) + " differs from the run without the abort");
    }
    if (run.records[i] != plain.records[i]) env.bench.fail(name + job + " block records differ from the run without the abort");
  }
}

// The jobs behind a job whose stream does come must see what they see when it is not aborted:
// the same job copies run without the abort, aborted while the first job takes its stream, and
// aborted before its stream, which then comes late. Beats of an ended job ahead of the first job
// leave a record, which the first job takes in all three runs, at its start of job or at its end.
void identity_case(Env &env, Rig &rig, int direction) {
  int other = 1 - direction;
  std::vector<Job> copies;
  Trace plain;
  for (int run = 0; run < 3; ++run) {
    const char *titles[3] = {"without an abort", "with an abort while the first job takes its stream",
                             "with an abort before the first job's stream"};
    Case c(env, rig, std::string(direction_name(direction) + std::string(" jobs ")) + titles[run],
           {wide(direction), small(direction, 1), small(other, 0)}, run ? &copies : nullptr);
    if (!run)
      for (Job *job : c.jobs) copies.push_back(*job);
    Job &first = *c.jobs[0];
    std::vector<Beat> stream = stream_of(first);
    size_t taken = cut_beats(first);
    std::vector<Beat> stale = stray_beats(env, direction, older(first, 4), 2, true);
    c.drop(direction, stale, "beats of an ended job");
    if (run == 2) c.abort_after_fetch(first);
    if (run == 1) {
      c.wait_weights(first);
      c.cut(first, taken);
      c.send(direction, part(stream, taken, stream.size()), "the rest of the aborted stream");
    } else {
      if (run == 2) c.wait_completion(first);
      c.send(direction, stream, "the stream of job 0");
    }
    c.push(direction, stream_of(*c.jobs[1]));
    c.push(other, stream_of(*c.jobs[2]));
    c.close({{&first, run ? LM_ST_ABORTED : LM_ST_OK, true},
             {c.jobs[1], LM_ST_OK, false},
             {c.jobs[2], LM_ST_OK, false}});
    Trace trace = trace_behind(env, c.jobs);
    if (!run) {
      plain = trace;
      continue;
    }
    compare_traces(env, plain, trace, std::string(direction_name(direction)) + " jobs " + titles[run]);
    if (run == 1) check_cut_outputs(env, first, taken, taken);
    else check_no_outputs(env, first);
  }
  std::printf("%s: the jobs behind an aborted job equal those behind a job that is not aborted\n",
              direction_name(direction));
}

}  // namespace

void check_outcomes(Env &env, const lm::Expected &want, const std::vector<Outcome> &outcomes) {
  for (const Outcome &outcome : outcomes) {
    const Job &job = *outcome.job;
    const lm::Completion *model = nullptr;
    for (const lm::Completion &completion : want.completions)
      if (completion.job_index == static_cast<uint32_t>(job.ring_index)) model = &completion;
    if (!model) env.bench.fail("cover: the reference has no completion for job " + std::to_string(job.ring_index));
    uint32_t word = model_word(*model);
    bool care = model->care[2] & LM_FLAG_DROPPED;
    bool flagged = LM_CPL_FLAGS(word) & LM_FLAG_DROPPED;
    if (static_cast<int>(LM_CPL_CODE(word)) != outcome.code || !care || flagged != outcome.dropped)
      env.bench.fail("cover: the reference gives job " + std::to_string(job.ring_index) + " " + status_text(word) +
                     (care ? "" : " with DROPPED open") + ", the case is built for code " +
                     std::to_string(outcome.code) + (outcome.dropped ? " with" : " without") + " DROPPED");

    const Completion *got = find_completion(env, job);
    if (!got) env.bench.fail("no completion for job " + std::to_string(job.ring_index));
    uint32_t actual = got->words[0];
    std::printf("job %3d %s %-9s %s\n", job.ring_index, job.config.direction == DIR_UPLINK ? "UL" : "DL",
                outcome.dropped ? "DROPPED" : "clear", status_text(actual).c_str());
    if (static_cast<int>(LM_CPL_CODE(actual)) != outcome.code ||
        static_cast<bool>(LM_CPL_FLAGS(actual) & LM_FLAG_DROPPED) != outcome.dropped)
      env.bench.fail("MISMATCH job " + std::to_string(job.ring_index) + " completed " + status_text(actual) +
                     ", expected code " + std::to_string(outcome.code) + (outcome.dropped ? " with" : " without") +
                     " DROPPED");
  }
}

std::vector<Beat> stray_beats(Env &env, int direction, int named, int count, bool start) {
  std::vector<Beat> beats(static_cast<size_t>(count));
  int lanes = direction == DIR_UPLINK ? kAntennaLanes : kLayerLanes;
  for (int i = 0; i < count; ++i) {
    Beat &beat = beats[static_cast<size_t>(i)];
    for (int n = 0; n < lanes; ++n) beat.lanes.push_back(static_cast<uint32_t>(env.bench.rng()()));
    beat.last = i + 1 == count;
    beat.user = user_word(start && i == 0 ? kUserStart : 0, named);
  }
  return beats;
}

// The outputs of a job aborted after it had taken between `least` and `most` beats of its stream:
// one RE for every RE it took and one for the RE that the abort left open, the model's beats up
// to some point and zero beats with the aborted flag from there. The open RE comes out aborted,
// without tlast and with a clip bit from the part it saw.
CancelledOutputs check_cut_outputs(Env &env, const Job &job, size_t least, size_t most) {
  std::vector<Beat> got = beats_of(env, job);
  size_t per_re = static_cast<size_t>(job.config.beats_per_re());
  size_t per_out = static_cast<size_t>(job.config.out_beats_per_re());
  size_t fewest = (least + per_re - 1) / per_re;
  size_t most_res = (most + per_re - 1) / per_re;
  size_t res = got.size() / per_out;
  std::string name = "MISMATCH aborted job " + std::to_string(job.ring_index) + " (" + job.label + ") ";
  std::string taken = least == most ? std::to_string(most) : std::to_string(least) + " to " + std::to_string(most);
  if (got.size() % per_out || res < fewest || res > most_res)
    env.bench.fail(name + "gave " + std::to_string(got.size()) + " beats for " + taken +
                   " beats taken before its abort, expected " + std::to_string(fewest * per_out) +
                   (most_res != fewest ? " to " + std::to_string(most_res * per_out) : ""));

  // Whether the last RE out may be whole, or the one the abort left open
  bool may_be_whole = res * per_re >= least && res * per_re <= most;
  bool may_be_open = res > 0 && std::max(least, (res - 1) * per_re + 1) <= std::min(most, res * per_re - 1);

  std::map<uint32_t, lm::StatusCode> outcomes = env.outcomes;
  std::map<uint32_t, int64_t> ends = env.stream_ends;
  env.outcomes.erase(static_cast<uint32_t>(job.ring_index));
  env.stream_ends.erase(static_cast<uint32_t>(job.ring_index));
  lm::Expected full = env.expected();
  env.outcomes = outcomes;
  env.stream_ends = ends;
  std::vector<const lm::Beat *> want;
  for (const lm::OutBeat &beat : job.config.direction == DIR_UPLINK ? full.mlyr : full.mant)
    if (beat.job_index == static_cast<uint32_t>(job.ring_index)) want.push_back(&beat.beat);
  if (want.size() < got.size())
    env.bench.fail("cover: the reference gives job " + std::to_string(job.ring_index) + " only " +
                   std::to_string(want.size()) + " beats");

  CancelledOutputs result;
  result.expected = want.size();
  for (size_t i = 0; i < got.size(); ++i) {
    const lm::Beat &model = *want[i];
    const Beat &beat = got[i];
    bool last_re = i / per_out + 1 == res;
    bool open = last_re && may_be_open;
    if (!(beat.user & kUserAborted)) {
      if (result.cancelled || (last_re && !may_be_whole))
        env.bench.fail(name + "beat " + std::to_string(i) + ": tuser " + hex(beat.user, 4) + " without the aborted flag" +
                       (result.cancelled ? " after an aborted beat" : " on the RE the abort left open"));
      bool same = beat.user == model.user && beat.last == model.last;
      for (size_t lane = 0; lane < beat.lanes.size() && same; ++lane) same = beat.lanes[lane] == beat_lane(model, lane);
      if (!same)
        env.bench.fail(name + "beat " + std::to_string(i) + " differs from the model's: tuser " + hex(beat.user, 4) +
                       " expected " + hex(model.user, 4) + ", or its lanes or tlast");
      ++result.normal;
      continue;
    }
    uint16_t user = static_cast<uint16_t>(model.user | kUserAborted);
    uint16_t mask = open ? static_cast<uint16_t>(~kUserClip) : 0xffff;
    bool last_ok = beat.last == model.last || (open && !beat.last);
    if ((beat.user & mask) != (user & mask) || !last_ok)
      env.bench.fail(name + "beat " + std::to_string(i) + ": tuser " + hex(beat.user, 4) + " tlast " +
                     std::to_string(beat.last) + ", expected " + hex(user, 4) + " tlast " + std::to_string(model.last) +
                     (open ? " or 0" : ""));
    for (uint32_t value : beat.lanes)
      if (value) env.bench.fail(name + "beat " + std::to_string(i) + ": aborted beat with lanes not 0");
    ++result.cancelled;
  }
  std::printf("job %d: %zu beats as computed, %zu aborted, for %s beats taken\n", job.ring_index, result.normal,
              result.cancelled, taken.c_str());
  return result;
}

void test_abort_stream(Env &env) {
  env.memory.timing.read_latency_min = 4;
  env.memory.timing.read_latency_max = 24;
  Rig rig(env);
  int cases = 0;
  for (int direction : {DIR_UPLINK, DIR_DOWNLINK}) {
    waiting_case(env, rig, direction, false);
    waiting_case(env, rig, direction, true);
    cut_case(env, rig, direction);
    queued_case(env, rig, direction, true);
    queued_case(env, rig, direction, false);
    late_case(env, rig, direction, true);
    late_case(env, rig, direction, false);
    identity_case(env, rig, direction);
    cases += 10;
  }
  std::printf("%d abort cases\n", cases);
}
