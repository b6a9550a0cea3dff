// Top-level test of short resets in mid-traffic
#include "tests_reset.h"

#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "lm_regs.h"
#include "tests.h"

namespace {

constexpr uint64_t kHangCycles = 200000;
constexpr uint64_t kQuietCycles = 300;
constexpr uint32_t kStatusAfterReset = 0x100;
constexpr int kIngressFifoBeats = 128;

// Cycles with i_rst_n high, counted from 1, in which the ports first open after a reset. The
// reset reaches the units two cycles after the port, and ingress holds tready low in its own
// first cycle out of reset.
constexpr int kPreadyCycle = 2;
constexpr int kTreadyCycle = 4;

enum Phase { PHASE_BUILD, PHASE_STREAM, PHASE_DRAIN, PHASE_STALLED, PHASE_COUNT };
const char *const kPhaseNames[] = {"weight build", "stream", "drain", "stalled output"};

struct Cut {
  int direction = DIR_UPLINK;
  int phase = PHASE_BUILD;
  int length = 1;
};

// 64x16 MMSE in three frequency blocks and two time blocks
JobConfig cut_shape(int direction) { return shape(direction, ALG_MMSE, 64, 16, 16, 48, 4, 2); }

StreamSink &output_of(Env &env, int direction) {
  return direction == DIR_UPLINK ? env.layer_sink : env.antenna_sink;
}

bool output_held(Env &env, int direction) {
  Vlm_top &top = env.bench.top();
  if (direction == DIR_UPLINK) return top.o_mlyr_tvalid && !top.i_mlyr_tready;
  return top.o_mant_tvalid && !top.i_mant_tready;
}

std::string user_text(uint16_t user) { return hex(user, 4) + " (job " + std::to_string(user >> 8) + ")"; }

// Two more beats of the cut job, without its start of job, so that a beat waits on its input
// through the reset even when the rest of its stream was taken before
StreamSegment stray_beats(const Job &job) {
  StreamSegment whole = stream_segment(job);
  StreamSegment stray;
  stray.port = whole.port;
  stray.beats_per_re = whole.beats_per_re;
  stray.label = "stray beats of the cut job";
  for (size_t i = whole.beats.size() - 2; i < whole.beats.size(); ++i) {
    Beat beat = whole.beats[i];
    beat.user = static_cast<uint16_t>(beat.user & ~kUserStart);
    stray.beats.push_back(beat);
  }
  return stray;
}

// Counts the cycles with i_rst_n high after a reset until o_pready and a stream tready are first
// high, and fails on any stream or AXI handshake before kTreadyCycle
class ReleaseWatch : public Component {
 public:
  explicit ReleaseWatch(Env &env) : env_(env) { env.bench.add(this); }

  int pready_cycle = 0;
  int tready_cycle = 0;

  void sample(Vlm_top &top) override {
    if (!top.i_rst_n) {
      high_cycles_ = 0;
      pready_cycle = 0;
      tready_cycle = 0;
      return;
    }
    if (tready_cycle && pready_cycle) return;
    ++high_cycles_;
    if (top.o_pready && !pready_cycle) pready_cycle = high_cycles_;
    if ((top.o_sant_tready || top.o_slyr_tready) && !tready_cycle) tready_cycle = high_cycles_;
    bool open = top.o_sant_tready || top.o_slyr_tready || top.o_mant_tvalid || top.o_mlyr_tvalid ||
                top.o_axi_arvalid || top.o_axi_rready || top.o_axi_awvalid || top.o_axi_wvalid || top.o_axi_bready;
    if (open && high_cycles_ < kTreadyCycle)
      env_.bench.fail("a stream or AXI handshake is high in cycle " + std::to_string(high_cycles_) +
                      " after the reset, expected low up to cycle " + std::to_string(kTreadyCycle - 1));
  }
  void drive(Vlm_top &) override {}

 private:
  Env &env_;
  int high_cycles_ = 0;
};

// Runs the cut job's traffic up to the phase of its reset and describes the state there
std::string run_to_phase(Env &env, const Cut &cut, const Job &job) {
  StreamSink &sink = output_of(env, cut.direction);
  uint64_t accepted_before = env.source.accepted();
  uint64_t started = env.bench.cycle();
  size_t stream_beats = static_cast<size_t>(job.config.nsc * job.config.nsym * job.config.beats_per_re());

  switch (cut.phase) {
    case PHASE_BUILD: {
      uint64_t at = started + static_cast<uint64_t>(env.bench.uniform(4, 1800));
      wait_until(env, kHangCycles, "the cycle of the reset", [&] { return env.bench.cycle() >= at; });
      if (!sink.beats.empty()) env.bench.fail("cover: the cut job gave outputs before its reset in the weight build");
      break;
    }
    case PHASE_STREAM: {
      // Past the ingress FIFO, which fills ahead of the first weights
      uint64_t target = static_cast<uint64_t>(env.bench.uniform(kIngressFifoBeats + 12, static_cast<int>(stream_beats) - 8));
      wait_until(env, kHangCycles, "input beats of the cut job",
                 [&] { return env.source.accepted() - accepted_before >= target; });
      break;
    }
    case PHASE_DRAIN: {
      size_t target = static_cast<size_t>(env.bench.uniform(48, 60));
      wait_until(env, kHangCycles, "outputs of the cut job", [&] { return sink.beats.size() >= target; });
      break;
    }
    default: {
      size_t target = static_cast<size_t>(env.bench.uniform(4, 24));
      wait_until(env, kHangCycles, "a held output of the cut job",
                 [&] { return sink.beats.size() >= target && output_held(env, cut.direction); });
      break;
    }
  }

  char text[200];
  std::snprintf(text, sizeof text, "%llu cycles after the doorbell, %llu input and %zu output beats%s",
                static_cast<unsigned long long>(env.bench.cycle() - started),
                static_cast<unsigned long long>(env.source.accepted() - accepted_before), sink.beats.size(),
                output_held(env, cut.direction) ? ", an output held" : "");
  return text;
}

// Reset for the given rising edges with an APB read and a stream beat waiting, both of which must
// be offered in the first cycle after it. Marks where each output stood at the reset and returns
// the cycle of its last edge.
uint64_t reset_with_access(Env &env, ReleaseWatch &watch, const Job &cut_job, int length, size_t (&marks)[2]) {
  env.source.push(stray_beats(cut_job));
  std::shared_ptr<ApbAccess> status = env.apb.post(false, LM_REG_STATUS);

  // The first tick's edge still sees i_rst_n high, the release tick's edge the last low one
  env.bench.set_reset(true);
  env.bench.tick();
  marks[0] = env.layer_sink.beats.size();
  marks[1] = env.antenna_sink.beats.size();
  env.bench.ticks(static_cast<uint64_t>(length - 1));
  env.new_epoch();
  env.bench.set_reset(false);
  env.bench.tick();

  uint64_t edge = env.bench.cycle();
  uint64_t first = edge + 1;
  Vlm_top &top = env.bench.top();
  if (!top.i_rst_n) env.bench.fail("i_rst_n still low after the reset");
  if (!top.i_sant_tvalid && !top.i_slyr_tvalid) env.bench.fail("no stream beat offered in the first cycle after reset");
  wait_until(env, 64, "the STATUS read after reset", [&] { return status->done; });
  if (status->start_cycle != first || status->slave_error || status->read_data != kStatusAfterReset)
    env.bench.fail("STATUS read in the first cycle after reset: started in cycle " + std::to_string(status->start_cycle) +
                   ", expected " + std::to_string(first) + ", data " + hex(status->read_data, 8) +
                   (status->slave_error ? ", PSLVERR" : ""));
  wait_until(env, 64, "tready after reset", [&] { return watch.tready_cycle != 0; });
  std::printf("        o_pready high from cycle %d and tready from cycle %d with i_rst_n high\n", watch.pready_cycle,
              watch.tready_cycle);
  if (watch.pready_cycle != kPreadyCycle || watch.tready_cycle != kTreadyCycle)
    env.bench.fail("o_pready first high in cycle " + std::to_string(watch.pready_cycle) + " and tready in cycle " +
                   std::to_string(watch.tready_cycle) + " after the reset, expected " + std::to_string(kPreadyCycle) +
                   " and " + std::to_string(kTreadyCycle));
  return edge;
}

// Nothing may leave either output between the reset and the first RE of a new job. A sink notes
// a beat in the cycle before the edge that takes it.
void check_quiet(Env &env, const size_t (&marks)[2], uint64_t edge, const char *when) {
  for (StreamSink *sink : {&env.layer_sink, &env.antenna_sink}) {
    size_t mark = marks[sink == &env.layer_sink ? 0 : 1];
    if (sink->beats.size() == mark) continue;
    const Beat &beat = sink->beats[mark];
    env.bench.fail(std::string("output beat on ") + (sink == &env.layer_sink ? "mlyr" : "mant") + " " +
                   std::to_string(sink->cycles[mark] + 1 - edge) + " cycles after the reset edge, " + when + ": tuser " +
                   user_text(beat.user) + ", lane 0 " + hex(beat.lanes.empty() ? 0 : beat.lanes[0], 8));
  }
}

void run_cut(Env &env, ReleaseWatch &watch, const Cut &cut, int number) {
  env.memory.timing = AxiTiming{};
  env.memory.timing.read_latency_min = 4;
  env.memory.timing.read_latency_max = 16;
  double ready = cut.phase == PHASE_STALLED ? 0.05 : 1.0;
  env.layer_sink.ready = ready;
  env.antenna_sink.ready = ready;

  // Cut job at full rate
  JobConfig config = cut_shape(cut.direction);
  Job &cut_job = env.make_job(config, {}, stream_options(config));
  submit_and_fetch(env, {&cut_job});
  env.stream(cut_job);
  std::string state = run_to_phase(env, cut, cut_job);
  lm::Expected before = env.expected();
  env.check_outputs(before, true);

  std::printf("cut %2d: %s job %d, reset of %d cycle%s from edge %llu in its %s, %s\n", number,
              cut.direction == DIR_UPLINK ? "uplink" : "downlink", cut_job.ring_index, cut.length,
              cut.length == 1 ? "" : "s", static_cast<unsigned long long>(env.bench.cycle() + 2),
              kPhaseNames[cut.phase], state.c_str());
  std::fflush(stdout);
  size_t marks[2] = {0, 0};
  uint64_t edge = reset_with_access(env, watch, cut_job, cut.length, marks);

  // Rings again, and no job until the cut stream has been dropped and a while has passed
  env.start();
  wait_until(env, kHangCycles, "the drop of the cut stream", [&] { return env.source.idle(); });
  while (env.bench.cycle() < edge + kQuietCycles) env.bench.tick();
  check_quiet(env, marks, edge, "with no job queued");

  // An uplink and a downlink job in either order under heavy back-pressure
  busy_traffic(env, 0.02);
  JobConfig up = cut_shape(DIR_UPLINK);
  JobConfig down = cut_shape(DIR_DOWNLINK);
  bool up_first = env.bench.chance(0.5);
  Job &one = env.make_job(up_first ? up : down, {}, stream_options(up_first ? up : down));
  Job &two = env.make_job(up_first ? down : up, {}, stream_options(up_first ? down : up));
  submit_and_fetch(env, {&one, &two});
  env.stream(one);
  env.stream(two);
  env.finish(kHangCycles);

  // The first beat of each output after the reset is its new job's first RE
  for (const Job *job : {&one, &two}) {
    bool uplink = job->config.direction == DIR_UPLINK;
    const StreamSink &sink = uplink ? env.layer_sink : env.antenna_sink;
    size_t mark = marks[uplink ? 0 : 1];
    uint16_t want = user_word(kUserStart, job->job_number());
    if (sink.beats.size() > mark && sink.beats[mark].user != want)
      env.bench.fail(std::string("first beat on ") + (uplink ? "mlyr" : "mant") + " after the reset has tuser " +
                     user_text(sink.beats[mark].user) + ", expected the first RE of job " +
                     std::to_string(job->job_number()) + " " + user_text(want));
  }
  lm::Expected want = env.check_all();
  for (const Job *job : {&one, &two}) expect_status(env, want, *job, lm::kStatusOk, 0, LM_FLAG_SHORT | LM_FLAG_MISSING);
  env.next_batch();
}

}  // namespace

// Resets of one, two and several cycles, each in four phases of an uplink and a downlink job
void test_reset_short(Env &env) {
  ReleaseWatch watch(env);
  env.reset(10);
  env.start();

  int number = 0;
  for (int length_kind = 0; length_kind < 3; ++length_kind) {
    for (int phase = 0; phase < PHASE_COUNT; ++phase) {
      for (int direction : {DIR_UPLINK, DIR_DOWNLINK}) {
        Cut cut;
        cut.direction = direction;
        cut.phase = phase;
        cut.length = length_kind == 0 ? 1 : length_kind == 1 ? 2 : env.bench.uniform(3, 12);
        run_cut(env, watch, cut, number++);
      }
    }
  }
  std::printf("%d resets, each followed by an uplink and a downlink job exact against the reference\n", number);
}
