// Randomized top-level test of aborts, timeouts, cut streams and stale beats
#include "tests_events.h"

#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "lm_regs.h"
#include "tests.h"
#include "tests_abort.h"

namespace {

constexpr uint64_t kHang = 150000;
constexpr int kCompletionLog2 = 2;

enum Event {
  EV_NONE,
  EV_ABORT_QUEUED,
  EV_ABORT_FETCH,
  EV_ABORT_WEIGHTS,
  EV_ABORT_STREAM,
  EV_TIMEOUT_MID,
  EV_TIMEOUT_NONE,
  EV_ABORT_TIMEOUT_MID,
  EV_ABORT_TIMEOUT_NONE,
  EV_SHORT,
  EV_MISSING,
  EV_MALFORMED,
  EV_DESC_ERR,
  EV_ABORT_LATE,
  EV_ABORT_DONE,
  EV_KINDS
};

const char *const kEventNames[EV_KINDS] = {"none",
                                           "abort in the queue",
                                           "abort at descriptor fetch",
                                           "abort in the weight path",
                                           "abort mid-stream",
                                           "timeout mid-stream",
                                           "timeout before the stream",
                                           "abort mid-stream, rest later",
                                           "abort before the stream, late",
                                           "stream cut short",
                                           "stream missing",
                                           "malformed descriptor",
                                           "descriptor read error",
                                           "abort after the whole stream",
                                           "abort waiting for ring room"};

// Draw weights of the events of a batch's jobs
const int kEventWeights[EV_KINDS] = {7, 2, 1, 2, 3, 2, 1, 1, 1, 2, 1, 1, 1, 2, 0};

bool passive(Event event) { return event == EV_NONE || event == EV_ABORT_QUEUED; }
bool needs_watchdog(Event event) { return event == EV_TIMEOUT_MID || event == EV_TIMEOUT_NONE; }
// Events that wait for the job's completion and may then send the rest of its stream
bool ends_early(Event event) {
  return event == EV_TIMEOUT_MID || event == EV_TIMEOUT_NONE || event == EV_ABORT_TIMEOUT_MID ||
         event == EV_ABORT_TIMEOUT_NONE;
}
bool runs(Event event) { return event != EV_MALFORMED && event != EV_DESC_ERR; }

// One input port with its own queue, so that both inputs can be offered at
// once. It must be added after the harness's source, which stays idle and
// drives tvalid low.
class Feed : public Component {
 public:
  Feed(Env &env, StreamPort port) : env_(env), port_(port) { env.bench.add(this); }

  double gap = 0.0;
  std::map<size_t, uint64_t> last_taken;  // by job, the cycle its last beat was taken

  void push(const std::vector<Beat> &beats, size_t first, size_t end, long job) {
    for (size_t i = first; i < end && i < beats.size(); ++i) queue_.push_back({beats[i], job});
  }
  void push(const std::vector<Beat> &beats, long job) { push(beats, 0, beats.size(), job); }
  bool idle() const { return queue_.empty(); }
  uint64_t taken() const { return taken_; }
  uint64_t pushed() const { return taken_ + queue_.size(); }

  void sample(Vlm_top &top) override {
    fired_ = valid_ && (port_ == PORT_ANTENNA ? top.o_sant_tready : top.o_slyr_tready);
    if (fired_) env_.bench.note_activity();
  }

  void drive(Vlm_top &top) override {
    if (fired_) {
      const Entry &entry = queue_.front();
      if (env_.source.on_accept) env_.source.on_accept(entry.beat);
      if (entry.job >= 0) last_taken[static_cast<size_t>(entry.job)] = env_.bench.cycle();
      queue_.pop_front();
      ++taken_;
      valid_ = false;
    }
    if (!valid_ && !queue_.empty() && !env_.bench.in_reset() && !env_.bench.chance(gap)) {
      put_beat(top, port_, queue_.front().beat);
      valid_ = true;
    }
    if (!valid_) return;
    if (port_ == PORT_ANTENNA)
      top.i_sant_tvalid = 1;
    else
      top.i_slyr_tvalid = 1;
  }

 private:
  struct Entry {
    Beat beat;
    long job;
  };
  Env &env_;
  StreamPort port_;
  std::deque<Entry> queue_;
  bool valid_ = false;
  bool fired_ = false;
  uint64_t taken_ = 0;
};

// Read bursts as they cross the AR and R channels, in order because every read uses ID 0
class ReadWatch : public Component {
 public:
  struct Read {
    uint64_t address;
    uint64_t issued;
    uint64_t done;
  };
  explicit ReadWatch(Env &env) : env_(env) { env.bench.add(this); }

  std::vector<Read> reads;

  // Only while no read is outstanding
  void clear() {
    reads.clear();
    returned_ = 0;
  }

  // Cycle the last burst into [low, high) returned, 0 for none
  uint64_t last_done(uint64_t low, uint64_t high) const {
    uint64_t last = 0;
    for (const Read &read : reads)
      if (read.address >= low && read.address < high) last = std::max(last, read.done);
    return last;
  }

  void sample(Vlm_top &top) override {
    if (top.o_axi_arvalid && top.i_axi_arready) reads.push_back({top.o_axi_araddr, env_.bench.cycle(), 0});
    if (top.i_axi_rvalid && top.o_axi_rready && top.i_axi_rlast && returned_ < reads.size())
      reads[returned_++].done = env_.bench.cycle();
  }
  void drive(Vlm_top &) override {}

  // First burst into [low, high) issued at or after `since`
  const Read *find(uint64_t low, uint64_t high, uint64_t since) const {
    for (const Read &read : reads)
      if (read.issued >= since && read.address >= low && read.address < high) return &read;
    return nullptr;
  }
  bool outstanding(uint64_t low, uint64_t high) const {
    for (size_t i = returned_; i < reads.size(); ++i)
      if (reads[i].address >= low && reads[i].address < high) return true;
    return false;
  }

 private:
  Env &env_;
  size_t returned_ = 0;
};

// The first cycle each output beat was valid on its port, in the order the sinks took them
class OutputWatch : public Component {
 public:
  explicit OutputWatch(Env &env) : env_(env) { env.bench.add(this); }

  std::vector<uint64_t> first_valid[2];

  void clear() {
    first_valid[0].clear();
    first_valid[1].clear();
  }

  void sample(Vlm_top &top) override {
    if (!top.i_rst_n) return;
    watch(PORT_ANTENNA, top.o_mant_tvalid, top.i_mant_tready);
    watch(PORT_LAYER, top.o_mlyr_tvalid, top.i_mlyr_tready);
  }
  void drive(Vlm_top &) override {}

 private:
  void watch(int port, bool valid, bool ready) {
    if (valid && !pending_[port]) {
      pending_[port] = true;
      since_[port] = env_.bench.cycle();
    }
    if (valid && ready) {
      first_valid[port].push_back(since_[port]);
      pending_[port] = false;
    }
  }
  Env &env_;
  bool pending_[2] = {false, false};
  uint64_t since_[2] = {0, 0};
};

// Holds both outputs off now and then, well inside the watchdog limit
class OutputHolds : public Component {
 public:
  explicit OutputHolds(Env &env) : env_(env) { env.bench.add(this); }

  double ready = 1.0;
  int longest = 0;  // 0 for no holds
  uint64_t holds = 0;

  void sample(Vlm_top &) override {
    Bench &bench = env_.bench;
    if (bench.cycle() < until_) return;
    holding_ = longest > 0 && !holding_;
    int length = holding_ ? bench.uniform(longest / 4, longest) : bench.uniform(300, 3000);
    if (holding_) ++holds;
    until_ = bench.cycle() + static_cast<uint64_t>(length);
    env_.layer_sink.ready = holding_ ? 0.0 : ready;
    env_.antenna_sink.ready = holding_ ? 0.0 : ready;
  }
  void drive(Vlm_top &) override {}

 private:
  Env &env_;
  bool holding_ = false;
  uint64_t until_ = 0;
};

struct Plan {
  size_t job = 0;  // index into env.jobs
  Event event = EV_NONE;
  int direction = DIR_UPLINK;
  bool closer = false;
  bool fetch_abort = false;   // ABORT written as soon as its descriptor read is issued
  bool h_fault = false;       // an error response on one H beat
  bool stale_stream = false;  // a job that takes no stream gets one anyway
  bool late_rest = false;     // the rest of a timed-out stream comes after the timeout
  bool pause = false;         // the stream stops for less than the watchdog limit
  size_t cut = 0;             // beats sent before the event
  int delay = 0;              // cycles from the trigger to the abort
  size_t res_before_abort = 0;
  uint64_t input_at_abort = 0;  // beats its input had taken when ABORT was written
  uint64_t abort_cycle = 0;
  bool reached_at_abort = false;  // every job ahead of it had completed, so ingress waited for it
  std::string stage;
};

struct Totals {
  uint64_t events[EV_KINDS] = {};
  uint64_t codes[5] = {};
  uint64_t stages_fetch_under_way = 0;
  uint64_t stages_h_under_way = 0;
  uint64_t stages_after_h = 0;
  uint64_t stages_built = 0;
  uint64_t stale_beats = 0;
  uint64_t ignored_aborts = 0;
  uint64_t dropped_flags = 0;
  uint64_t dropped_open = 0;
  uint64_t drop_count = 0;
  uint64_t clean_jobs = 0;
  uint64_t mid_re_cuts = 0;
  uint64_t holds_ring = 0;
  uint64_t late_aborted = 0;
  uint64_t late_ignored = 0;
  uint64_t pauses = 0;
  uint64_t longest_pause = 0;
};

class EventRun {
 public:
  explicit EventRun(Env &env)
      : env_(env), bench_(env.bench), antenna_(env, PORT_ANTENNA), layer_(env, PORT_LAYER), watch_(env),
        outputs_(env), holds_(env) {}

  void batch(int size);
  int held_ring();
  Totals totals;

 private:
  Feed &feed(int direction) { return direction == DIR_UPLINK ? antenna_ : layer_; }
  Job &job(const Plan &plan) { return env_.jobs[plan.job]; }

  void step();
  void wait_for(uint64_t limit, const std::string &what, const std::function<bool()> &done);
  const Completion *completion_of(const Job &job) const;
  void wait_completion(const Job &job, const std::string &what);
  void finish();

  void draw(int size);
  void make(Plan &plan);
  void submit_from(size_t first);
  void abort(Plan &plan);
  void fetch_abort(Plan &plan);
  void stale(int direction);
  void ignored_abort();
  void run(Plan &plan);
  CancelledOutputs check_cut(const Plan &plan);
  void check();
  void check_registers(uint32_t tail);

  Env &env_;
  Bench &bench_;
  Feed antenna_;
  Feed layer_;
  ReadWatch watch_;
  OutputWatch outputs_;
  OutputHolds holds_;
  std::vector<Plan> plans_;
  bool serve_ = true;
  bool open_[2] = {false, false};  // a cut stream on this input waits for the next start of job
  uint32_t limit_ = 0;
  uint32_t coalesce_timer_ = 0;
  size_t submitted_ = 0;
  uint32_t posted_ = 0;
  int first_number_ = 0;
};

void EventRun::step() {
  bench_.tick();
  if (serve_) env_.driver.service();
}

void EventRun::wait_for(uint64_t limit, const std::string &what, const std::function<bool()> &done) {
  uint64_t deadline = bench_.cycle() + limit;
  while (!done()) {
    if (bench_.cycle() > deadline) {
      std::printf("hang: STATUS 0x%08x PROGRESS 0x%08x DESC_HEAD %u CPL_HEAD %u, %zu completions\n",
                  env_.driver.read(LM_REG_STATUS), env_.driver.read(LM_REG_PROGRESS),
                  env_.driver.read(LM_REG_DESC_HEAD), env_.driver.read(LM_REG_CPL_HEAD), env_.driver.completions.size());
      for (const Plan &plan : plans_)
        std::printf("hang: job %d (%s) %s, %zu output beats\n", job(plan).ring_index, job(plan).label.c_str(),
                    kEventNames[plan.event], beats_of(env_, job(plan)).size());
      bench_.fail("no progress for " + std::to_string(limit) + " cycles waiting for " + what);
    }
    step();
  }
}

const Completion *EventRun::completion_of(const Job &job) const {
  for (const Completion &completion : env_.driver.completions)
    if (completion.words[1] == static_cast<uint32_t>(job.ring_index)) return &completion;
  return nullptr;
}

void EventRun::wait_completion(const Job &job, const std::string &what) {
  wait_for(kHang, what, [&] { return completion_of(job) != nullptr; });
}

// Every completion of the batch, with the hang limit counted from the last one
void EventRun::finish() {
  size_t count = env_.jobs.size() - env_.first_job;
  while (env_.driver.completions.size() < count) {
    size_t seen = env_.driver.completions.size();
    wait_for(kHang, "completion " + std::to_string(seen + 1) + " of " + std::to_string(count),
             [&] { return env_.driver.completions.size() > seen; });
  }
  wait_for(kHang, "both inputs to drain", [&] { return antenna_.idle() && layer_.idle(); });
  // A coalescing timer that started before software took the last completion may still set COMPLETE
  for (uint32_t i = 0; i < 64 + coalesce_timer_; ++i) step();
  wait_for(1000, "the interrupt to be serviced", [&] { return !bench_.top().o_irq; });
}

// Shapes and events

JobConfig random_shape(Bench &bench, int direction) {
  // Now and then a long job, whose later time blocks wait for a bank
  if (bench.chance(0.12)) {
    int m = bench.chance(0.5) ? 64 : 32;
    int nb = bench.uniform(8, 16);
    return shape(direction, bench.uniform(0, 2), m, bench.uniform(8, 16), nb, bench.uniform(nb, 4 * nb),
                 bench.uniform(6, 14), bench.uniform(1, 4));
  }
  int m = 8 * bench.uniform(1, 8);
  int k = bench.uniform(1, std::min(16, m));
  int nb = bench.uniform(1, 16);
  int nsc = bench.uniform(1, std::min(40, 3 * nb));
  int nsym = bench.uniform(1, 6);
  return shape(direction, bench.uniform(0, 2), m, k, nb, nsc, nsym, bench.uniform(1, 6));
}

Event draw_event(Bench &bench) {
  int total = 0;
  for (int weight : kEventWeights) total += weight;
  int pick = bench.uniform(0, total - 1);
  for (int event = 0; event < EV_KINDS; ++event) {
    if (pick < kEventWeights[event]) return static_cast<Event>(event);
    pick -= kEventWeights[event];
  }
  return EV_NONE;
}

// A cut or missing stream ends only at the next start of job on its input,
// so the job after it takes the same direction and sends its stream at once.
// Two closing jobs, one of each direction, take the dropped-beat records
// that the batch leaves, so that the next batch starts clean.
void EventRun::draw(int size) {
  plans_.assign(static_cast<size_t>(size), Plan{});
  for (Plan &plan : plans_) {
    plan.event = draw_event(bench_);
    if (!limit_ && needs_watchdog(plan.event)) plan.event = EV_NONE;
    plan.direction = bench_.uniform(0, 1);
  }
  for (size_t i = 0; i + 1 < plans_.size(); ++i) {
    if (plans_[i].event != EV_SHORT && plans_[i].event != EV_MISSING) continue;
    plans_[i + 1].direction = plans_[i].direction;
    if (!passive(plans_[i + 1].event)) plans_[i + 1].event = EV_NONE;
  }
  int last_direction = plans_.back().direction;
  bool last_cut = plans_.back().event == EV_SHORT || plans_.back().event == EV_MISSING;
  int first_closer = last_cut ? last_direction : bench_.uniform(0, 1);
  for (int direction : {first_closer, 1 - first_closer}) {
    Plan closer;
    closer.direction = direction;
    closer.closer = true;
    plans_.push_back(closer);
  }
  for (Plan &plan : plans_) {
    if (plan.closer) continue;
    plan.fetch_abort = plan.event == EV_ABORT_FETCH || (!runs(plan.event) && bench_.chance(0.3));
    plan.h_fault = plan.event == EV_NONE && bench_.chance(0.1);
    plan.stale_stream = !runs(plan.event) && bench_.chance(0.5);
    plan.late_rest = ends_early(plan.event) && bench_.chance(0.6);
    plan.pause = plan.event == EV_NONE && bench_.chance(0.2);
  }
}

Descriptor broken(Env &env, int kind) {
  JobConfig config = shape(DIR_UPLINK, ALG_MMSE, 16, 2, 8, 8, 2, 2);
  env.place(config);
  switch (kind) {
    case 0: config.algorithm = 3; break;
    case 1: config.m = 20; break;
    case 2: config.k = 0; break;
    case 3: config.k = 12; config.m = 8; break;
    case 4: config.nb = 0; break;
    case 5: config.nt = 15; break;
    case 6: config.nsym = 0; break;
    case 7: config.nsc = 0; break;
    case 8: config.h_base += 16; break;
    case 9: config.h_stride = config.block_bytes() - 32; break;
    default: config.record_base += 64; break;
  }
  return encode_descriptor(config);
}

void EventRun::make(Plan &plan) {
  if (plan.event == EV_MALFORMED) {
    Job &made = env_.make_job_raw(broken(env_, bench_.uniform(0, 10)));
    plan.job = env_.jobs.size() - 1;
    if (plan.stale_stream) {
      JobConfig config = shape(plan.direction, ALG_MMSE, 16, 2, 8, 8, 2, 2);
      made.config = config;
      made.symbols = make_symbols(bench_, config, make_channel(bench_, config), stream_options(config));
    }
    return;
  }
  JobConfig config = plan.closer ? shape(plan.direction, bench_.uniform(0, 2), 16, 4, 8, 8, 2, 1)
                                 : random_shape(bench_, plan.direction);
  Job &made = env_.make_job(config, {}, stream_options(config));
  plan.job = env_.jobs.size() - 1;
  bool plain = plan.event == EV_NONE && !plan.h_fault;
  if (!plain) made.zf_probes = false;

  // Stream faults that the model decides alone: excess REs, a clipped sample
  if (plan.event == EV_NONE && !plan.closer && bench_.chance(0.15)) {
    Symbol &symbol = made.symbols[static_cast<size_t>(bench_.uniform(0, config.nsym - 1))];
    for (int extra = bench_.uniform(1, 3); extra > 0; --extra) symbol.push_back(symbol[static_cast<size_t>(extra) % symbol.size()]);
    made.zf_probes = false;
  }
  if (plan.event == EV_NONE && !plan.closer && bench_.chance(0.1)) {
    int used = config.direction == DIR_UPLINK ? config.m : config.k;
    Symbol &symbol = made.symbols[static_cast<size_t>(bench_.uniform(0, config.nsym - 1))];
    symbol[static_cast<size_t>(bench_.uniform(0, static_cast<int>(symbol.size()) - 1))]
          [static_cast<size_t>(bench_.uniform(0, used - 1))] = lane(32767, bench_.uniform(-300, 300));
    made.zf_probes = false;
  }
  if (plan.h_fault) {
    int block = bench_.uniform(0, config.blocks() - 1);
    uint64_t beat = block_address(made.config, block / config.nfb(), block % config.nfb()) +
                    32u * static_cast<uint64_t>(bench_.uniform(0, config.k * config.m / 8 - 1));
    env_.memory.faults.push_back(AxiFault{beat, beat + 32, true, false, bench_.chance(0.5) ? AXI_SLVERR : AXI_DECERR, 0});
  }
}

// Posts jobs from `first` up to the next job whose abort waits for its descriptor fetch
void EventRun::submit_from(size_t first) {
  for (size_t i = first; i < plans_.size(); ++i) {
    if (i > first && plans_[i].fetch_abort) break;
    Job &posted = job(plans_[i]);
    env_.submit(posted);
    ++submitted_;
    posted_ = static_cast<uint32_t>(posted.ring_index) + 1;
    if (plans_[i].event == EV_DESC_ERR) {
      uint64_t slot = env_.driver.slot_address(posted.ring_index);
      env_.memory.faults.push_back(AxiFault{slot, slot + 64, true, false, bench_.chance(0.5) ? AXI_SLVERR : AXI_DECERR, 0});
    }
  }
  env_.driver.doorbell();
}

void EventRun::abort(Plan &plan) {
  plan.input_at_abort = env_.input_beats(plan.direction);
  plan.abort_cycle = bench_.cycle();
  plan.reached_at_abort = env_.driver.completions.size() >= static_cast<size_t>(&plan - plans_.data());
  env_.driver.write(LM_REG_ABORT, LM_ABORT(job(plan).job_number()));
  std::printf("[%llu] ABORT of job %d\n", static_cast<unsigned long long>(bench_.cycle()), job(plan).ring_index);
}

// ABORT as soon as the job's descriptor read is issued, then wait for the rest of the fetch
void EventRun::fetch_abort(Plan &plan) {
  uint64_t since = bench_.cycle();
  size_t index = static_cast<size_t>(&plan - plans_.data());
  submit_from(index);
  uint64_t slot = env_.driver.slot_address(job(plan).ring_index);
  wait_for(20000, "the descriptor read of job " + std::to_string(job(plan).ring_index),
           [&] { return watch_.find(slot, slot + 64, since) != nullptr; });
  abort(plan);
  if (watch_.outstanding(slot, slot + 64)) {
    plan.stage = "descriptor read under way";
    ++totals.stages_fetch_under_way;
  } else {
    plan.stage = "descriptor read returned";
  }
  wait_for(20000, "the descriptors to be fetched",
           [&] { return (env_.driver.read(LM_REG_DESC_HEAD) & 0xffff) == (posted_ & 0xffff); });
}

// Beats that belong to no waiting job. A start of job names a job older
// than every job of the batch, and at least 32 older, so that its queue entry
// holds a later job and ingress no longer knows it if it was aborted. Beats
// without one go only to an input on which no stream is open, so that no job
// takes them.
void EventRun::stale(int direction) {
  int count = bench_.uniform(1, 4);
  bool start = open_[direction] || bench_.chance(0.6);
  int named = first_number_ - bench_.uniform(33, 92);
  int lanes = direction == DIR_UPLINK ? kAntennaLanes : kLayerLanes;
  std::vector<Beat> beats(static_cast<size_t>(count));
  for (int i = 0; i < count; ++i) {
    Beat &beat = beats[static_cast<size_t>(i)];
    for (int n = 0; n < lanes; ++n) beat.lanes.push_back(static_cast<uint32_t>(bench_.rng()()));
    beat.last = bench_.chance(0.3);
    beat.user = user_word(start && i == 0 ? kUserStart : 0, named);
  }
  feed(direction).push(beats, -1);
  open_[direction] = false;
  totals.stale_beats += static_cast<uint64_t>(count);
}

// ABORT of a job number that is not in the queue: older than the batch,
// ahead of it, or a job of the batch that has completed
void EventRun::ignored_abort() {
  int kind = bench_.uniform(0, 2);
  int number = kind == 0 ? first_number_ - bench_.uniform(1, 80) : static_cast<int>(posted_) + bench_.uniform(20, 80);
  if (kind == 2) {
    if (env_.driver.completions.empty()) return;
    const Completion &done = env_.driver.completions[static_cast<size_t>(
        bench_.uniform(0, static_cast<int>(env_.driver.completions.size()) - 1))];
    number = static_cast<int>(done.words[0] & 0xff);
  }
  env_.driver.write(LM_REG_ABORT, LM_ABORT(number & 0xff));
  ++totals.ignored_aborts;
}

void EventRun::run(Plan &plan) {
  if (plan.fetch_abort) fetch_abort(plan);
  if (bench_.chance(0.15)) ignored_abort();
  if (!plan.closer && bench_.chance(0.3)) stale(bench_.uniform(0, 1));

  Job &current = job(plan);
  uint32_t index = static_cast<uint32_t>(current.ring_index);
  std::printf("[%llu] job %u: %s\n", static_cast<unsigned long long>(bench_.cycle()), index, kEventNames[plan.event]);
  Feed &own = feed(plan.direction);
  std::vector<Beat> beats = current.symbols.empty() ? std::vector<Beat>() : stream_segment(current).beats;
  long tag = static_cast<long>(plan.job);
  size_t per_re = static_cast<size_t>(current.config.beats_per_re());
  size_t res = beats.size() / std::max<size_t>(per_re, 1);
  auto outcome = [&](lm::StatusCode code, int64_t end) {
    env_.outcomes[index] = code;
    env_.stream_ends[index] = end;
  };
  // A cut on an RE boundary, at least one RE in and one out
  auto cut_at_re = [&] { return per_re * static_cast<size_t>(bench_.uniform(1, static_cast<int>(res) - 1)); };
  // Any cut, inside an RE of two beats half the time
  auto cut_anywhere = [&] {
    if (per_re > 1 && bench_.chance(0.5)) return per_re * static_cast<size_t>(bench_.uniform(0, static_cast<int>(res) - 1)) + 1;
    return static_cast<size_t>(bench_.uniform(1, static_cast<int>(beats.size()) - 1));
  };

  Event event = plan.event;
  if ((event == EV_ABORT_STREAM || event == EV_SHORT) && beats.size() < 2) event = plan.event = EV_NONE;
  if (event == EV_TIMEOUT_MID && res < 2) event = plan.event = EV_TIMEOUT_NONE;
  if (event == EV_ABORT_TIMEOUT_MID && res < 2) event = plan.event = EV_ABORT_TIMEOUT_NONE;

  switch (event) {
    case EV_NONE:
      if (plan.pause && beats.size() >= 2) {
        size_t cut = static_cast<size_t>(bench_.uniform(1, static_cast<int>(beats.size()) - 1));
        uint64_t mark = own.pushed() + cut;
        own.push(beats, 0, cut, tag);
        wait_for(kHang, "the first part of paused job " + std::to_string(index), [&] { return own.taken() >= mark; });
        int pause = limit_ ? bench_.uniform(static_cast<int>(limit_ / 2), static_cast<int>(limit_) - 150)
                           : bench_.uniform(5000, 9000);
        for (int i = 0; i < pause; ++i) step();
        own.push(beats, cut, beats.size(), tag);
        ++totals.pauses;
        totals.longest_pause = std::max<uint64_t>(totals.longest_pause, static_cast<uint64_t>(pause));
      } else {
        own.push(beats, tag);
      }
      open_[plan.direction] = false;
      break;

    case EV_ABORT_LATE: {
      uint64_t mark = own.pushed() + beats.size();
      own.push(beats, tag);
      wait_for(kHang, "the stream of job " + std::to_string(index), [&] { return own.taken() >= mark; });
      plan.delay = bench_.uniform(0, 300);
      for (int i = 0; i < plan.delay; ++i) step();
      abort(plan);
      open_[plan.direction] = false;
      break;
    }

    case EV_ABORT_QUEUED:
    case EV_ABORT_FETCH:
      if (event == EV_ABORT_QUEUED) {
        uint32_t progress = env_.driver.read(LM_REG_PROGRESS);
        plan.stage = LM_PROGRESS_JOB(progress) == static_cast<uint32_t>(current.job_number()) ? "oldest" : "behind others";
        abort(plan);
      }
      outcome(lm::kStatusAborted, 0);
      own.push(beats, tag);
      open_[plan.direction] = false;
      break;

    case EV_ABORT_WEIGHTS: {
      uint64_t low = current.config.h_base;
      uint64_t high = low + static_cast<uint64_t>(current.config.h_stride) * static_cast<uint64_t>(current.config.blocks());
      wait_for(kHang, "the first H read of job " + std::to_string(index), [&] { return watch_.find(low, high, 0) != nullptr; });
      plan.delay = bench_.uniform(0, 1) ? bench_.uniform(0, 40) : bench_.uniform(40, 1500);
      for (int i = 0; i < plan.delay; ++i) step();
      bool fetching = watch_.outstanding(low, high);
      uint32_t progress = env_.driver.read(LM_REG_PROGRESS);
      abort(plan);
      bool built = LM_PROGRESS_JOB(progress) == static_cast<uint32_t>(current.job_number()) &&
                   (progress & LM_PROGRESS_FIRST_TB);
      plan.stage = built ? "a time block built" : fetching ? "H reads under way" : "H reads returned";
      ++(built ? totals.stages_built : fetching ? totals.stages_h_under_way : totals.stages_after_h);
      outcome(lm::kStatusAborted, 0);
      own.push(beats, tag);
      open_[plan.direction] = false;
      break;
    }

    case EV_ABORT_STREAM:
    case EV_ABORT_TIMEOUT_MID: {
      plan.cut = event == EV_ABORT_STREAM || bench_.chance(0.4) ? cut_anywhere() : cut_at_re();
      if (plan.cut % per_re) ++totals.mid_re_cuts;
      uint64_t mark = own.pushed() + plan.cut;
      own.push(beats, 0, plan.cut, tag);
      wait_for(kHang, "the first " + std::to_string(plan.cut) + " beats of job " + std::to_string(index),
               [&] { return own.taken() >= mark; });
      plan.delay = bench_.uniform(0, 1) ? bench_.uniform(0, 20) : bench_.uniform(20, 600);
      for (int i = 0; i < plan.delay; ++i) step();
      plan.res_before_abort = plan.cut / per_re;
      abort(plan);
      outcome(lm::kStatusAborted, static_cast<int64_t>(plan.cut));
      if (event == EV_ABORT_STREAM) {
        own.push(beats, plan.cut, beats.size(), tag);
        open_[plan.direction] = false;
        break;
      }
      wait_completion(current, "aborted job " + std::to_string(index));
      if (plan.late_rest) own.push(beats, plan.cut, beats.size(), -1);
      open_[plan.direction] = false;
      break;
    }

    case EV_TIMEOUT_MID:
      plan.cut = bench_.chance(0.4) ? cut_anywhere() : cut_at_re();
      if (plan.cut % per_re) ++totals.mid_re_cuts;
      own.push(beats, 0, plan.cut, tag);
      wait_completion(current, "job " + std::to_string(index) + " to time out");
      outcome(lm::kStatusTimeout, static_cast<int64_t>(plan.cut));
      if (plan.late_rest) own.push(beats, plan.cut, beats.size(), -1);
      open_[plan.direction] = false;
      break;

    case EV_TIMEOUT_NONE:
    case EV_ABORT_TIMEOUT_NONE:
      if (event == EV_ABORT_TIMEOUT_NONE) abort(plan);
      wait_completion(current, "job " + std::to_string(index) + (event == EV_TIMEOUT_NONE ? " to time out" : "") +
                                   " before its stream");
      outcome(event == EV_TIMEOUT_NONE ? lm::kStatusTimeout : lm::kStatusAborted, 0);
      if (plan.late_rest) own.push(beats, -1);
      break;

    case EV_SHORT:
      plan.cut = cut_anywhere();
      if (plan.cut % per_re) ++totals.mid_re_cuts;
      own.push(beats, 0, plan.cut, tag);
      open_[plan.direction] = true;
      break;

    case EV_MISSING:
      break;

    case EV_MALFORMED:
    case EV_DESC_ERR:
      if (plan.stale_stream) {
        std::vector<Beat> late = stream_segment(current).beats;
        feed(current.config.direction).push(late, -1);
        open_[current.config.direction] = false;
      }
      break;

    default:
      break;
  }
}

// One batch

void EventRun::batch(int size) {
  env_.next_batch();
  env_.memory.faults.clear();
  watch_.clear();
  outputs_.clear();
  env_.driver.write(LM_REG_COUNTER_CLEAR, 1);
  env_.driver.irq_seen = 0;
  antenna_.last_taken.clear();
  layer_.last_taken.clear();

  env_.memory.timing.read_latency_min = bench_.uniform(2, 12);
  env_.memory.timing.read_latency_max = env_.memory.timing.read_latency_min + bench_.uniform(0, 40);
  env_.memory.timing.r_valid = 0.5 + 0.05 * bench_.uniform(0, 10);
  env_.memory.timing.ar_ready = 0.5 + 0.05 * bench_.uniform(0, 10);
  env_.memory.timing.aw_ready = 0.5 + 0.05 * bench_.uniform(0, 10);
  env_.memory.timing.w_ready = 0.5 + 0.05 * bench_.uniform(0, 10);
  env_.memory.timing.b_valid = 0.5 + 0.05 * bench_.uniform(0, 10);
  holds_.ready = 0.3 + 0.07 * bench_.uniform(0, 10);
  antenna_.gap = layer_.gap = 0.05 * bench_.uniform(0, 4);
  // One batch in five runs with the watchdog off, and its pauses outlast any limit of the others
  limit_ = bench_.chance(0.2) ? 0u : static_cast<uint32_t>(bench_.uniform(2500, 4500));
  holds_.longest = bench_.chance(0.5) ? (limit_ ? static_cast<int>(limit_ / 3) : 1200) : 0;
  env_.driver.write(LM_REG_WDOG_LIMIT, limit_);
  int coalesce = bench_.chance(0.5) ? 1 : bench_.uniform(2, 4);
  coalesce_timer_ = coalesce > 1 ? static_cast<uint32_t>(bench_.uniform(100, 1500)) : 0u;
  env_.driver.write(LM_REG_IRQ_COAL_COUNT, static_cast<uint32_t>(coalesce));
  env_.driver.write(LM_REG_IRQ_COAL_TIMER, coalesce_timer_);

  uint32_t first_index = posted_;
  first_number_ = static_cast<int>(first_index & 0xff);
  draw(size);
  for (Plan &plan : plans_) make(plan);
  for (const Plan &plan : plans_)
    std::printf("plan: job %u %s%s%s%s, %s\n", first_index + static_cast<uint32_t>(&plan - plans_.data()),
                kEventNames[plan.event], plan.fetch_abort ? ", abort at fetch" : "", plan.h_fault ? ", H error" : "",
                plan.pause ? ", paused" : "", job(plan).label.c_str());
  submitted_ = 0;
  if (!plans_[0].fetch_abort) submit_from(0);
  wait_for(20000, "the descriptors to be fetched",
           [&] { return (env_.driver.read(LM_REG_DESC_HEAD) & 0xffff) == (posted_ & 0xffff); });

  for (Plan &plan : plans_) {
    run(plan);
    ++totals.events[plan.event];
  }
  if (submitted_ != plans_.size()) bench_.fail("only " + std::to_string(submitted_) + " of the batch's jobs were posted");
  finish();
  check();
}

// Outputs of a job whose stream a timeout ended after plan.cut beats. They
// are the model's beats for the REs it took, and from some point on zero
// beats with the aborted flag. A cut inside an RE completes that RE with zero
// lanes, so its lanes, clip bit and tlast are not the model's.
CancelledOutputs EventRun::check_cut(const Plan &plan) {
  const Job &done = job(plan);
  uint32_t index = static_cast<uint32_t>(done.ring_index);
  std::map<uint32_t, lm::StatusCode> saved = env_.outcomes;
  env_.outcomes.erase(index);
  lm::Expected full = env_.expected();
  env_.outcomes = saved;
  std::vector<const lm::OutBeat *> want;
  for (const lm::OutBeat &beat : done.config.direction == DIR_UPLINK ? full.mlyr : full.mant)
    if (beat.job_index == index) want.push_back(&beat);
  std::vector<Beat> got = beats_of(env_, done);

  size_t per_re = static_cast<size_t>(done.config.beats_per_re());
  size_t per_out = static_cast<size_t>(done.config.out_beats_per_re());
  size_t whole = plan.cut / per_re;
  bool partial = plan.cut % per_re != 0;
  std::string name = "MISMATCH timed-out job " + std::to_string(index) + " (" + done.label + ") beat ";
  if (got.size() != (whole + (partial ? 1 : 0)) * per_out)
    bench_.fail(name + "count: " + std::to_string(got.size()) + " beats out for " + std::to_string(plan.cut) +
                " beats in, " + std::to_string(per_re) + " to an RE");
  CancelledOutputs result;
  result.expected = want.size();
  for (size_t i = 0; i < got.size(); ++i) {
    if (i >= want.size()) bench_.fail(name + std::to_string(i) + ": the model has only " + std::to_string(want.size()));
    const lm::Beat &model = want[i]->beat;
    const Beat &beat = got[i];
    bool cut = partial && i >= whole * per_out;
    uint16_t mask = cut ? static_cast<uint16_t>(~kUserClip) : 0xffff;
    bool last = cut ? false : model.last;
    if (beat.user & kUserAborted) {
      ++result.cancelled;
      if ((beat.user & mask) != ((model.user | kUserAborted) & mask) || beat.last != last)
        bench_.fail(name + std::to_string(i) + " after the cancel: tuser " + hex(beat.user, 4) + " tlast " +
                    std::to_string(beat.last) + ", expected " + hex(model.user | kUserAborted, 4) + " tlast " +
                    std::to_string(last));
      for (uint32_t value : beat.lanes)
        if (value) bench_.fail(name + std::to_string(i) + " after the cancel: lanes not 0");
      continue;
    }
    if (result.cancelled) bench_.fail(name + std::to_string(i) + ": tuser " + hex(beat.user, 4) + " without the aborted flag after an aborted beat");
    bool same = (beat.user & mask) == (model.user & mask) && beat.last == last;
    for (size_t lane = 0; lane < beat.lanes.size() && same && !cut; ++lane) {
      uint32_t value = 0;
      for (int b = 0; b < 4; ++b) value |= static_cast<uint32_t>(model.data[4 * lane + static_cast<size_t>(b)]) << (8 * b);
      same = beat.lanes[lane] == value;
    }
    if (!same)
      bench_.fail(name + std::to_string(i) + (cut ? " of the RE cut by the timeout" : "") + ": tuser " + hex(beat.user, 4) +
                  " tlast " + std::to_string(beat.last) + ", expected " + hex(model.user, 4) + " tlast " +
                  std::to_string(last) + (cut ? "" : ", or its lanes differ"));
    ++result.normal;
  }
  std::printf("job %d: %zu beats as computed, %zu aborted, for %zu beats in%s\n", done.ring_index, result.normal,
              result.cancelled, plan.cut, partial ? ", the last RE cut" : "");
  return result;
}

// The interface chapter's rules for each event, on top of the model's checks
void EventRun::check() {
  // An abort once the stream is in may find the job finished or not
  for (const Plan &plan : plans_) {
    if (plan.event != EV_ABORT_LATE) continue;
    const Completion *got = completion_of(job(plan));
    uint32_t code = got ? LM_CPL_CODE(got->words[0]) : 99;
    uint32_t index = static_cast<uint32_t>(job(plan).ring_index);
    if (code == LM_ST_ABORTED) {
      env_.outcomes[index] = lm::kStatusAborted;
      env_.stream_ends[index] = lm::JobModel::kWholeStream;
      ++totals.late_aborted;
    } else if (code == LM_ST_OK) {
      ++totals.late_ignored;
    } else {
      bench_.fail("MISMATCH job " + std::to_string(index) + ", aborted after its whole stream, completed with code " +
                  std::to_string(code));
    }
  }
  // A job aborted before its stream ends after the abort and before its completion, and at once if
  // every job ahead of it had completed. Up to two beats taken just before the ABORT write may still
  // wait in the input buffer, and the abort takes a few cycles to reach ingress.
  for (const Plan &plan : plans_) {
    uint32_t index = static_cast<uint32_t>(job(plan).ring_index);
    auto end = env_.stream_ends.find(index);
    const Completion *got = completion_of(job(plan));
    if (end == env_.stream_ends.end() || end->second != 0 || env_.outcomes[index] != lm::kStatusAborted || !got) continue;
    uint64_t least = plan.input_at_abort > 2 ? plan.input_at_abort - 2 : 0;
    uint64_t by = plan.reached_at_abort ? std::min(got->cycle, plan.abort_cycle + 16) : got->cycle;
    env_.end_inputs[index] = {least, env_.input_beats_by(plan.direction, by)};
  }
  lm::Expected want = env_.check_all();
  for (const std::string &note : want.notes)
    if (note.find("model stops") != std::string::npos) bench_.fail("the stimulus left the model's rules: " + note);

  for (size_t i = 0; i < plans_.size(); ++i) {
    const Plan &plan = plans_[i];
    const Job &done = job(plan);
    const Completion *got = completion_of(done);
    uint32_t word = got ? got->words[0] : 0;
    if (LM_CPL_CODE(word) < 5) ++totals.codes[LM_CPL_CODE(word)];
    if (LM_CPL_FLAGS(word) & LM_FLAG_DROPPED) ++totals.dropped_flags;
    for (const lm::JobSummary &summary : want.jobs)
      if (summary.index == static_cast<uint32_t>(done.ring_index) && !(summary.flags_care & LM_FLAG_DROPPED))
        ++totals.dropped_open;
    std::printf("job %3d %s %-34s %-26s code %u flags %s\n", done.ring_index,
                done.config.direction == DIR_UPLINK ? "UL" : "DL", (std::string(kEventNames[plan.event]) +
                (plan.fetch_abort && plan.event != EV_ABORT_FETCH ? ", abort at fetch" : "")).c_str(),
                plan.stage.c_str(), LM_CPL_CODE(word), flag_text(LM_CPL_FLAGS(word)).c_str());

    size_t per_out = static_cast<size_t>(done.config.out_beats_per_re());
    switch (plan.event) {
      case EV_NONE:
        expect_status(env_, want, done, lm::kStatusOk, plan.h_fault ? LM_FLAG_H_ERR : 0, LM_FLAG_SHORT | LM_FLAG_MISSING);
        ++totals.clean_jobs;
        break;
      case EV_SHORT:
        expect_status(env_, want, done, lm::kStatusOk, LM_FLAG_SHORT, LM_FLAG_MISSING);
        break;
      case EV_MISSING:
        expect_status(env_, want, done, lm::kStatusOk, LM_FLAG_MISSING);
        if (!beats_of(env_, done).empty()) bench_.fail("MISMATCH job " + std::to_string(done.ring_index) + " without a stream gave output beats");
        break;
      case EV_MALFORMED:
        expect_status(env_, want, done, lm::kStatusMalformed, 0);
        break;
      case EV_DESC_ERR:
        expect_status(env_, want, done, lm::kStatusDescErr, 0);
        break;
      case EV_ABORT_QUEUED:
      case EV_ABORT_FETCH:
      case EV_ABORT_WEIGHTS:
        if (!beats_of(env_, done).empty())
          bench_.fail("MISMATCH job " + std::to_string(done.ring_index) + ", aborted before its stream, gave " +
                      std::to_string(beats_of(env_, done).size()) + " output beats");
        break;
      // Beats that the port took may still wait behind a full FIFO when the abort comes, and ingress
      // then discards them with the rest of the stream
      case EV_ABORT_STREAM:
      case EV_ABORT_TIMEOUT_MID:
        check_cut_outputs(env_, done, 0, plan.cut);
        break;
      case EV_ABORT_LATE:
        if (env_.outcomes.count(static_cast<uint32_t>(done.ring_index)))
          check_cut_outputs(env_, done, 0, stream_segment(done).beats.size());
        break;
      case EV_TIMEOUT_MID: {
        CancelledOutputs out = check_cut(plan);
        size_t taken = plan.cut / static_cast<size_t>(done.config.beats_per_re()) * per_out;
        if (out.normal < taken)
          bench_.fail("MISMATCH job " + std::to_string(done.ring_index) + " gave " + std::to_string(out.normal) +
                      " computed beats for the " + std::to_string(taken) + " of the REs it took before the timeout");
        break;
      }
      case EV_TIMEOUT_NONE:
      case EV_ABORT_TIMEOUT_NONE:
        if (!beats_of(env_, done).empty())
          bench_.fail("MISMATCH job " + std::to_string(done.ring_index) + ", timed out before its stream, gave output beats");
        break;
      default:
        break;
    }

    // A timeout falls at least the limit after the job's last RE in or out
    if (plan.event == EV_TIMEOUT_MID) {
      size_t slot = i;
      if (slot >= env_.completion_writes.size()) bench_.fail("no completion write for job " + std::to_string(done.ring_index));
      uint64_t written = env_.completion_writes[slot].cycle;
      const Feed &own = plan.direction == DIR_UPLINK ? antenna_ : layer_;
      uint64_t last_in = own.last_taken.count(plan.job) ? own.last_taken.at(plan.job) : 0;
      // An RE counts from the first cycle it is on the port, and one that the
      // cut left open comes out at the timeout, so it does not count
      int port = plan.direction == DIR_UPLINK ? PORT_LAYER : PORT_ANTENNA;
      const StreamSink &sink = port == PORT_LAYER ? env_.layer_sink : env_.antenna_sink;
      const std::vector<uint64_t> &valid_from = outputs_.first_valid[port];
      if (valid_from.size() != sink.beats.size()) bench_.fail("the output watch lost count of the beats on the sink");
      size_t whole = plan.cut / static_cast<size_t>(done.config.beats_per_re()) * per_out;
      // The lower bound takes the first beat of the last RE on the port, the upper one the last beat taken
      uint64_t last_out = 0, last_taken = 0;
      size_t seen = 0;
      for (size_t b = 0; b < sink.beats.size(); ++b) {
        if ((sink.beats[b].user >> 8) != static_cast<uint16_t>(done.job_number()) || seen >= whole) continue;
        if (seen % per_out == 0) last_out = std::max(last_out, valid_from[b]);
        last_taken = std::max(last_taken, sink.cycles[b]);
        ++seen;
      }
      uint64_t last = std::max(last_in, last_out);
      uint64_t before = slot ? env_.completion_writes[slot - 1].cycle : 0;
      uint64_t low = done.config.h_base;
      uint64_t high = low + static_cast<uint64_t>(done.config.h_stride) * static_cast<uint64_t>(done.config.blocks());
      uint64_t h_done = watch_.last_done(low, high);
      std::printf("job %d: last RE in at %llu, out at %llu, last H read back at %llu, completion before it written "
                  "at %llu, its own at %llu, limit %u\n", done.ring_index, static_cast<unsigned long long>(last_in),
                  static_cast<unsigned long long>(last_out), static_cast<unsigned long long>(h_done),
                  static_cast<unsigned long long>(before), static_cast<unsigned long long>(written), limit_);
      // The completion write may then wait for ring room, which software hands back late under coalescing
      const int slots = 1 << kCompletionLog2;
      uint64_t room = slot >= static_cast<size_t>(slots) ? env_.driver.completions[slot - static_cast<size_t>(slots)].cycle : 0;
      // Later blocks of the job may still enter the decomposition or leave the build, and the
      // cancelled weight path drains before the completion, so the bound above is loose
      uint64_t latest = std::max({last_in, last_taken, before, h_done, room}) + 2 * limit_ + 3000;
      if (written < last + limit_ || written > latest)
        bench_.fail("MISMATCH job " + std::to_string(done.ring_index) + " timed out with its completion " +
                    std::to_string(static_cast<int64_t>(written - last)) + " cycles after its last RE, limit " +
                    std::to_string(limit_));
    }
  }
  totals.drop_count += env_.driver.read(LM_REG_DROP_COUNT);
  check_registers(posted_);
}

// Registers and the interrupt once the batch is done
void EventRun::check_registers(uint32_t tail) {
  auto expect = [&](uint32_t address, uint32_t want, const char *name) {
    uint32_t got = env_.driver.read(address);
    if (got != want) bench_.fail(std::string("MISMATCH ") + name + " reads " + hex(got, 8) + " after the batch, expected " + hex(want, 8));
  };
  expect(LM_REG_STATUS, LM_STATUS_IDLE, "STATUS");
  expect(LM_REG_PROGRESS, 0, "PROGRESS");
  expect(LM_REG_DESC_HEAD, tail & 0xffff, "DESC_HEAD");
  expect(LM_REG_CPL_HEAD, tail & 0xffff, "CPL_HEAD");
  expect(LM_REG_WDOG_LIMIT, limit_, "WDOG_LIMIT");
  expect(LM_REG_ABORT, 0, "ABORT");

  bool error = false;
  for (const Completion &completion : env_.driver.completions) {
    uint32_t word = completion.words[0];
    if (LM_CPL_CODE(word) != LM_ST_OK || (LM_CPL_FLAGS(word) & (LM_FLAG_PIVOT_FAIL | LM_FLAG_H_ERR | LM_FLAG_REC_ERR)))
      error = true;
  }
  uint32_t seen = env_.driver.irq_seen;
  if (!(seen & LM_IRQ_COMPLETE)) bench_.fail("MISMATCH IRQ_STATUS.COMPLETE never seen in the batch");
  if (static_cast<bool>(seen & LM_IRQ_ERROR) != error)
    bench_.fail(std::string("MISMATCH IRQ_STATUS.ERROR ") + (error ? "never seen in a batch with error completions"
                                                                   : "seen in a batch without an error completion"));
  uint32_t status = env_.driver.read(LM_REG_IRQ_STATUS);
  if (status & (LM_IRQ_COMPLETE | LM_IRQ_ERROR) || bench_.top().o_irq)
    bench_.fail("MISMATCH IRQ_STATUS " + hex(status, 8) + " or o_irq still set after every completion was serviced");
}

// Software stops taking completions, so the ring fills and the last jobs
// finish their work and wait for room. An abort of each of them, and of one
// whose completion is written, must be ignored, and the wait must outlast
// the watchdog limit without a timeout. A job behind them whose stream stops
// is not the oldest, so it times out only once the ring is released.
int EventRun::held_ring() {
  env_.next_batch();
  env_.memory.faults.clear();
  watch_.clear();
  outputs_.clear();
  env_.driver.write(LM_REG_COUNTER_CLEAR, 1);
  env_.driver.irq_seen = 0;
  limit_ = static_cast<uint32_t>(bench_.uniform(2500, 4500));
  env_.driver.write(LM_REG_WDOG_LIMIT, limit_);
  uint32_t first_index = posted_;
  first_number_ = static_cast<int>(first_index & 0xff);
  const int slots = 1 << kCompletionLog2;
  int count = slots + bench_.uniform(1, 2);
  plans_.assign(static_cast<size_t>(count), Plan{});
  for (Plan &plan : plans_) {
    plan.direction = bench_.uniform(0, 1);
    plan.event = EV_NONE;
    make(plan);
  }
  Plan stalled;
  stalled.direction = bench_.uniform(0, 1);
  stalled.event = EV_TIMEOUT_MID;
  stalled.closer = true;
  make(stalled);
  plans_.push_back(stalled);
  serve_ = false;
  submit_from(0);
  wait_for(20000, "the descriptors to be fetched",
           [&] { return (env_.driver.read(LM_REG_DESC_HEAD) & 0xffff) == (posted_ & 0xffff); });
  for (int i = 0; i < count; ++i)
    feed(plans_[static_cast<size_t>(i)].direction).push(stream_segment(job(plans_[static_cast<size_t>(i)])).beats,
                                                       static_cast<long>(plans_[static_cast<size_t>(i)].job));
  Plan &cut = plans_.back();
  std::vector<Beat> cut_beats = stream_segment(job(cut)).beats;
  size_t per_re = static_cast<size_t>(job(cut).config.beats_per_re());
  cut.cut = per_re * static_cast<size_t>(bench_.uniform(1, static_cast<int>(cut_beats.size() / per_re) - 1));
  feed(cut.direction).push(cut_beats, 0, cut.cut, static_cast<long>(cut.job));

  // Every waiting job's outputs out and its records written
  auto finished = [&](const Plan &plan) {
    const Job &waiting = job(plan);
    size_t out = 0;
    for (const Symbol &symbol : waiting.symbols) out += symbol.size();
    if (beats_of(env_, waiting).size() < out * static_cast<size_t>(waiting.config.out_beats_per_re())) return false;
    for (int block = 0; block < waiting.config.blocks(); ++block) {
      uint8_t padding = 0;
      env_.memory.read(waiting.config.record_base + 128u * static_cast<uint64_t>(block) + 127, &padding, 1);
      if (padding == Env::kRecordFill) return false;
    }
    return true;
  };
  wait_for(kHang, "the held ring to fill", [&] {
    if (!antenna_.idle() || !layer_.idle()) return false;
    for (size_t i = static_cast<size_t>(slots); i < static_cast<size_t>(count); ++i)
      if (!finished(plans_[i])) return false;
    return (env_.driver.read(LM_REG_CPL_HEAD) & 0xffff) == ((first_index + static_cast<uint32_t>(slots)) & 0xffff);
  });
  for (int i = 0; i < 300; ++i) step();

  uint32_t status = env_.driver.read(LM_REG_STATUS);
  uint32_t progress = env_.driver.read(LM_REG_PROGRESS);
  uint32_t waiting = static_cast<uint32_t>(count - slots);
  const Job &oldest = job(plans_[static_cast<size_t>(slots)]);
  if (LM_STATUS_JOBS(status) != waiting + 1 || (status & LM_STATUS_IDLE))
    bench_.fail("MISMATCH STATUS " + hex(status, 8) + " with " + std::to_string(waiting) +
                " jobs waiting for ring room and one behind them");
  if (LM_PROGRESS_JOB(progress) != static_cast<uint32_t>(oldest.job_number()) || !(progress & LM_PROGRESS_VALID))
    bench_.fail("MISMATCH PROGRESS " + hex(progress, 8) + " does not name job " + std::to_string(oldest.job_number()) +
                ", the oldest waiting for ring room");
  for (size_t i = static_cast<size_t>(slots) - 1; i < static_cast<size_t>(count); ++i) {
    abort(plans_[i]);
    if (i >= static_cast<size_t>(slots)) plans_[i].event = EV_ABORT_DONE;
  }
  for (uint32_t i = 0; i < limit_ + 500; ++i) step();
  uint32_t head = env_.driver.read(LM_REG_CPL_HEAD) & 0xffff;
  if (head != ((first_index + static_cast<uint32_t>(slots)) & 0xffff))
    bench_.fail("MISMATCH CPL_HEAD " + std::to_string(head) + " moved past a full ring");
  ++totals.holds_ring;
  serve_ = true;
  uint64_t released = bench_.cycle();
  wait_completion(job(cut), "the stalled job behind the held ring to time out");
  env_.outcomes[static_cast<uint32_t>(job(cut).ring_index)] = lm::kStatusTimeout;
  env_.stream_ends[static_cast<uint32_t>(job(cut).ring_index)] = static_cast<int64_t>(cut.cut);
  finish();
  lm::Expected want = env_.check_all();
  for (int i = 0; i < count; ++i) {
    const Plan &plan = plans_[static_cast<size_t>(i)];
    expect_status(env_, want, job(plan), lm::kStatusOk, 0, LM_FLAG_SHORT | LM_FLAG_MISSING);
    ++totals.events[plan.event];
    ++totals.codes[lm::kStatusOk];
  }
  ++totals.events[EV_TIMEOUT_MID];
  ++totals.codes[lm::kStatusTimeout];
  CancelledOutputs out = check_cut(cut);
  if (out.normal != cut.cut / per_re * static_cast<size_t>(job(cut).config.out_beats_per_re()))
    bench_.fail("MISMATCH job " + std::to_string(job(cut).ring_index) + " behind the held ring gave " +
                std::to_string(out.normal) + " computed beats for the REs it took");
  uint64_t written = env_.completion_writes.back().cycle;
  if (written < released + limit_)
    bench_.fail("MISMATCH job " + std::to_string(job(cut).ring_index) + " behind the held ring timed out " +
                std::to_string(written - released) + " cycles after the ring was released, limit " + std::to_string(limit_));
  std::printf("held ring: %d jobs, %u waited for room for more than %u cycles and ignored their aborts\n", count,
              waiting, limit_ + 500);
  check_registers(posted_);
  return count + 1;
}

}  // namespace

// An abort swept cycle by cycle across the first RE of a job whose weights
// are built before its stream, with the cut before or inside that RE. The
// rest of its stream follows and is discarded. A job of the other direction
// follows each time and must match the model.
void test_abort_first_re(Env &env) {
  env.reset(10);
  env.start(6, kCompletionLog2);
  int cases = 0;
  for (int cut = 1; cut <= 3; ++cut) {
    for (int delay = 0; delay <= 24; ++delay) {
      env.next_batch();
      uint64_t mark = env.allocation_mark();
      JobConfig first = shape(DIR_UPLINK, ALG_MMSE, 48, 4, 6, 10, 1, 4);
      JobConfig after = shape(DIR_DOWNLINK, ALG_RZF, 16, 4, 8, 8, 2, 1);
      Job &aborted = env.make_job(first, {}, stream_options(first));
      Job &follower = env.make_job(after, {}, stream_options(after));
      aborted.zf_probes = false;
      env.submit(aborted);
      env.submit(follower);
      env.driver.doorbell();
      env.driver.wait_fetched();
      uint64_t deadline = env.bench.cycle() + 50000;
      while (!(env.driver.read(LM_REG_PROGRESS) & LM_PROGRESS_FIRST_TB))
        if (env.bench.cycle() > deadline) env.bench.fail("the first time block of the aborted job was never built");
      uint64_t taken = env.source.accepted() + static_cast<uint64_t>(cut);
      env.source.pause_after(taken);
      env.stream(aborted);
      while (env.source.accepted() < taken) env.bench.tick();
      uint64_t at = env.bench.cycle();
      env.bench.ticks(static_cast<uint64_t>(delay));
      env.driver.write(LM_REG_ABORT, LM_ABORT(aborted.job_number()));
      std::printf("cut %d beats, abort %llu cycles after the last was taken\n", cut,
                  static_cast<unsigned long long>(env.bench.cycle() - at));
      std::fflush(stdout);
      env.outcomes[static_cast<uint32_t>(aborted.ring_index)] = lm::kStatusAborted;
      env.stream_ends[static_cast<uint32_t>(aborted.ring_index)] = cut;
      env.source.pause_after(UINT64_MAX);
      env.stream(follower);
      env.finish(kHang);
      env.check_all();
      // The rest of the stream is discarded, with the beats that still wait in the input buffer when
      // the abort takes effect. With the outputs ready, only an abort within a few cycles of the last
      // beat finds one there.
      size_t beats = static_cast<size_t>(cut);
      check_cut_outputs(env, aborted, delay < 4 ? beats - 1 : beats, beats);
      env.rewind(mark);
      ++cases;
    }
  }
  std::printf("%d aborts around the first RE\n", cases);
}


void test_robust_events(Env &env) {
  const int count = env.job_count > 0 ? env.job_count : 800;
  const uint64_t first_seed = env.bench.seed();
  env.bench.set_cycle_limit(static_cast<uint64_t>(count) * 60000u + 2000000u);
  env.reset(10);
  env.start(6, kCompletionLog2);
  EventRun run(env);

  int made = 0, batches = 0;
  while (made < count) {
    uint64_t seed = first_seed + static_cast<uint64_t>(batches);
    env.bench.rng().seed(seed);
    ++batches;
    uint64_t mark = env.allocation_mark();
    if (batches % 4 == 0) {
      std::printf("batch %d seed %llu: held completion ring\n", batches, static_cast<unsigned long long>(seed));
      std::fflush(stdout);
      made += run.held_ring();
    } else {
      int drawn = env.bench.chance(0.15) ? env.bench.uniform(10, 20) : env.bench.uniform(4, 9);
      int size = std::min(drawn, std::max(count - made - 2, 1));
      std::printf("batch %d seed %llu: %d jobs and 2 closing jobs from job %d\n", batches,
                  static_cast<unsigned long long>(seed), size, made);
      std::fflush(stdout);
      run.batch(size);
      made += size + 2;
    }
    env.rewind(mark);
  }

  const Totals &totals = run.totals;
  for (int event = 0; event < EV_KINDS; ++event)
    std::printf("event %-34s %6llu jobs\n", kEventNames[event], static_cast<unsigned long long>(totals.events[event]));
  const char *const code_names[5] = {"OK", "MALFORMED", "DESC_ERR", "ABORTED", "TIMEOUT"};
  for (int code = 0; code < 5; ++code)
    std::printf("code %-10s %6llu jobs\n", code_names[code], static_cast<unsigned long long>(totals.codes[code]));
  std::printf("aborts: %llu during a descriptor read, %llu during H reads, %llu after them, %llu with a time block "
              "built; %llu ignored aborts\n",
              static_cast<unsigned long long>(totals.stages_fetch_under_way),
              static_cast<unsigned long long>(totals.stages_h_under_way),
              static_cast<unsigned long long>(totals.stages_after_h),
              static_cast<unsigned long long>(totals.stages_built),
              static_cast<unsigned long long>(totals.ignored_aborts));
  std::printf("aborts after the whole stream: %llu took effect, %llu found the job finished; %llu pauses of up to %llu "
              "cycles\n", static_cast<unsigned long long>(totals.late_aborted),
              static_cast<unsigned long long>(totals.late_ignored), static_cast<unsigned long long>(totals.pauses),
              static_cast<unsigned long long>(totals.longest_pause));
  std::printf("streams: %llu stale beats, %llu cuts inside an RE, %llu jobs with DROPPED and %llu with it left open, "
              "DROP_COUNT total %llu\n",
              static_cast<unsigned long long>(totals.stale_beats), static_cast<unsigned long long>(totals.mid_re_cuts),
              static_cast<unsigned long long>(totals.dropped_flags), static_cast<unsigned long long>(totals.dropped_open),
              static_cast<unsigned long long>(totals.drop_count));
  std::printf("events total: seeds %llu to %llu, %d jobs in %d batches, %llu held rings, %llu cycles\n",
              static_cast<unsigned long long>(first_seed), static_cast<unsigned long long>(first_seed + batches - 1), made,
              batches, static_cast<unsigned long long>(totals.holds_ring),
              static_cast<unsigned long long>(env.bench.cycle()));
  for (int event = 0; event < EV_KINDS; ++event)
    if (!totals.events[event] && count >= 150) env.bench.fail(std::string("cover: no job with event ") + kEventNames[event]);
}
