// Top-level tests of the interface chapter's timing and arbitration rules
#include "tests_iface.h"

#include <algorithm>
#include <climits>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "lm_regs.h"
#include "tests.h"
#include "tests_abort.h"

namespace {

constexpr uint64_t kHang = 150000;

// Port log
//
// Cycle c is the clock period that sample() sees while bench.cycle() is c,
// so a request sampled in cycle c takes effect at the edge that ends it and
// shows from cycle c + 1.

struct ApbRecord {
  uint64_t setup = 0;
  uint64_t access = 0;
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint8_t strobe = 0;
  bool error = false;
  uint32_t read_data = 0;
};

struct AxiRequest {
  uint64_t first = 0;  // first cycle with valid high
  uint64_t cycle = 0;  // handshake
  uint64_t address = 0;
  int beats = 0;
  uint64_t response = 0;  // cycle of the write response, 0 while none
};

struct StreamAccept {
  uint64_t cycle = 0;
  uint16_t user = 0;
  bool last = false;
};

bool in_map(uint32_t address) {
  uint32_t word = address & 0xffcu;
  if (word <= 0x020) return true;
  if (word >= 0x030 && word <= 0x040) return true;
  if (word >= 0x050 && word <= 0x064) return true;
  if (word == 0x070) return true;
  if (word >= 0x080 && word <= 0x0d0) return true;
  return word == 0x0fc;
}

class PortWatch : public Component {
 public:
  explicit PortWatch(Bench &bench) : bench_(bench) { bench.add(this); }

  std::vector<uint8_t> irq;
  std::vector<ApbRecord> apb;
  std::vector<AxiRequest> reads;
  std::vector<AxiRequest> writes;
  std::vector<StreamAccept> accepted[2];
  bool check_error_phase = false;
  uint64_t error_phases = 0;
  uint64_t clean_phases = 0;
  uint64_t held_cycles = 0;

  bool irq_at(uint64_t cycle) const { return cycle < irq.size() && irq[cycle]; }

  void sample(Vlm_top &top) override {
    uint64_t c = bench_.cycle();
    if (irq.size() <= c) irq.resize(c + 1, 0);
    irq[c] = top.o_irq;
    if (!top.i_rst_n) {
      holding_ = false;
      ar_since_ = aw_since_ = 0;
      return;
    }

    // APB phases and PSLVERR
    if (top.i_psel && !top.i_penable) {
      holding_ = false;
      setup_ = c;
    } else if (top.i_psel && top.i_penable && top.o_pready) {
      ApbRecord record;
      record.setup = setup_;
      record.access = c;
      record.write = top.i_pwrite;
      record.address = top.i_paddr;
      record.data = top.i_pwdata;
      record.strobe = top.i_pstrb;
      record.error = top.o_pslverr;
      record.read_data = top.o_prdata;
      apb.push_back(record);
      if (check_error_phase) {
        bool want = !in_map(record.address);
        if (record.error != want)
          bench_.fail(std::string("o_pslverr ") + (record.error ? "high" : "low") + " in the access phase of a " +
                      (record.write ? "write to " : "read of ") + hex(record.address, 3) + ", expected " +
                      (want ? "high" : "low"));
        ++(want ? error_phases : clean_phases);
      }
      holding_ = true;
      held_ = top.o_pslverr;
    } else if (!top.i_psel && holding_ && check_error_phase) {
      if (static_cast<bool>(top.o_pslverr) != held_)
        bench_.fail(std::string("o_pslverr changed to ") + (held_ ? "low" : "high") +
                    " in an idle cycle after the access to " + hex(apb.back().address, 3) +
                    ", before the next setup phase");
      ++held_cycles;
    }

    // AXI requests and write responses
    if (top.o_axi_arvalid && !ar_since_) ar_since_ = c + 1;
    if (top.o_axi_arvalid && top.i_axi_arready) {
      reads.push_back({ar_since_ - 1, c, top.o_axi_araddr, top.o_axi_arlen + 1, 0});
      ar_since_ = 0;
    }
    if (top.o_axi_awvalid && !aw_since_) aw_since_ = c + 1;
    if (top.o_axi_awvalid && top.i_axi_awready) {
      writes.push_back({aw_since_ - 1, c, top.o_axi_awaddr, top.o_axi_awlen + 1, 0});
      aw_since_ = 0;
    }
    if (top.i_axi_bvalid && top.o_axi_bready && responses_ < writes.size()) writes[responses_++].response = c;

    // Input beats
    if (top.i_sant_tvalid && top.o_sant_tready) accepted[PORT_ANTENNA].push_back({c, top.i_sant_tuser, top.i_sant_tlast != 0});
    if (top.i_slyr_tvalid && top.o_slyr_tready) accepted[PORT_LAYER].push_back({c, top.i_slyr_tuser, top.i_slyr_tlast != 0});
  }

  void drive(Vlm_top &) override {}

 private:
  Bench &bench_;
  bool holding_ = false;
  bool held_ = false;
  uint64_t setup_ = 0;
  uint64_t ar_since_ = 0;
  uint64_t aw_since_ = 0;
  size_t responses_ = 0;
};

void tick_until(Env &env, uint64_t cycle) {
  while (env.bench.cycle() < cycle) env.bench.tick();
}

// Queues an access whose access phase falls in the given cycle. The master
// must be idle: an access posted in cycle n has its setup phase in n + 1.
std::shared_ptr<ApbAccess> access_in(Env &env, uint64_t cycle, bool write, uint32_t address, uint32_t data = 0,
                                     uint8_t strobe = 0xf) {
  if (env.bench.cycle() + 2 > cycle)
    env.bench.fail("an access for cycle " + std::to_string(cycle) + " is placed too late, in cycle " +
                   std::to_string(env.bench.cycle()));
  tick_until(env, cycle - 2);
  return env.apb.post(write, address, data, strobe);
}

uint64_t access_cycle(const ApbAccess &access) { return access.done_cycle - 1; }

// A reset with the output logs emptied, so that a job number used again
// finds only its own beats
void restart(Env &env) {
  for (StreamSink *sink : {&env.antenna_sink, &env.layer_sink}) {
    sink->beats.clear();
    sink->cycles.clear();
  }
  env.reset(4);
}

void wait_done(Env &env, const std::shared_ptr<ApbAccess> &access) {
  while (!access->done) env.bench.tick();
}

void quiet_traffic(Env &env) {
  env.memory.timing = AxiTiming{};
  env.layer_sink.ready = 1.0;
  env.antenna_sink.ready = 1.0;
}

Descriptor malformed_descriptor(Env &env) {
  JobConfig config = shape(DIR_UPLINK, ALG_MMSE, 8, 2, 4, 8, 2, 2);
  env.place(config, 0);
  Descriptor words = encode_descriptor(config);
  words[0] |= 3u << 1;  // algorithm 3
  return words;
}

uint32_t completion_word(const Completion &completion) { return completion.words[0]; }

const Completion *completion_of(Env &env, const Job &job) {
  const Completion *completion = find_completion(env, job);
  if (!completion) env.bench.fail("no completion record for job " + std::to_string(job.ring_index));
  return completion;
}

uint64_t first_write_at(const PortWatch &watch, uint64_t low, uint64_t high, uint64_t after, bool response) {
  for (const AxiRequest &write : watch.writes)
    if (write.address >= low && write.address < high && write.first >= after) return response ? write.response : write.first;
  return 0;
}

uint64_t last_write_response(const PortWatch &watch, uint64_t low, uint64_t high, uint64_t after) {
  uint64_t last = 0;
  for (const AxiRequest &write : watch.writes)
    if (write.address >= low && write.address < high && write.first >= after) last = std::max(last, write.response);
  return last;
}

}  // namespace

// PSLVERR in the access phase
//
// Every word of the 4 KiB APB window is read and written, in random order,
// back to back or with idle cycles between, so that each error access meets
// clean accesses on both sides. The first access after a reset reads outside
// the map with its setup phase in the first cycle out of reset.
void test_apb_error_phase(Env &env) {
  PortWatch watch(env.bench);
  watch.check_error_phase = true;

  env.bench.set_reset(true);
  env.bench.ticks(6);
  auto first = env.apb.post(false, 0x024);
  env.bench.set_reset(false);
  uint64_t out_of_reset = env.bench.cycle() + 1;
  wait_done(env, first);
  if (access_cycle(*first) != out_of_reset + 1)
    env.bench.fail("the access after reset had its access phase in cycle " + std::to_string(access_cycle(*first)) +
                   ", expected " + std::to_string(out_of_reset + 1));
  if (!first->slave_error || first->read_data)
    env.bench.fail("read outside the map in the first cycle after reset: PSLVERR " +
                   std::to_string(first->slave_error) + " data " + hex(first->read_data, 8));

  struct Plan {
    bool write;
    uint32_t address;
    uint32_t data;
    uint8_t strobe;
  };
  std::vector<Plan> plan;
  for (uint32_t word = 0; word < 0x1000; word += 4) {
    // Writes of 0 leave every register idle; CTRL and DESC_TAIL stay 0, so nothing is fetched
    uint32_t offset = static_cast<uint32_t>(env.bench.uniform(0, 3));
    plan.push_back({false, word | offset, 0, 0});
    bool read_only = word == LM_REG_ID || word == LM_REG_CONFIG || word == LM_REG_STATUS ||
                     word == LM_REG_DESC_HEAD || word == LM_REG_CPL_HEAD || word == LM_REG_PROGRESS ||
                     (word >= 0x080 && word <= 0x0d0);
    uint32_t data = !in_map(word) || read_only ? static_cast<uint32_t>(env.bench.rng()()) : 0;
    plan.push_back({true, word | (3u - offset), data, static_cast<uint8_t>(env.bench.uniform(0, 15))});
  }
  std::shuffle(plan.begin(), plan.end(), env.bench.rng());

  size_t next = 0;
  while (next < plan.size()) {
    int burst = env.bench.uniform(1, 4);
    std::vector<std::shared_ptr<ApbAccess>> posted;
    for (int i = 0; i < burst && next < plan.size(); ++i, ++next)
      posted.push_back(env.apb.post(plan[next].write, plan[next].address, plan[next].data, plan[next].strobe));
    wait_done(env, posted.back());
    for (const auto &access : posted)
      if (!access->write && !in_map(access->address) && access->read_data)
        env.bench.fail("read of " + hex(access->address, 3) + " outside the map returned " + hex(access->read_data, 8));
    env.bench.ticks(static_cast<uint64_t>(env.bench.uniform(0, 3)));
  }
  env.bench.ticks(4);

  // The writes must have left the block as reset left it
  if (env.driver.read(LM_REG_ID) != LM_ID_VALUE || env.driver.read(LM_REG_STATUS) != 0x100)
    env.bench.fail("ID or STATUS changed by the sweep");
  std::printf("PSLVERR checked in %llu error and %llu clean access phases, held in %llu idle cycles\n",
              static_cast<unsigned long long>(watch.error_phases), static_cast<unsigned long long>(watch.clean_phases),
              static_cast<unsigned long long>(watch.held_cycles));
  if (watch.error_phases < 1500 || watch.clean_phases < 80 || watch.held_cycles < 500)
    env.bench.fail("cover: too few access phases or idle cycles checked");
}

// o_irq after IRQ_ENABLE writes
//
// All three status bits are made pending with the interrupt disabled. An
// IRQ_ENABLE write whose access phase is cycle a must change o_irq from
// cycle a + 2, and a W1C of IRQ_STATUS in cycle a from cycle a + 1.

namespace {

void expect_irq_from(Env &env, const PortWatch &watch, uint64_t cycle, bool level, const std::string &what) {
  tick_until(env, cycle + 6);
  for (uint64_t c = cycle - 2; c < cycle + 6; ++c) {
    bool want = c < cycle ? !level : level;
    if (watch.irq_at(c) != want)
      env.bench.fail("o_irq " + std::to_string(watch.irq_at(c)) + " in cycle " + std::to_string(c) + " after " + what +
                     ", expected " + std::to_string(want) + " up to cycle " + std::to_string(cycle - 1) + " and " +
                     std::to_string(level) + " from cycle " + std::to_string(cycle));
  }
}

// Writes register, returns the cycle of the access phase
uint64_t write_now(Env &env, uint32_t address, uint32_t data, uint8_t strobe = 0xf) {
  auto access = access_in(env, env.bench.cycle() + 4, true, address, data, strobe);
  wait_done(env, access);
  return access_cycle(*access);
}

int enable_writes = 0, clear_writes = 0, changes = 0;

void enable_step(Env &env, const PortWatch &watch, uint32_t before, uint32_t after, uint32_t pending) {
  bool was = (before & pending) != 0;
  bool now = (after & pending) != 0;
  uint64_t a = write_now(env, LM_REG_IRQ_ENABLE, after);
  ++enable_writes;
  if (was != now) ++changes;
  std::string what = "IRQ_ENABLE " + hex(before, 1) + " to " + hex(after, 1) + " in cycle " + std::to_string(a) +
                     " with IRQ_STATUS " + hex(pending, 1);
  if (was == now) {
    tick_until(env, a + 6);
    for (uint64_t c = a - 2; c < a + 6; ++c)
      if (watch.irq_at(c) != was)
        env.bench.fail("o_irq " + std::to_string(watch.irq_at(c)) + " in cycle " + std::to_string(c) + " after " + what);
    return;
  }
  expect_irq_from(env, watch, a + 2, now, what);
}

// Every read of IRQ_STATUS must agree with o_irq in its setup cycle
void check_status_reads(Env &env, const PortWatch &watch, size_t from, uint32_t enable) {
  for (size_t i = from; i < watch.apb.size(); ++i) {
    const ApbRecord &record = watch.apb[i];
    if (record.write || (record.address & 0xffc) != LM_REG_IRQ_STATUS) continue;
    bool pending = (record.read_data & enable) != 0;
    if (pending != watch.irq_at(record.setup))
      env.bench.fail("IRQ_STATUS read " + hex(record.read_data, 1) + " with setup phase in cycle " +
                     std::to_string(record.setup) + " and o_irq " + std::to_string(watch.irq_at(record.setup)) +
                     " in that cycle, IRQ_ENABLE " + hex(enable, 1));
  }
}

}  // namespace

void test_irq_enable(Env &env) {
  PortWatch watch(env.bench);
  quiet_traffic(env);
  env.reset(8);
  env.start();
  env.driver.write(LM_REG_IRQ_ENABLE, 0);
  env.driver.poll(true);

  // A malformed job sets COMPLETE and ERROR, a small job COMPLETE and TB_READY
  Job &bad = env.make_job_raw(malformed_descriptor(env));
  JobConfig config = shape(DIR_UPLINK, ALG_MMSE, 8, 2, 4, 8, 2, 2);
  Job &good = env.make_job(config, {}, stream_options(config));
  env.submit(bad);
  env.submit(good);
  env.driver.doorbell();
  env.driver.wait_fetched();
  env.stream(good);
  env.finish(kHang);
  env.bench.ticks(20);
  for (uint64_t c = 20; c < env.bench.cycle(); ++c)
    if (watch.irq_at(c)) env.bench.fail("o_irq high in cycle " + std::to_string(c) + " with IRQ_ENABLE 0");
  uint32_t pending = env.driver.read(LM_REG_IRQ_STATUS);
  if (pending != (LM_IRQ_COMPLETE | LM_IRQ_ERROR | LM_IRQ_TB_READY))
    env.bench.fail("cover: IRQ_STATUS " + hex(pending, 8) + " after a malformed and a clean job, expected 0x7");

  // Each bit alone, then all, then strobes that leave the register as it is
  uint32_t enable = 0;
  auto step = [&](uint32_t next) {
    enable_step(env, watch, enable, next, pending);
    enable = next;
  };
  for (uint32_t bit : {LM_IRQ_COMPLETE, LM_IRQ_ERROR, LM_IRQ_TB_READY}) {
    step(bit);
    step(0);
  }
  step(0x7);
  step(LM_IRQ_ERROR);
  step(0);
  uint64_t a = write_now(env, LM_REG_IRQ_ENABLE, 0x7, 0x0);
  tick_until(env, a + 6);
  for (uint64_t c = a; c < a + 6; ++c)
    if (watch.irq_at(c)) env.bench.fail("o_irq rose after an IRQ_ENABLE write with no strobe");

  // A bit cleared while disabled does not raise o_irq when enabled
  write_now(env, LM_REG_IRQ_STATUS, LM_IRQ_COMPLETE);
  pending &= ~LM_IRQ_COMPLETE;
  step(LM_IRQ_COMPLETE);
  step(LM_IRQ_COMPLETE | LM_IRQ_TB_READY);

  // W1C while enabled: o_irq falls with the status bits
  uint64_t clear = write_now(env, LM_REG_IRQ_STATUS, pending);
  clear_writes += 1;
  changes += 1;
  expect_irq_from(env, watch, clear + 1, false, "the W1C of IRQ_STATUS in cycle " + std::to_string(clear));
  pending = 0;
  step(0x7);
  step(0);

  // New events while enabled: back-to-back reads of IRQ_STATUS, in both
  // phases, must agree with o_irq cycle by cycle
  for (int phase = 0; phase < 2; ++phase) {
    uint32_t bits = phase ? LM_IRQ_ERROR : LM_IRQ_COMPLETE | LM_IRQ_ERROR;
    step(bits);
    Job &next = env.make_job_raw(malformed_descriptor(env));
    env.submit(next);
    env.driver.doorbell();
    size_t from = watch.apb.size();
    if (phase) env.bench.tick();
    std::vector<std::shared_ptr<ApbAccess>> reads;
    for (int i = 0; i < 200; ++i) reads.push_back(env.apb.post(false, LM_REG_IRQ_STATUS));
    wait_done(env, reads.back());
    check_status_reads(env, watch, from, bits);
    if (!env.bench.top().o_irq) env.bench.fail("cover: the malformed job raised no interrupt within 400 cycles");
    bool low_seen = false;
    for (size_t i = from; i < watch.apb.size(); ++i) low_seen = low_seen || !(watch.apb[i].read_data & bits);
    if (!low_seen) env.bench.fail("cover: the interrupt rose before the first read");
    uint64_t w1c = write_now(env, LM_REG_IRQ_STATUS, 0x7);
    clear_writes += 1;
    changes += 1;
    expect_irq_from(env, watch, w1c + 1, false, "the W1C of IRQ_STATUS in cycle " + std::to_string(w1c));
    env.driver.service();
    step(0);
  }
  env.finish(kHang);
  env.check_all();
  std::printf("o_irq timed after %d IRQ_ENABLE writes and %d W1C writes, %d of them changing it\n", enable_writes,
              clear_writes, changes);
}

// Two requests in one cycle

namespace {

// COUNTER_CLEAR, and a read of DROP_COUNT, against a dropped beat. With the
// count showing from cycle e, a read with its setup phase in e - 1 returns
// the old value and a clear in e - 1 loses the increment, so the first read
// offset that sees the beat is one more than the first clear offset that
// loses it.
void same_cycle_counter(Env &env, PortWatch &watch) {
  env.memory.timing = AxiTiming{};
  Beat beat;
  beat.lanes.assign(kAntennaLanes, lane(100, -100));
  beat.user = user_word(0, 7);
  int first_read = -100, first_lost = -100;
  std::string reads_text, clears_text;
  for (int clear = 0; clear < 2; ++clear) {
    int last_value = -1;
    for (int d = -2; d <= 8; ++d) {
      restart(env);
      env.bench.ticks(8);

      // The beat is offered in cycle base and taken at once, as no job waits
      uint64_t base = env.bench.cycle() + 6;
      uint64_t place = base + static_cast<uint64_t>(d);  // a read's setup phase, or a clear's access phase
      uint64_t post = place - (clear ? 2 : 1);
      std::shared_ptr<ApbAccess> access;
      while (env.bench.cycle() < base + 20) {
        if (env.bench.cycle() + 1 == base) {
          StreamSegment segment;
          segment.port = PORT_ANTENNA;
          segment.beats = {beat};
          env.source.push(segment);
        }
        if (env.bench.cycle() == post)
          access = env.apb.post(clear != 0, clear ? LM_REG_COUNTER_CLEAR : LM_REG_DROP_COUNT, 1);
        env.bench.tick();
      }
      wait_done(env, access);

      const std::vector<StreamAccept> &taken = watch.accepted[PORT_ANTENNA];
      if (taken.empty() || taken.back().cycle != base)
        env.bench.fail("the dropped beat was not taken in cycle " + std::to_string(base));
      uint64_t phase = clear ? access_cycle(*access) : access->start_cycle - 1;
      if (phase != place) env.bench.fail("counter access placed in cycle " + std::to_string(phase) + ", not " + std::to_string(place));
      uint32_t value = clear ? env.driver.read(LM_REG_DROP_COUNT) : access->read_data;
      if (value > 1) env.bench.fail("DROP_COUNT " + std::to_string(value) + " after one dropped beat");
      (clear ? clears_text : reads_text) += " " + std::to_string(d) + ":" + std::to_string(value);
      if (clear) {
        if (last_value == 0 && value == 1)
          env.bench.fail("a clear " + std::to_string(d) + " cycles after the beat kept it, an earlier one lost it");
        if (value == 0 && first_lost == -100) first_lost = d;
      } else {
        if (last_value == 1 && value == 0)
          env.bench.fail("a read " + std::to_string(d) + " cycles after the beat missed it, an earlier one saw it");
        if (value == 1 && first_read == -100) first_read = d;
      }
      last_value = static_cast<int>(value);
    }
  }
  std::printf("DROP_COUNT after a beat taken in cycle 0, by read setup cycle:%s\n", reads_text.c_str());
  std::printf("DROP_COUNT after a beat taken in cycle 0, by clear access cycle:%s\n", clears_text.c_str());
  if (first_read == -100 || first_lost == -100) env.bench.fail("cover: the sweep did not reach the increment");
  if (first_read != first_lost + 1)
    env.bench.fail("a read first sees the increment with its setup phase " + std::to_string(first_read) +
                   " cycles after the beat, and a clear first loses it in its access phase " +
                   std::to_string(first_lost) + " cycles after; the increment's own cycle must be " +
                   std::to_string(first_read - 1) + " for both");
}

// W1C of IRQ_STATUS.ERROR against a new ERROR event. o_irq shows the bit in
// every cycle, rising with it from cycle r. A W1C in r - 1 must leave it set.
void same_cycle_w1c(Env &env, PortWatch &watch) {
  env.memory.timing = AxiTiming{};
  int lag = -1, response_lag = -1;
  int same_cycle_runs = 0;
  std::string text;
  for (int d = -1; d <= 6; ++d) {
    restart(env);
    env.start();
    env.driver.poll(true);
    env.driver.write(LM_REG_IRQ_ENABLE, LM_IRQ_ERROR);
    Job &bad = env.make_job_raw(malformed_descriptor(env));
    env.submit(bad);
    env.driver.doorbell();
    size_t writes = watch.writes.size();
    uint64_t doorbell = watch.apb.back().access;

    // The W1C goes from two cycles before the event's cycle to four after it
    std::shared_ptr<ApbAccess> clear;
    if (d >= 0) clear = access_in(env, doorbell + static_cast<uint64_t>(lag + d - 3), true, LM_REG_IRQ_STATUS, LM_IRQ_ERROR);
    wait_until(env, 20000, "the completion write response", [&] {
      return watch.writes.size() > writes && watch.writes.back().response;
    });
    if (clear) wait_done(env, clear);
    env.bench.ticks(12);
    uint64_t response = watch.writes.back().response;
    if (d < 0) {
      uint64_t rise = 0;
      for (uint64_t c = response; c < env.bench.cycle() && !rise; ++c)
        if (watch.irq_at(c)) rise = c;
      if (!rise) env.bench.fail("o_irq did not rise for an ERROR completion");
      lag = static_cast<int>(rise - doorbell);
      response_lag = static_cast<int>(response - doorbell);
      std::printf("ERROR completion: write response %d cycles and o_irq %d cycles after the doorbell\n", response_lag, lag);
    } else {
      if (static_cast<int>(response - doorbell) != response_lag)
        env.bench.fail("the completion's write response moved to " + std::to_string(response - doorbell) +
                       " cycles after the doorbell");
      // The event shows where the reference run had it
      uint64_t rise = doorbell + static_cast<uint64_t>(lag);
      uint64_t a = access_cycle(*clear);
      std::string when = "W1C of ERROR in cycle " + std::to_string(a) + " against an event showing from cycle " +
                         std::to_string(rise);
      bool stays = a + 1 <= rise;
      for (uint64_t c = rise - 2; c < rise + 10; ++c) {
        bool want = c >= rise && (stays || c <= a);
        if (watch.irq_at(c) != want)
          env.bench.fail("o_irq " + std::to_string(watch.irq_at(c)) + " in cycle " + std::to_string(c) + " after " + when);
      }
      uint32_t status = env.driver.read(LM_REG_IRQ_STATUS);
      if (((status & LM_IRQ_ERROR) != 0) != stays) env.bench.fail("IRQ_STATUS " + hex(status, 8) + " after " + when);
      if (a + 1 == rise) ++same_cycle_runs;
      text += " " + std::to_string(static_cast<int64_t>(a) - static_cast<int64_t>(rise)) + ":" + std::to_string(stays);
    }
    env.driver.write(LM_REG_IRQ_STATUS, 0x7);
    env.finish(kHang);
    env.check_all();
  }
  std::printf("ERROR left set, by W1C access cycle against the event's first cycle:%s\n", text.c_str());
  if (!same_cycle_runs) env.bench.fail("cover: no W1C met the event in its cycle");
}

// A DESC_TAIL write placed in every cycle from just after the previous
// doorbell until the descriptor read that it started has returned. The read
// completes, and the new descriptor's read starts as many cycles after the
// write as with nothing under way.
void same_cycle_tail(Env &env, PortWatch &watch) {
  const int kLatency = 12;
  env.memory.timing = AxiTiming{};
  env.memory.timing.read_latency_min = kLatency;
  env.memory.timing.read_latency_max = kLatency;
  int idle_delay = -1, first_delay = -1;
  std::string text;
  int under_way = 0;
  for (int d = -1; d <= 40; ++d) {
    if (d >= 0 && d < 2) continue;
    if (d > first_delay + kLatency + 8) break;
    restart(env);
    env.start();
    env.driver.poll(true);
    Job &first = env.make_job_raw(malformed_descriptor(env));
    Job &second = env.make_job_raw(malformed_descriptor(env));
    env.submit(first);
    env.submit(second);
    uint64_t first_slot = env.driver.slot_address(first.ring_index);
    uint64_t second_slot = env.driver.slot_address(second.ring_index);
    size_t reads = watch.reads.size();
    uint64_t t1, a;
    if (d < 0) {
      t1 = write_now(env, LM_REG_DESC_TAIL, 1);
      wait_until(env, 2000, "the first completion", [&] { return !env.completion_writes.empty(); });
      env.bench.ticks(10);
      a = write_now(env, LM_REG_DESC_TAIL, 2);
    } else if (d == 2) {
      auto one = access_in(env, env.bench.cycle() + 4, true, LM_REG_DESC_TAIL, 1);
      auto two = env.apb.post(true, LM_REG_DESC_TAIL, 2);
      wait_done(env, two);
      t1 = access_cycle(*one);
      a = access_cycle(*two);
    } else {
      t1 = write_now(env, LM_REG_DESC_TAIL, 1);
      auto two = access_in(env, t1 + static_cast<uint64_t>(d), true, LM_REG_DESC_TAIL, 2);
      wait_done(env, two);
      a = access_cycle(*two);
    }
    if (d >= 0 && a != t1 + static_cast<uint64_t>(d)) env.bench.fail("DESC_TAIL write placed in the wrong cycle");
    env.finish(kHang);

    const AxiRequest *first_read = nullptr, *second_read = nullptr;
    int first_reads = 0, second_reads = 0;
    for (size_t i = reads; i < watch.reads.size(); ++i) {
      if (watch.reads[i].address == first_slot) {
        ++first_reads;
        first_read = &watch.reads[i];
      }
      if (watch.reads[i].address == second_slot) {
        ++second_reads;
        second_read = &watch.reads[i];
      }
    }
    if (first_reads != 1 || second_reads != 1)
      env.bench.fail("descriptor reads: " + std::to_string(first_reads) + " of the first and " +
                     std::to_string(second_reads) + " of the second, expected one each");
    if (second_read->first <= a) env.bench.fail("the new descriptor's read started before the DESC_TAIL write took effect");
    int delay = static_cast<int>(second_read->first - a);
    if (d < 0) {
      idle_delay = delay;
      first_delay = static_cast<int>(first_read->first - t1);
      std::printf("DESC_TAIL write with nothing under way: the descriptor read is valid %d cycles after its access "
                  "phase (%d for the first)\n", delay, first_delay);
      if (first_delay != idle_delay) env.bench.fail("the two descriptor reads started at different delays");
    } else {
      // A write before the first read is issued may wait for the channel
      bool issued = a + static_cast<uint64_t>(idle_delay) > first_read->cycle;
      text += " " + std::to_string(d) + ":" + std::to_string(delay);
      if (issued && delay != idle_delay)
        env.bench.fail("a DESC_TAIL write " + std::to_string(a - first_read->cycle) + " cycles after the first "
                       "descriptor read was accepted started the next read " + std::to_string(delay) +
                       " cycles after its access phase, against " + std::to_string(idle_delay) + " with nothing under way");
      if (!issued && second_read->first <= first_read->cycle) env.bench.fail("the second descriptor was read first");
      if (issued) ++under_way;
    }
    if (env.driver.read(LM_REG_DESC_HEAD) != 2) env.bench.fail("DESC_HEAD is not 2 after both descriptors");
    env.check_all();
  }
  std::printf("DESC_TAIL 2 written d cycles after DESC_TAIL 1, d : cycles to the next read:%s\n", text.c_str());
  if (under_way < 12) env.bench.fail("cover: too few writes met a read under way");
}

// Runs one case per offset from lo to hi and finds where a two-valued
// outcome changes: every stride-th offset first, then every offset in the
// stretch where it changed. The caller checks that it changes once.
std::map<int, bool> step_sweep(int lo, int hi, int stride, const std::function<bool(int)> &run) {
  std::map<int, bool> seen;
  int previous = lo;
  for (int offset = lo;; offset = std::min(offset + stride, hi)) {
    seen[offset] = run(offset);
    if (offset > lo && seen[offset] != seen[previous]) {
      for (int fine = previous + 1; fine < offset; ++fine) seen[fine] = run(fine);
    }
    previous = offset;
    if (offset == hi) break;
  }
  return seen;
}

std::string sweep_text(const std::map<int, bool> &seen, const char *yes, const char *no) {
  std::string text;
  for (const auto &entry : seen) text += " " + std::to_string(entry.first) + ":" + (entry.second ? yes : no);
  return text;
}

// Fails unless the outcome is true up to some offset and false after it
int single_step(Env &env, const std::map<int, bool> &seen, const std::string &what) {
  int step = INT32_MIN;
  bool before = true;
  for (const auto &entry : seen) {
    if (entry.second && !before) env.bench.fail(what + ": the outcome changed back at offset " + std::to_string(entry.first));
    if (!entry.second && before) step = entry.first;
    before = entry.second;
  }
  if (step == INT32_MIN || seen.begin()->second == false) env.bench.fail("cover: " + what + " did not see both outcomes");
  return step;
}

// ABORT against the end of a job. An abort before or in the cycle of the
// job's last done event wins (ABORTED), one in or after the cycle that
// issues the completion record is ignored (OK), and there is one step
// between the two. The last done event is placed on the record write (a
// slow write response) or on the stream (held until the weights are in).
void same_cycle_abort_end(Env &env, PortWatch &watch, bool stream_last) {
  std::string name = stream_last ? "stream last" : "weights last";
  const uint64_t kRelease = 3000;
  env.memory.timing = AxiTiming{};
  env.memory.timing.write_latency = stream_last ? 2 : 300;
  restart(env);
  JobConfig config = shape(DIR_UPLINK, ALG_MMSE, 8, 2, 4, 8, 2, 2);
  Job &made = env.make_job(config, {}, stream_options(config));
  const Job pattern = made;
  env.jobs.pop_back();

  // Offsets from the doorbell's access phase, found by a run without abort
  int last_input = 0, last_done = 0, issue = 0;
  auto run = [&](int offset) {
    restart(env);
    env.start();
    env.driver.poll(true);
    env.jobs.push_back(pattern);
    Job &job = env.jobs.back();
    env.submit(job);
    size_t writes = watch.writes.size();
    env.driver.doorbell();
    uint64_t doorbell = watch.apb.back().access;
    env.stream(job, 0.0, 0.0, stream_last);
    uint64_t record_low = job.config.record_base, record_high = record_low + 128u * job.config.blocks();
    if (stream_last) {
      wait_until(env, 20000, "the block records", [&] {
        uint64_t count = 0;
        for (size_t i = writes; i < watch.writes.size(); ++i)
          if (watch.writes[i].address >= record_low && watch.writes[i].address < record_high && watch.writes[i].response)
            count += static_cast<uint64_t>(watch.writes[i].beats) / 4;
        return count == static_cast<uint64_t>(job.config.blocks());
      });
      // The hold is released in a fixed cycle after the doorbell
      if (env.bench.cycle() >= doorbell + kRelease) env.bench.fail(name + ": the records took too long");
      tick_until(env, doorbell + kRelease);
      env.source.release();
    }
    std::shared_ptr<ApbAccess> abort;
    if (offset >= 0) abort = access_in(env, doorbell + static_cast<uint64_t>(offset), true, LM_REG_ABORT, LM_ABORT(job.job_number()));
    wait_until(env, 20000, "the completion", [&] { return !env.completion_writes.empty(); });
    if (abort) wait_done(env, abort);
    env.finish(kHang);

    int input = static_cast<int>(watch.accepted[PORT_ANTENNA].back().cycle - doorbell);
    int done = stream_last ? static_cast<int>(env.layer_sink.cycles.back() - doorbell)
                           : static_cast<int>(last_write_response(watch, record_low, record_high, doorbell) - doorbell);
    int completion = static_cast<int>(first_write_at(watch, Env::kCompletionBase, Env::kCompletionBase + 4096, doorbell, false) - doorbell);
    uint32_t word = completion_word(*completion_of(env, job));
    uint32_t code = LM_CPL_CODE(word);
    if (offset < 0) {
      last_input = input;
      last_done = done;
      issue = completion;
      std::printf("%s: last input beat %d, last %s %d and completion write valid %d cycles after the doorbell\n",
                  name.c_str(), input, stream_last ? "output beat" : "record write response", done, completion);
      if (code != LM_ST_OK) env.bench.fail(name + ": the job without abort completed " + status_text(word));
      env.check_all();
      return true;
    }
    uint64_t a = access_cycle(*abort);
    if (a != doorbell + static_cast<uint64_t>(offset)) env.bench.fail("abort placed in the wrong cycle");
    std::string when = name + ", ABORT " + std::to_string(offset) + " cycles after the doorbell (last input " +
                       std::to_string(input) + ", last done port event " + std::to_string(done) + ", completion write " +
                       std::to_string(completion) + ")";
    if (code != LM_ST_OK && code != LM_ST_ABORTED) env.bench.fail(when + ": completed " + status_text(word));
    // Up to the last input beat, or the last record response, the job's work cannot be done
    int busy_until = stream_last ? input : done;
    if (offset <= busy_until && code != LM_ST_ABORTED)
      env.bench.fail(when + ": completed " + status_text(word) + ", expected ABORTED, the job's work was not done");
    if (offset >= completion && code != LM_ST_OK)
      env.bench.fail(when + ": completed " + status_text(word) + ", expected OK, the record was issued by then");
    if (offset > busy_until && input != last_input)
      env.bench.fail(name + ": the run's timing moved, last input beat at " + std::to_string(input));
    if (code == LM_ST_ABORTED) {
      env.outcomes[static_cast<uint32_t>(job.ring_index)] = lm::kStatusAborted;
      env.check_all();
      // An abort while the stream still comes ends it there, and the rest is discarded
      check_cancelled(env, job, offset <= input + 4);
    } else {
      env.check_all();
    }
    return code == LM_ST_ABORTED;
  };

  run(-1);
  int lo = stream_last ? last_done - 8 : last_done - 3;
  std::map<int, bool> seen = step_sweep(lo, issue + 2, 4, run);
  if (stream_last) {
    // A few aborts while the stream is still coming
    for (int offset : {last_input - 2, last_input, (last_input + last_done) / 2}) seen[offset] = run(offset);
  }
  std::printf("%s: outcome by ABORT cycle after the doorbell:%s\n", name.c_str(), sweep_text(seen, "AB", "OK").c_str());
  int step = single_step(env, seen, name + " abort sweep");
  std::printf("%s: the last abort taken is %d cycles after the last done port event and %d before the completion "
              "write\n", name.c_str(), step - 1 - last_done, issue - (step - 1));
}

// ABORT against a watchdog timeout of the same job. Aborts up to and in the
// timeout's cycle give ABORTED, later ones TIMEOUT. The rest of the job's
// stream is discarded without a count after an abort before the timeout's
// cycle, and dropped and counted after an abort in that cycle or a timeout.
void same_cycle_abort_timeout(Env &env, PortWatch &watch) {
  const uint32_t limit = 400;
  env.memory.timing = AxiTiming{};
  restart(env);
  JobConfig config = shape(DIR_UPLINK, ALG_MMSE, 8, 2, 4, 8, 2, 2);
  Job &made = env.make_job(config, {}, stream_options(config));
  const Job pattern = made;
  env.jobs.pop_back();
  JobConfig next_config = shape(DIR_UPLINK, ALG_MMSE, 8, 2, 4, 4, 1, 1);
  Job &made_next = env.make_job(next_config, {}, stream_options(next_config));
  const Job follower = made_next;
  env.jobs.pop_back();
  const size_t stop = 5;  // REs of one beat taken before the stream stops

  int issue = 0, last_output = 0;
  std::map<int, bool> counted_after_abort;
  auto run = [&](int offset) {
    restart(env);
    env.start();
    env.driver.poll(true);
    env.driver.write(LM_REG_WDOG_LIMIT, limit);
    env.jobs.push_back(pattern);
    Job &job = env.jobs.back();
    env.jobs.push_back(follower);
    Job &next = env.jobs.back();
    env.submit(job);
    env.submit(next);
    env.driver.doorbell();
    env.driver.wait_fetched();
    uint64_t base_accepts = env.source.accepted();
    env.source.pause_after(base_accepts + stop);
    env.stream(job);
    wait_until(env, 20000, "the cut job's REs", [&] { return env.source.accepted() >= base_accepts + stop; });
    uint64_t anchor = watch.accepted[PORT_ANTENNA].back().cycle;
    std::shared_ptr<ApbAccess> abort;
    if (offset >= 0) abort = access_in(env, anchor + static_cast<uint64_t>(offset), true, LM_REG_ABORT, LM_ABORT(job.job_number()));
    size_t cpl = env.completion_writes.size();
    wait_until(env, 20000, "the cut job's completion", [&] { return env.completion_writes.size() > cpl; });
    if (abort) wait_done(env, abort);
    int completion = 0;
    for (const AxiRequest &write : watch.writes)
      if (write.address >= Env::kCompletionBase && write.address < Env::kCompletionBase + 4096 && write.first > anchor) {
        completion = static_cast<int>(write.first - anchor);
        break;
      }
    int output = env.layer_sink.cycles.empty() ? -1 : static_cast<int>(env.layer_sink.cycles.back() - anchor);
    uint32_t before_drops = env.driver.read(LM_REG_DROP_COUNT);
    size_t outputs = beats_of(env, job).size();

    // The rest of the stream, then the next job
    env.source.pause_after(UINT64_MAX);
    env.stream(next);
    size_t rest = static_cast<size_t>(job.config.nsc * job.config.nsym) - stop;
    env.finish(kHang);
    uint32_t drops = env.driver.read(LM_REG_DROP_COUNT) - before_drops;
    uint32_t word = completion_word(*completion_of(env, job));
    uint32_t code = LM_CPL_CODE(word);
    std::string when = "ABORT " + std::to_string(offset) + " cycles after the last input beat (completion write " +
                       std::to_string(completion) + ")";
    bool meets = code == LM_ST_ABORTED && rest && drops == rest;
    if (code == LM_ST_ABORTED) counted_after_abort[offset] = meets;
    size_t counted = code == LM_ST_ABORTED && !meets ? 0 : rest;
    if (beats_of(env, job).size() != outputs || drops != counted)
      env.bench.fail(when + ": after the " + status_text(word) + " completion the rest of the stream gave " +
                     std::to_string(beats_of(env, job).size() - outputs) + " output beats and " + std::to_string(drops) +
                     " drops, expected 0 and " + std::to_string(counted));
    env.outcomes[static_cast<uint32_t>(job.ring_index)] = code == LM_ST_ABORTED ? lm::kStatusAborted : lm::kStatusTimeout;
    if (meets) env.timeout_streams.insert(static_cast<uint32_t>(job.ring_index));
    env.check_all();
    if (offset < 0) {
      issue = completion;
      last_output = output;
      std::printf("timeout: last output beat %d and completion write valid %d cycles after the last input beat, "
                  "limit %u\n", output, completion, limit);
      if (code != LM_ST_TIMEOUT) env.bench.fail("the cut job completed " + status_text(word) + ", expected TIMEOUT");
      return false;
    }
    if (code != LM_ST_ABORTED && code != LM_ST_TIMEOUT) env.bench.fail(when + ": completed " + status_text(word));
    if (offset < static_cast<int>(limit) && code != LM_ST_ABORTED)
      env.bench.fail(when + ": completed " + status_text(word) + " before the limit had passed");
    if (offset >= completion && code != LM_ST_TIMEOUT)
      env.bench.fail(when + ": completed " + status_text(word) + " after its record was issued");
    return code == LM_ST_ABORTED;
  };

  run(-1);
  std::map<int, bool> seen = step_sweep(static_cast<int>(limit) - 4, issue + 2, 16, run);
  seen[static_cast<int>(limit) / 2] = run(static_cast<int>(limit) / 2);
  std::printf("abort against timeout, outcome by ABORT cycle after the last input beat:%s\n",
              sweep_text(seen, "AB", "TO").c_str());
  int step = single_step(env, seen, "abort against timeout");
  // Only the abort in the timeout's own cycle, the last that wins, leaves the rest to the timeout
  for (const auto &[offset, counted] : counted_after_abort)
    if (counted != (offset == step - 1))
      env.bench.fail("ABORT " + std::to_string(offset) + " cycles after the last input beat, the timeout's cycle being " +
                     std::to_string(step - 1) + ": the rest of the stream was " + (counted ? "counted" : "discarded") +
                     ", expected " + (counted ? "discarded" : "counted"));
  std::printf("the last abort that wins over the timeout is %d cycles after the last input beat, %d after the last "
              "output beat\n", step - 1, step - 1 - last_output);
}

// ABORT of job numbers that are not in the queue, while a job runs
void same_cycle_not_queued(Env &env) {
  env.memory.timing = AxiTiming{};
  restart(env);
  env.start();
  env.driver.poll(true);
  JobConfig config = shape(DIR_UPLINK, ALG_MMSE, 16, 4, 4, 16, 4, 2);
  Job &job = env.make_job(config, {}, stream_options(config));
  env.submit(job);
  env.driver.doorbell();
  env.driver.wait_fetched();
  env.stream(job, 4.0);
  int number = job.job_number();
  for (int other : {number + 32, number + 1, number - 1, number + 128, number + 64}) {
    env.bench.ticks(60);
    env.driver.write(LM_REG_ABORT, LM_ABORT(other & 0xff));
  }
  env.driver.write(LM_REG_ABORT, static_cast<uint32_t>(number));  // go clear
  env.finish(kHang);
  uint32_t word = completion_word(*completion_of(env, job));
  if (LM_CPL_CODE(word) != LM_ST_OK) env.bench.fail("a job completed " + status_text(word) + " after aborts of other job numbers");
  env.check_all();
}

}  // namespace

void test_same_cycle(Env &env) {
  PortWatch watch(env.bench);
  quiet_traffic(env);
  same_cycle_counter(env, watch);
  same_cycle_w1c(env, watch);
  same_cycle_tail(env, watch);
  same_cycle_not_queued(env);
  same_cycle_abort_end(env, watch, false);
  same_cycle_abort_end(env, watch, true);
  same_cycle_abort_timeout(env, watch);
}

// The H read that ends a cancelled job's weight path

namespace {

struct HRead {
  uint64_t cycle;
  uint64_t low;
  uint64_t high;
};

std::vector<HRead> h_reads(const PortWatch &watch, const Job &job, uint64_t after) {
  uint64_t low = job.config.h_base;
  uint64_t high = low + static_cast<uint64_t>(job.config.h_stride) * static_cast<uint64_t>(job.config.blocks());
  std::vector<HRead> found;
  for (const AxiRequest &read : watch.reads)
    if (read.cycle > after && read.address >= low && read.address < high)
      found.push_back({read.cycle, read.address, read.address + 32u * static_cast<uint64_t>(read.beats)});
  return found;
}

std::string block_text(const Job &job, uint64_t address) {
  uint64_t block = (address - job.config.h_base) / job.config.h_stride;
  uint64_t offset = (address - job.config.h_base) % job.config.h_stride;
  return "block " + std::to_string(block) + " +" + std::to_string(offset);
}

// Cancels a job while its third time block waits for a bank, then
// checks what the read address channel fetched of it after the abort
void cancel_during_build(Env &env, PortWatch &watch, bool error_on_last_read) {
  // Seven time blocks of eight blocks, more than the H store's slots hold
  // beside the two banks
  JobConfig config = shape(DIR_UPLINK, ALG_MMSE, 32, 8, 4, 32, 14, 2);
  Job &job = env.make_job(config, {}, stream_options(config));
  const JobConfig &placed = job.config;
  JobConfig after_config = shape(DIR_DOWNLINK, ALG_RZF, 16, 4, 4, 8, 2, 2);
  Job &after = env.make_job(after_config, {}, stream_options(after_config));
  env.submit(job);
  env.submit(after);
  env.driver.doorbell();
  env.driver.wait_fetched();
  size_t stop = static_cast<size_t>(config.nsc + 4);
  uint64_t base_accepts = env.source.accepted();
  env.source.pause_after(base_accepts + stop);
  env.stream(job, 0.0, 0.1);
  env.stream(after, 0.0, 0.1);
  wait_until(env, 300000, "two full time blocks", [&] {
    return env.source.accepted() >= base_accepts + stop && LM_PROGRESS_TBS(env.driver.read(LM_REG_PROGRESS)) >= 2;
  });
  env.bench.ticks(2000);

  uint64_t block_bytes = config.block_bytes();
  uint64_t end = placed.h_base + static_cast<uint64_t>(placed.h_stride) * static_cast<uint64_t>(config.blocks() - 1) + block_bytes;
  std::vector<HRead> before = h_reads(watch, job, 0);
  uint64_t fetched_to = 0;
  for (const HRead &read : before) fetched_to = std::max(fetched_to, read.high);
  if (fetched_to >= end)
    env.bench.fail("cover: the last block was fetched before the abort, " + std::to_string(before.size()) + " H reads, PROGRESS " +
                   hex(env.driver.read(LM_REG_PROGRESS), 8) + ", " + std::to_string(config.blocks()) + " blocks of " +
                   std::to_string(block_bytes) + " bytes");
  if (error_on_last_read) env.memory.faults.push_back(AxiFault{placed.h_base + 32, placed.h_base + 64, true, false, AXI_SLVERR, 0});

  uint64_t a = write_now(env, LM_REG_ABORT, LM_ABORT(job.job_number()));
  env.outcomes[static_cast<uint32_t>(job.ring_index)] = lm::kStatusAborted;
  env.stream_ends[static_cast<uint32_t>(job.ring_index)] = static_cast<int64_t>(stop);
  std::printf("abort of job %d in cycle %llu with H fetched up to %s\n", job.ring_index, static_cast<unsigned long long>(a),
              block_text(job, fetched_to - 32).c_str());
  env.source.pause_after(UINT64_MAX);
  env.finish(kHang);
  env.bench.ticks(2000);

  // After the abort: only the whole first block, once
  std::vector<HRead> later = h_reads(watch, job, a);
  std::string text;
  for (const HRead &read : later) text += " " + block_text(job, read.low) + " (" + std::to_string((read.high - read.low) / 32) + " beats)";
  std::printf("H reads of the job after the abort:%s\n", text.empty() ? " none" : text.c_str());
  std::vector<int> beats(static_cast<size_t>(block_bytes / 32), 0);
  for (const HRead &read : later) {
    if (read.low < placed.h_base || read.high > placed.h_base + block_bytes)
      env.bench.fail("after the abort of job " + std::to_string(job.ring_index) + " the block read " +
                     block_text(job, read.low) + ", outside its first H block; reads after the abort:" + text);
    for (uint64_t beat = read.low; beat < read.high; beat += 32) ++beats[static_cast<size_t>((beat - placed.h_base) / 32)];
  }
  for (size_t i = 0; i < beats.size(); ++i)
    if (beats[i] != 1)
      env.bench.fail("after the abort, beat " + std::to_string(i) + " of the first H block was read " +
                     std::to_string(beats[i]) + " times, expected once; reads after the abort:" + text);

  const Completion *completion = completion_of(env, job);
  uint32_t word = completion_word(*completion);
  std::printf("cancelled job: %s\n", status_text(word).c_str());
  if (LM_CPL_CODE(word) != LM_ST_ABORTED) env.bench.fail("the cancelled job completed " + status_text(word));
  if (error_on_last_read && !(LM_CPL_FLAGS(word) & LM_FLAG_H_ERR))
    env.bench.fail("an error response on the read that ends the weight path gave " + status_text(word) + ", expected H_ERR");
  if (error_on_last_read && !env.memory.faults.back().hits) env.bench.fail("cover: the error beat was never read");
  env.memory.faults.clear();
  env.check_all();
  // The stream stopped on an RE boundary and its rest is discarded
  check_cut_outputs(env, job, stop, stop);
}

// Cancels a job whose blocks were all fetched: its weight path gets no
// further read
void cancel_after_fetch(Env &env, PortWatch &watch) {
  JobConfig config = shape(DIR_UPLINK, ALG_MMSE, 16, 4, 8, 16, 4, 2);
  Job &job = env.make_job(config, {}, stream_options(config));
  env.submit(job);
  env.driver.doorbell();
  env.driver.wait_fetched();
  env.stream(job, 0.0, 0.0, true);
  wait_until(env, 300000, "both time blocks", [&] { return LM_PROGRESS_TBS(env.driver.read(LM_REG_PROGRESS)) >= 2; });
  env.bench.ticks(200);
  uint64_t a = write_now(env, LM_REG_ABORT, LM_ABORT(job.job_number()));
  env.outcomes[static_cast<uint32_t>(job.ring_index)] = lm::kStatusAborted;
  env.source.release();
  env.finish(kHang);
  env.bench.ticks(2000);
  std::vector<HRead> later = h_reads(watch, job, a);
  if (!later.empty())
    env.bench.fail("job " + std::to_string(job.ring_index) + ", cancelled with every block fetched, read " +
                   block_text(job, later.front().low) + " after the abort");
  uint32_t word = completion_word(*completion_of(env, job));
  if (LM_CPL_CODE(word) != LM_ST_ABORTED) env.bench.fail("the cancelled job completed " + status_text(word));
  env.check_all();
}

}  // namespace

void test_cancel_h_read(Env &env) {
  PortWatch watch(env.bench);
  quiet_traffic(env);
  env.memory.timing.read_latency_min = 8;
  env.memory.timing.read_latency_max = 30;
  env.layer_sink.ready = 0.9;
  env.antenna_sink.ready = 0.9;
  env.reset(8);
  env.start();
  env.driver.poll(true);
  cancel_during_build(env, watch, false);
  cancel_during_build(env, watch, true);
  cancel_after_fetch(env, watch);
}

// The other direction's input while a job's stream runs

namespace {

// The job of `direction` goes first with its stream held, the other follows
// and its beats are offered at once on its own input. Up to two of them may
// enter before that input is held, until the first job's stream has ended.
void other_direction(Env &env, SideSource &antenna, SideSource &layer, int direction, int stale_beats) {
  int other = 1 - direction;
  JobConfig first_config = direction == DIR_UPLINK ? shape(DIR_UPLINK, ALG_MMSE, 32, 4, 8, 16, 2, 2)
                                                   : shape(DIR_DOWNLINK, ALG_RZF, 16, 4, 4, 16, 2, 1);
  JobConfig second_config = other == DIR_UPLINK ? shape(DIR_UPLINK, ALG_ZF, 64, 8, 8, 16, 2, 2)
                                                : shape(DIR_DOWNLINK, ALG_MMSE, 16, 4, 8, 16, 2, 2);
  Job &first = env.make_job(first_config, {}, stream_options(first_config));
  Job &second = env.make_job(second_config, {}, stream_options(second_config));
  StreamPort side_port = other == DIR_UPLINK ? PORT_ANTENNA : PORT_LAYER;
  SideSource &side = side_port == PORT_ANTENNA ? antenna : layer;
  uint64_t side_before = side.accepted();
  size_t side_cycles = side.cycles.size();
  env.submit(first);
  env.submit(second);
  env.driver.doorbell();
  env.driver.wait_fetched();

  // Beats of an ended job come first and are dropped whatever waits
  if (stale_beats) {
    JobConfig stale_config = second_config;
    std::vector<Beat> stale = frame_stream(stale_config, second.job_number() - 3, second.symbols);
    stale.resize(static_cast<size_t>(stale_beats));
    side.push(stale);
  }
  uint32_t drops_before = env.driver.read(LM_REG_DROP_COUNT);
  env.stream(first, 0.0, 0.0, true);
  side.push(stream_segment(second).beats);
  env.bench.ticks(3000);
  uint64_t held = side.accepted() - side_before;
  env.source.release();
  wait_until(env, 200000, "the first job's stream", [&] { return env.source.idle(); });
  uint64_t last_first = env.bench.cycle();
  uint64_t during = 0;
  for (size_t i = side_cycles; i < side.cycles.size(); ++i)
    if (side.cycles[i] < last_first) ++during;
  const char *port = side_port == PORT_ANTENNA ? "antenna" : "layer";
  std::printf("%s job first: %llu %s beats taken while it waited, %llu before its stream ended\n",
              direction == DIR_UPLINK ? "uplink" : "downlink", static_cast<unsigned long long>(held), port,
              static_cast<unsigned long long>(during));
  if (during > static_cast<uint64_t>(stale_beats) + 2)
    env.bench.fail(std::string("the ") + port + " input took " + std::to_string(during - stale_beats) +
                   " beats of the next job while a job of the other direction held the stream, at most 2 may enter");
  wait_until(env, 200000, "the second job's stream", [&] { return side.idle(); });
  env.finish(kHang);
  uint32_t drops = env.driver.read(LM_REG_DROP_COUNT) - drops_before;
  std::printf("%u beats dropped, %d stale offered\n", drops, stale_beats);
  if (held < static_cast<uint64_t>(stale_beats) || drops != static_cast<uint32_t>(stale_beats))
    env.bench.fail(std::string("of ") + std::to_string(stale_beats) + " beats of an ended job on the " + port +
                   " input, " + std::to_string(std::min<uint64_t>(held, stale_beats)) + " were taken and " +
                   std::to_string(drops) + " dropped while the other direction's job waited");
  // The stale beats were dropped on the second job's input, whose record
  // only the second job may take, so the first job must stay clear
  lm::Expected want = env.expected();
  if (stale_beats) {
    uint32_t first_word = completion_word(*completion_of(env, first));
    uint32_t second_word = completion_word(*completion_of(env, second));
    std::printf("after %d dropped stale beats: first job %s, second job %s\n", stale_beats, status_text(first_word).c_str(),
                status_text(second_word).c_str());
    if (LM_CPL_FLAGS(first_word) & LM_FLAG_DROPPED)
      env.bench.fail("MISMATCH the first job took DROPPED for " + std::to_string(stale_beats) +
                     " beats dropped on the other input: " + status_text(first_word));
    if (!(LM_CPL_FLAGS(second_word) & LM_FLAG_DROPPED))
      env.bench.fail("MISMATCH " + std::to_string(stale_beats) + " beats were dropped on the " + port +
                     " input ahead of the second job, which completed " + status_text(second_word));
  }
  env.check_completions(want);
  env.check_outputs(want);
  env.check_records(want);
  env.check_counters(want);
}

}  // namespace

void test_other_direction(Env &env) {
  quiet_traffic(env);
  env.reset(8);
  env.start();
  env.driver.poll(true);
  SideSource antenna(env.bench, env.source, PORT_ANTENNA);
  SideSource layer(env.bench, env.source, PORT_LAYER);
  other_direction(env, antenna, layer, DIR_UPLINK, 0);
  other_direction(env, antenna, layer, DIR_DOWNLINK, 0);
}

// Beats of an ended job on the other direction's input are dropped while a
// job waits, and the drop is reported as DROPPED like one on its own input
void test_other_input_drop(Env &env) {
  quiet_traffic(env);
  env.reset(8);
  env.start();
  env.driver.poll(true);
  SideSource antenna(env.bench, env.source, PORT_ANTENNA);
  SideSource layer(env.bench, env.source, PORT_LAYER);

  // On the job's own input first
  JobConfig config = shape(DIR_UPLINK, ALG_MMSE, 32, 4, 8, 16, 2, 2);
  Job &early = env.make_job(config, {}, stream_options(config));
  Job &own = env.make_job(config, {}, stream_options(config));
  env.submit(early);
  env.submit(own);
  env.driver.doorbell();
  env.driver.wait_fetched();
  env.stream(early);
  StreamSegment stale;
  stale.port = PORT_ANTENNA;
  stale.beats = frame_stream(config, early.job_number(), early.symbols);
  stale.beats.resize(5);
  env.source.push(stale);
  env.stream(own);
  env.finish(kHang);
  uint32_t word = completion_word(*completion_of(env, own));
  std::printf("after 5 stale beats on its own input: %s\n", status_text(word).c_str());
  if (!(LM_CPL_FLAGS(word) & LM_FLAG_DROPPED)) env.bench.fail("MISMATCH 5 stale beats on the job's own input gave " + status_text(word));
  env.check_all();

  other_direction(env, antenna, layer, DIR_UPLINK, 5);
}
