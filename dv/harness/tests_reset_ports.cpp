// Top-level test of the ports through resets dropped into busy traffic
#include "tests_reset_ports.h"

#include <algorithm>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "lm_regs.h"
#include "tests.h"

namespace {

constexpr uint64_t kHangCycles = 200000;
constexpr int kRounds = 24;
constexpr int kMaxBlocks = 12;

enum Handshake { OPEN_PREADY, OPEN_SANT, OPEN_SLYR, OPEN_RREADY, OPEN_BREADY, OPEN_COUNT };
const char *const kHandshakeNames[OPEN_COUNT] = {"o_pready", "o_sant_tready", "o_slyr_tready", "o_axi_rready",
                                                  "o_axi_bready"};

enum Point { POINT_TIME, POINT_READS, POINT_WRITES, POINT_FLOWING, POINT_HELD, POINT_INPUT, POINT_COUNT };
const char *const kPointNames[POINT_COUNT] = {"a random cycle", "reads outstanding", "writes outstanding",
                                              "an output beat", "an output held", "an input beat"};

enum ApbAtReset { APB_IDLE, APB_SETUP, APB_ACCESS };

// What the ports carried in one cycle
struct PortState {
  int reads = 0;
  int writes = 0;
  bool held[2] = {false, false};  // by StreamPort
  bool flowing[2] = {false, false};
  bool input = false;
  bool psel = false;
  bool penable = false;
};

// Checks every cycle in reset and the quiet time after it, and times the handshakes out of reset
class PortWatch : public Component {
 public:
  explicit PortWatch(Env &env) : env_(env) { env.bench.add(this); }

  // Set from the release until a job is posted
  bool quiet = false;

  const PortState &last() const { return last_; }
  uint64_t released() const { return released_; }
  uint64_t reset_cycles() const { return reset_cycles_; }
  uint64_t ready_in_reset() const { return ready_in_reset_; }
  uint64_t valid_in_reset() const { return valid_in_reset_; }
  long opened(int handshake) const { return opened_[handshake]; }
  long first_write() const { return first_write_; }

  void sample(Vlm_top &top) override {
    uint64_t now = env_.bench.cycle() + 1;
    if (!top.i_rst_n) {
      in_reset_ = true;
      ++reset_cycles_;
      ready_in_reset_ += top.i_mant_tready || top.i_mlyr_tready;
      valid_in_reset_ += top.o_mant_tvalid || top.o_mlyr_tvalid;
      check_reset(top);
      last_.reads = 0;
      last_.writes = 0;
      return;
    }
    if (in_reset_) {
      in_reset_ = false;
      released_ = now;
      quiet = true;
      std::fill(std::begin(opened_), std::end(opened_), -1L);
      first_write_ = -1;
    }

    const bool open[OPEN_COUNT] = {static_cast<bool>(top.o_pready), static_cast<bool>(top.o_sant_tready),
                                   static_cast<bool>(top.o_slyr_tready), static_cast<bool>(top.o_axi_rready),
                                   static_cast<bool>(top.o_axi_bready)};
    for (int i = 0; i < OPEN_COUNT; ++i)
      if (open[i] && opened_[i] < 0) opened_[i] = static_cast<long>(now - released_);
    if (top.o_axi_awvalid && first_write_ < 0) first_write_ = static_cast<long>(now - released_);
    if (quiet) check_quiet(top, now);

    if (top.o_axi_arvalid && top.i_axi_arready) ++last_.reads;
    if (top.i_axi_rvalid && top.o_axi_rready && top.i_axi_rlast) --last_.reads;
    if (top.o_axi_awvalid && top.i_axi_awready) ++last_.writes;
    if (top.i_axi_bvalid && top.o_axi_bready) --last_.writes;
    last_.held[PORT_ANTENNA] = top.o_mant_tvalid && !top.i_mant_tready;
    last_.held[PORT_LAYER] = top.o_mlyr_tvalid && !top.i_mlyr_tready;
    last_.flowing[PORT_ANTENNA] = top.o_mant_tvalid && top.i_mant_tready;
    last_.flowing[PORT_LAYER] = top.o_mlyr_tvalid && top.i_mlyr_tready;
    last_.input = (top.i_sant_tvalid && top.o_sant_tready) || (top.i_slyr_tvalid && top.o_slyr_tready);
    last_.psel = top.i_psel;
    last_.penable = top.i_penable;
  }

  void drive(Vlm_top &) override {}

 private:
  void check_reset(Vlm_top &top) {
    std::string seen;
    if (top.o_pready) seen += " o_pready";
    if (top.o_sant_tready) seen += " o_sant_tready";
    if (top.o_slyr_tready) seen += " o_slyr_tready";
    if (top.o_axi_arvalid) seen += " o_axi_arvalid";
    if (top.o_axi_awvalid) seen += " o_axi_awvalid";
    if (top.o_axi_wvalid) seen += " o_axi_wvalid";
    if (!seen.empty()) env_.bench.fail("high while i_rst_n is low:" + seen);

    if (top.o_mant_tvalid && top.i_mant_tready) seen += " mant beat";
    if (top.o_mlyr_tvalid && top.i_mlyr_tready) seen += " mlyr beat";
    if (top.i_axi_rvalid && top.o_axi_rready) seen += " R beat";
    if (top.i_axi_bvalid && top.o_axi_bready) seen += " B response";
    if (!seen.empty()) env_.bench.fail("transfer while i_rst_n is low:" + seen);
  }

  void check_quiet(Vlm_top &top, uint64_t now) {
    std::string seen;
    if (top.o_axi_arvalid) seen += " o_axi_arvalid";
    if (top.o_axi_awvalid) seen += " o_axi_awvalid";
    if (top.o_axi_wvalid) seen += " o_axi_wvalid";
    if (top.o_mant_tvalid) seen += " o_mant_tvalid";
    if (top.o_mlyr_tvalid) seen += " o_mlyr_tvalid";
    if (top.o_irq) seen += " o_irq";
    if (!seen.empty())
      env_.bench.fail("high " + std::to_string(now - released_) + " cycles after i_rst_n rose, with no job posted:" +
                      seen);
  }

  Env &env_;
  PortState last_;
  bool in_reset_ = false;
  uint64_t released_ = 0;
  uint64_t reset_cycles_ = 0;
  uint64_t ready_in_reset_ = 0;
  uint64_t valid_in_reset_ = 0;
  long opened_[OPEN_COUNT] = {-1, -1, -1, -1, -1};
  long first_write_ = -1;
};

bool reached(const PortState &state, Point point) {
  switch (point) {
    case POINT_READS: return state.reads > 0;
    case POINT_WRITES: return state.writes > 0;
    case POINT_FLOWING: return state.flowing[0] || state.flowing[1];
    case POINT_HELD: return state.held[0] || state.held[1];
    case POINT_INPUT: return state.input;
    default: return true;
  }
}

JobConfig traffic_shape(Bench &bench, int direction) {
  const int antennas[] = {16, 32, 64};
  for (;;) {
    int m = antennas[bench.uniform(0, 2)];
    int k = std::min(m, 4 << bench.uniform(0, 2));
    JobConfig config = shape(direction, bench.uniform(0, 2), m, k, 4 << bench.uniform(0, 2), 8 * bench.uniform(2, 6),
                             bench.uniform(2, 4), bench.uniform(1, 2));
    if (config.blocks() <= kMaxBlocks) return config;
  }
}

void draw_traffic(Env &env) {
  AxiTiming &timing = env.memory.timing;
  timing.read_latency_min = env.bench.uniform(2, 10);
  timing.read_latency_max = timing.read_latency_min + env.bench.uniform(0, 40);
  timing.write_latency = env.bench.uniform(2, 40);
  timing.r_valid = 0.5 + 0.05 * env.bench.uniform(0, 10);
  timing.ar_ready = 0.5 + 0.05 * env.bench.uniform(0, 10);
  timing.aw_ready = 0.5 + 0.05 * env.bench.uniform(0, 10);
  timing.w_ready = 0.5 + 0.05 * env.bench.uniform(0, 10);
  timing.b_valid = 0.5 + 0.05 * env.bench.uniform(0, 10);
  const double ready[] = {0.05, 0.25, 1.0};
  env.layer_sink.ready = ready[env.bench.uniform(0, 2)];
  env.antenna_sink.ready = ready[env.bench.uniform(0, 2)];
}

std::string state_text(const PortState &state) {
  std::string text = std::to_string(state.reads) + " read and " + std::to_string(state.writes) +
                     " write bursts outstanding";
  const char *names[2] = {"mant", "mlyr"};
  for (int port : {PORT_LAYER, PORT_ANTENNA})
    text += std::string(", ") + names[port] + (state.held[port] ? " held" : state.flowing[port] ? " flowing" : " idle");
  if (state.input) text += ", an input beat";
  return text;
}

// The access that reset meets: a write that must leave no trace, or a read
std::shared_ptr<ApbAccess> post_cut_access(Env &env, const std::vector<Job *> &jobs, std::string &text) {
  uint32_t value = static_cast<uint32_t>(env.bench.rng()());
  int tail = jobs.back()->ring_index + 1;
  switch (env.bench.uniform(0, 9)) {
    case 0: text = "write of CTRL"; return env.apb.post(true, LM_REG_CTRL, value & 1);
    case 1: text = "write of IRQ_ENABLE"; return env.apb.post(true, LM_REG_IRQ_ENABLE, value & 7);
    case 2: text = "write of IRQ_COAL_COUNT"; return env.apb.post(true, LM_REG_IRQ_COAL_COUNT, value & 0xff);
    case 3: text = "write of IRQ_COAL_TIMER"; return env.apb.post(true, LM_REG_IRQ_COAL_TIMER, value & 0xffffff);
    case 4: text = "write of WDOG_LIMIT"; return env.apb.post(true, LM_REG_WDOG_LIMIT, value | 1);
    case 5:
      text = "doorbell one past the jobs";
      return env.apb.post(true, LM_REG_DESC_TAIL, static_cast<uint32_t>(tail + 1));
    case 6: {
      const Job &job = *jobs[static_cast<size_t>(env.bench.uniform(0, static_cast<int>(jobs.size()) - 1))];
      text = "ABORT of job " + std::to_string(job.job_number());
      return env.apb.post(true, LM_REG_ABORT, 0x80000000u | static_cast<uint32_t>(job.job_number()));
    }
    case 7: text = "write of COUNTER_CLEAR"; return env.apb.post(true, LM_REG_COUNTER_CLEAR, value);
    case 8: text = "W1C of IRQ_STATUS"; return env.apb.post(true, LM_REG_IRQ_STATUS, 0x7);
    default: {
      std::vector<RegisterSpec> map = register_map();
      const RegisterSpec &spec = map[static_cast<size_t>(env.bench.uniform(0, static_cast<int>(map.size()) - 1))];
      text = std::string("read of ") + spec.name;
      return env.apb.post(false, spec.address);
    }
  }
}

// Registers read ahead of each reset, the sixteen SAT_COUNT registers last and added up
struct AheadRegister {
  const char *name;
  uint32_t address;
  bool hex;
};
const std::vector<AheadRegister> kAhead = {
    {"STATUS", LM_REG_STATUS, true},           {"IRQ_STATUS", LM_REG_IRQ_STATUS, true},
    {"PROGRESS", LM_REG_PROGRESS, true},       {"DESC_HEAD", LM_REG_DESC_HEAD, false},
    {"CPL_HEAD", LM_REG_CPL_HEAD, false},      {"DROP_COUNT", LM_REG_DROP_COUNT, false},
    {"CLIP_COUNT", LM_REG_CLIP_COUNT, false},  {"RETRY_COUNT", LM_REG_RETRY_COUNT, false},
    {"FAIL_COUNT", LM_REG_FAIL_COUNT, false},  {"DL_SAT_COUNT", LM_REG_DL_SAT_COUNT, false},
    {"SAT_COUNT", LM_REG_SAT_COUNT(0), false}};

struct Cover {
  int ahead_nonzero[16] = {};
  int lengths[4] = {0, 0, 0, 0};
  int both_directions = 0;
  int reads = 0;
  int writes = 0;
  int held = 0;
  int flowing = 0;
  int apb_setup = 0;
  int apb_access = 0;
  int first_read = 0;
  int first_write = 0;
};

struct Range {
  long least = -1;
  long most = -1;
  void add(long value) {
    if (least < 0 || value < least) least = value;
    most = std::max(most, value);
  }
};

struct OpenRange : Range {
  int after_job = 0;
  Range after_write;
};

class ResetRounds {
 public:
  explicit ResetRounds(Env &env) : env_(env), watch_(env) {}

  void run(int round);
  void summary();

 private:
  std::vector<Job *> traffic();
  void drop_reset(int round, int length, ApbAtReset apb, Point point, const std::vector<Job *> &jobs);
  void check_registers(const std::vector<std::shared_ptr<ApbAccess>> &reads, const std::vector<uint32_t> &want,
                       const std::vector<std::string> &names, uint64_t first);
  void fresh_jobs();
  void print_opened(uint64_t posted);

  Env &env_;
  PortWatch watch_;
  Cover cover_;
  OpenRange opened_[OPEN_COUNT];
  int jobs_checked_ = 0;
};

// Two or three jobs of both directions, streamed at once
std::vector<Job *> ResetRounds::traffic() {
  draw_traffic(env_);
  std::vector<int> directions = {DIR_UPLINK, DIR_DOWNLINK};
  if (env_.bench.chance(0.5)) directions.push_back(env_.bench.uniform(0, 1));
  std::shuffle(directions.begin(), directions.end(), env_.bench.rng());

  // One ZF job with a copied layer retries, every symbol starts with a clipped sample, and outputs
  // shifted up saturate
  int dependent = env_.bench.uniform(0, static_cast<int>(directions.size()) - 1);
  std::vector<Job *> jobs;
  for (size_t i = 0; i < directions.size(); ++i) {
    JobConfig config = traffic_shape(env_.bench, directions[i]);
    if (static_cast<int>(i) == dependent) config = shape(config.direction, ALG_ZF, config.m, config.k, config.nb,
                                                         config.nsc, config.nsym, config.nt);
    config.out_shift += 6;
    Job &job = env_.make_job(config, {}, stream_options(config));
    if (static_cast<int>(i) == dependent) {
      make_dependent(env_.bench, job, 0, 1, 1, 0);
      job.symbols = make_symbols(env_.bench, job.config, job.channel, stream_options(job.config));
    }
    for (Symbol &symbol : job.symbols) symbol[0][0] = lane(32767, 0);
    jobs.push_back(&job);
  }
  watch_.quiet = false;
  submit_and_fetch(env_, jobs);

  // Beats without a start of job ahead of the first stream, dropped and counted
  StreamSegment stray = stream_segment(*jobs[0]);
  stray.beats.resize(static_cast<size_t>(env_.bench.uniform(1, 6)));
  for (Beat &beat : stray.beats) beat.user = static_cast<uint16_t>(beat.user & ~kUserStart);
  stray.label = "stray beats";
  env_.source.push(std::move(stray));

  double idle = 0.1 * env_.bench.uniform(0, 3);
  for (Job *job : jobs) env_.stream(*job, 0.0, idle);
  return jobs;
}

void ResetRounds::run(int round) {
  int length_kind = round % 4;
  int length = length_kind < 3 ? length_kind + 1 : env_.bench.uniform(4, 8);
  ApbAtReset apb = static_cast<ApbAtReset>((round / 4) % 3);
  Point point = static_cast<Point>(env_.bench.uniform(0, POINT_COUNT - 1));
  ++cover_.lengths[length_kind];

  std::vector<Job *> jobs = traffic();
  drop_reset(round, length, apb, point, jobs);
  fresh_jobs();
  env_.next_batch();
}

void ResetRounds::drop_reset(int round, int length, ApbAtReset apb, Point point, const std::vector<Job *> &jobs) {
  // Traffic for a while, then what the registers hold, which reset must clear. Counters only
  // grow, so a count read here is a floor for the count at the reset.
  uint64_t earliest = env_.bench.cycle() + static_cast<uint64_t>(env_.bench.uniform(20, 2500));
  auto all_done = [&] { return env_.completion_writes.size() >= jobs.size(); };
  while (env_.bench.cycle() < earliest && !all_done()) env_.bench.tick();
  std::string ahead;
  for (size_t i = 0; i < kAhead.size(); ++i) {
    uint32_t value = env_.driver.read(kAhead[i].address);
    if (i == kAhead.size() - 1) {
      for (int k = 1; k < 16; ++k) value += env_.driver.read(LM_REG_SAT_COUNT(k));
    }
    cover_.ahead_nonzero[i] += value != 0;
    ahead += std::string(i ? ", " : "") + kAhead[i].name + " " + (kAhead[i].hex ? hex(value) : std::to_string(value));
  }

  // On to the chosen point, or until the jobs have all completed
  bool met = false;
  for (;;) {
    met = reached(watch_.last(), point);
    if (met || all_done()) break;
    if (env_.bench.cycle() > earliest + kHangCycles)
      env_.bench.fail("timed out waiting for " + std::string(kPointNames[point]));
    env_.bench.tick();
  }

  // The access that reset meets, in its setup phase or in its access phase
  env_.apb.reset_cuts = true;
  std::shared_ptr<ApbAccess> cut;
  std::string cut_text;
  if (apb != APB_IDLE) {
    cut = post_cut_access(env_, jobs, cut_text);
    env_.bench.tick();
    if (apb == APB_ACCESS) env_.bench.tick();
  }

  // Outputs ready through half of the resets, so that a beat there would be taken
  if (env_.bench.chance(0.5)) {
    env_.layer_sink.ready = 1.0;
    env_.antenna_sink.ready = 1.0;
  }

  // The first tick's edge still sees i_rst_n high, so its sample is the last cycle before reset
  env_.bench.set_reset(true);
  env_.bench.tick();
  PortState before = watch_.last();
  size_t completed = env_.completion_writes.size();
  std::string flight;
  int directions = 0;
  for (size_t i = completed; i < jobs.size(); ++i) {
    const Job &job = *jobs[i];
    directions |= 1 << job.config.direction;
    flight += std::string(flight.empty() ? "" : " and ") +
              (job.config.direction == DIR_UPLINK ? "uplink" : "downlink") + " job " + std::to_string(job.job_number());
  }
  if (flight.empty()) flight = "no job";

  if (cut) {
    bool setup = before.psel && !before.penable;
    bool access = before.psel && before.penable;
    if (apb == APB_SETUP && (!setup || !cut->cut))
      env_.bench.fail("the APB access was not in its setup phase at the reset");
    if (apb == APB_ACCESS && (!access || !cut->done))
      env_.bench.fail("the APB access did not complete its access phase just before the reset");
    cover_.apb_setup += apb == APB_SETUP;
    cover_.apb_access += apb == APB_ACCESS;
    cut_text += apb == APB_SETUP ? " in its setup phase" : " in its access phase";
  } else {
    cut_text = "no APB access";
  }
  cover_.both_directions += directions == 3;
  cover_.reads += before.reads > 0;
  cover_.writes += before.writes > 0;
  cover_.held += before.held[0] || before.held[1];
  cover_.flowing += before.flowing[0] || before.flowing[1];

  std::printf("round %2d: reset of %d cycle%s from cycle %llu at %s%s, %s in flight, %s, %s\n", round, length,
              length == 1 ? "" : "s", static_cast<unsigned long long>(env_.bench.cycle() + 1), kPointNames[point],
              met ? "" : " (not reached, after the jobs)", flight.c_str(), state_text(before).c_str(),
              cut_text.c_str());
  std::printf("  read ahead of it: %s\n", ahead.c_str());

  // The stream sources share the reset, so the rest of the streams is never offered
  env_.source.clear();
  env_.new_epoch();

  // The accesses run back to back from the first cycle after reset. The first reads a read-only
  // register or writes a read-write one, which is read back next, and the rest read the whole map.
  std::vector<RegisterSpec> map = register_map();
  std::shuffle(map.begin(), map.end(), env_.bench.rng());
  std::vector<std::shared_ptr<ApbAccess>> reads;
  std::vector<uint32_t> want;
  std::vector<std::string> names;
  std::shared_ptr<ApbAccess> first_write;
  RegisterSpec written{};
  uint32_t written_value = 0;
  if (env_.bench.chance(0.5)) {
    std::vector<RegisterSpec> choices;
    for (const RegisterSpec &spec : map)
      if (spec.access == 'W' && spec.address != LM_REG_DESC_TAIL) choices.push_back(spec);
    written = choices[static_cast<size_t>(env_.bench.uniform(0, static_cast<int>(choices.size()) - 1))];
    written_value = static_cast<uint32_t>(env_.bench.rng()()) & written.mask;
    if (written_value == written.reset) written_value ^= written.mask & (~written.mask + 1);
    first_write = env_.apb.post(true, written.address, written_value);
    std::rotate(map.begin(), std::find_if(map.begin(), map.end(), [&](const RegisterSpec &spec) {
                  return spec.address == written.address;
                }), map.end());
    ++cover_.first_write;
  } else {
    std::stable_partition(map.begin(), map.end(), [](const RegisterSpec &spec) { return spec.access == 'R'; });
    ++cover_.first_read;
  }
  for (const RegisterSpec &spec : map) {
    reads.push_back(env_.apb.post(false, spec.address));
    want.push_back(first_write && spec.address == written.address ? written_value : spec.reset);
    names.push_back(spec.name);
  }

  env_.bench.ticks(static_cast<uint64_t>(length - 1));
  env_.bench.set_reset(false);
  env_.bench.tick();
  uint64_t release = env_.bench.cycle() + 1;
  uint64_t first = release;
  env_.apb.reset_cuts = false;

  // Nothing else runs on APB, so the accesses go back to back from the first cycle
  if (first_write) {
    while (!first_write->done) env_.bench.tick();
    if (first_write->start_cycle != first || first_write->done_cycle != first + 1 || first_write->slave_error)
      env_.bench.fail(std::string("write of ") + written.name + " in the first cycle after reset: setup in cycle " +
                      std::to_string(first_write->start_cycle) + ", done " + std::to_string(first_write->done_cycle) +
                      ", expected " + std::to_string(first) + " and " + std::to_string(first + 1) +
                      (first_write->slave_error ? ", PSLVERR" : ""));
    first += 2;
  }
  check_registers(reads, want, names, first);
  if (watch_.released() != release)
    env_.bench.fail("i_rst_n rose in cycle " + std::to_string(watch_.released()) + ", expected " +
                    std::to_string(release));
  std::printf("  %s %s from the first cycle after reset, then the other %zu registers at reset value\n",
              first_write ? "wrote and read back" : "read", names.front().c_str(), reads.size() - 1);
  if (first_write) env_.driver.write(written.address, written.reset);

  // Rings set up and enabled, and still nothing may leave until a job is posted
  env_.start();
  env_.bench.ticks(static_cast<uint64_t>(env_.bench.uniform(20, 300)));
}

void ResetRounds::check_registers(const std::vector<std::shared_ptr<ApbAccess>> &reads,
                                  const std::vector<uint32_t> &want, const std::vector<std::string> &names,
                                  uint64_t first) {
  for (size_t i = 0; i < reads.size(); ++i) {
    const ApbAccess &access = *reads[i];
    while (!access.done) env_.bench.tick();
    uint64_t setup = first + 2 * i;
    if (access.start_cycle != setup || access.done_cycle != setup + 1)
      env_.bench.fail("read of " + names[i] + " after reset: setup in cycle " + std::to_string(access.start_cycle) +
                      ", done " + std::to_string(access.done_cycle) + ", expected " + std::to_string(setup) + " and " +
                      std::to_string(setup + 1));
    if (access.slave_error) env_.bench.fail("PSLVERR reading " + names[i] + " after reset");
    if (access.read_data != want[i])
      env_.bench.fail("MISMATCH " + names[i] + " read " + std::to_string(access.start_cycle - watch_.released()) +
                      " cycles after i_rst_n rose: expected " + hex(want[i], 8) + " got " + hex(access.read_data, 8));
  }
}

void ResetRounds::fresh_jobs() {
  draw_traffic(env_);
  env_.layer_sink.ready = std::max(env_.layer_sink.ready, 0.25);
  env_.antenna_sink.ready = std::max(env_.antenna_sink.ready, 0.25);
  bool uplink_first = env_.bench.chance(0.5);
  JobConfig one = traffic_shape(env_.bench, uplink_first ? DIR_UPLINK : DIR_DOWNLINK);
  JobConfig two = traffic_shape(env_.bench, uplink_first ? DIR_DOWNLINK : DIR_UPLINK);
  Job &first = env_.make_job(one, {}, stream_options(one));
  Job &second = env_.make_job(two, {}, stream_options(two));

  uint64_t posted = env_.bench.cycle() + 1;
  watch_.quiet = false;
  submit_and_fetch(env_, {&first, &second});
  env_.stream(first);
  env_.stream(second);
  env_.finish(kHangCycles);

  lm::Expected want = env_.check_all();
  for (const Job *job : {&first, &second})
    expect_status(env_, want, *job, lm::kStatusOk, 0, LM_FLAG_SHORT | LM_FLAG_MISSING | LM_FLAG_DROPPED);
  jobs_checked_ += 2;
  std::printf("  %s job %d and %s job %d exact against the reference\n", uplink_first ? "uplink" : "downlink",
              first.job_number(), uplink_first ? "downlink" : "uplink", second.job_number());
  print_opened(posted);
}

void ResetRounds::print_opened(uint64_t posted) {
  std::string text = "  cycles from i_rst_n rising to the first high:";
  for (int i = 0; i < OPEN_COUNT; ++i) {
    long cycles = watch_.opened(i);
    text += std::string(" ") + kHandshakeNames[i] + " ";
    if (cycles < 0) {
      text += "never";
      continue;
    }
    text += std::to_string(cycles);
    OpenRange &range = opened_[i];
    range.add(cycles);
    if (watch_.released() + static_cast<uint64_t>(cycles) < posted) continue;
    ++range.after_job;
    long after_write = cycles - watch_.first_write();
    text += " (after the doorbell";
    if (watch_.first_write() >= 0 && after_write >= 0) {
      range.after_write.add(after_write);
      text += ", " + std::to_string(after_write) + " after the first o_axi_awvalid";
    }
    text += ")";
  }
  std::printf("%s\n", text.c_str());
}

void ResetRounds::summary() {
  struct Need {
    const char *what;
    int count;
  };
  const Need needs[] = {{"of 1 cycle", cover_.lengths[0]},
                        {"of 2 cycles", cover_.lengths[1]},
                        {"of 3 cycles", cover_.lengths[2]},
                        {"of 4 to 8 cycles", cover_.lengths[3]},
                        {"with uplink and downlink jobs in flight", cover_.both_directions},
                        {"with reads outstanding", cover_.reads},
                        {"with writes outstanding", cover_.writes},
                        {"with an output held", cover_.held},
                        {"with an output flowing", cover_.flowing},
                        {"with an APB access in its setup phase", cover_.apb_setup},
                        {"with an APB access in its access phase", cover_.apb_access},
                        {"followed by a read first", cover_.first_read},
                        {"followed by a write first", cover_.first_write}};
  for (size_t i = 0; i < kAhead.size(); ++i)
    std::printf("resets with %s read nonzero ahead of them: %d\n", kAhead[i].name, cover_.ahead_nonzero[i]);
  for (const Need &need : needs) {
    std::printf("resets %s: %d\n", need.what, need.count);
    if (!need.count) env_.bench.fail(std::string("cover: no reset ") + need.what);
  }
  for (size_t i = 0; i < kAhead.size(); ++i)
    if (!cover_.ahead_nonzero[i])
      env_.bench.fail(std::string("cover: ") + kAhead[i].name + " never nonzero ahead of a reset");
  if (!watch_.ready_in_reset()) env_.bench.fail("cover: no output tready high while i_rst_n was low");

  for (int i = 0; i < OPEN_COUNT; ++i) {
    const OpenRange &range = opened_[i];
    std::printf("%s first high %ld to %ld cycles after i_rst_n rose", kHandshakeNames[i], range.least, range.most);
    if (range.after_job)
      std::printf(", after the doorbell in %d of %d resets", range.after_job, kRounds);
    if (range.after_write.least >= 0)
      std::printf(", %ld to %ld cycles after the first o_axi_awvalid", range.after_write.least, range.after_write.most);
    std::printf("\n");
  }
  std::printf("%d resets in %llu cycles with i_rst_n low, %llu of them with an output tready high and %llu with an "
              "output tvalid high\n",
              kRounds, static_cast<unsigned long long>(watch_.reset_cycles()),
              static_cast<unsigned long long>(watch_.ready_in_reset()),
              static_cast<unsigned long long>(watch_.valid_in_reset()));
  std::printf("%d jobs after the resets exact against the reference\n", jobs_checked_);
}

}  // namespace

void test_reset_ports(Env &env) {
  env.reset(10);
  env.start();
  ResetRounds rounds(env);
  for (int round = 0; round < kRounds; ++round) rounds.run(round);
  rounds.summary();
}
