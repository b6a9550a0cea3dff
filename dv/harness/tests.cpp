// Top-level test cases
#include "tests.h"

#include "cover.h"
#include "lm_regs.h"
#include "tests_column.h"
#include "tests_diag.h"
#include "tests_abort.h"
#include "tests_drop.h"
#include "tests_events.h"
#include "tests_iface.h"
#include "tests_reset.h"
#include "tests_reset_ports.h"
#include "tests_structure.h"
#include "tests_verify.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <functional>

namespace {

// Registers

const RegisterSpec kRegisters[] = {
    {"ID", LM_REG_ID, 'R', 0x4C4D0100u, 0},
    {"CONFIG", LM_REG_CONFIG, 'R', 0xCF201040u, 0},
    {"CTRL", LM_REG_CTRL, 'W', 0, 0x1},
    {"STATUS", LM_REG_STATUS, 'R', 0x100, 0},
    {"DESC_BASE_LO", LM_REG_DESC_BASE_LO, 'W', 0, 0xffffffc0u},
    {"DESC_BASE_HI", LM_REG_DESC_BASE_HI, 'W', 0, 0xff},
    {"DESC_SIZE", LM_REG_DESC_SIZE, 'W', 0, 0xf},
    {"DESC_HEAD", LM_REG_DESC_HEAD, 'R', 0, 0},
    {"DESC_TAIL", LM_REG_DESC_TAIL, 'W', 0, 0xffff},
    {"CPL_BASE_LO", LM_REG_CPL_BASE_LO, 'W', 0, 0xffffffe0u},
    {"CPL_BASE_HI", LM_REG_CPL_BASE_HI, 'W', 0, 0xff},
    {"CPL_SIZE", LM_REG_CPL_SIZE, 'W', 0, 0xf},
    {"CPL_HEAD", LM_REG_CPL_HEAD, 'R', 0, 0},
    {"CPL_TAIL", LM_REG_CPL_TAIL, 'W', 0, 0xffff},
    {"IRQ_STATUS", LM_REG_IRQ_STATUS, 'C', 0, 0},
    {"IRQ_ENABLE", LM_REG_IRQ_ENABLE, 'W', 0, 0x7},
    {"IRQ_COAL_COUNT", LM_REG_IRQ_COAL_COUNT, 'W', 1, 0xff},
    {"IRQ_COAL_TIMER", LM_REG_IRQ_COAL_TIMER, 'W', 0, 0xffffff},
    {"ABORT", LM_REG_ABORT, 'O', 0, 0},
    {"WDOG_LIMIT", LM_REG_WDOG_LIMIT, 'W', 0, 0xffffffffu},
    {"PROGRESS", LM_REG_PROGRESS, 'R', 0, 0},
    {"CLIP_COUNT", LM_REG_CLIP_COUNT, 'R', 0, 0},
    {"DROP_COUNT", LM_REG_DROP_COUNT, 'R', 0, 0},
    {"RETRY_COUNT", LM_REG_RETRY_COUNT, 'R', 0, 0},
    {"FAIL_COUNT", LM_REG_FAIL_COUNT, 'R', 0, 0},
    {"DL_SAT_COUNT", LM_REG_DL_SAT_COUNT, 'R', 0, 0},
    {"COUNTER_CLEAR", LM_REG_COUNTER_CLEAR, 'O', 0, 0},
};

}  // namespace

std::vector<RegisterSpec> register_map() {
  std::vector<RegisterSpec> map(std::begin(kRegisters), std::end(kRegisters));
  static char names[16][16];
  for (int k = 0; k < 16; ++k) {
    std::snprintf(names[k], sizeof names[k], "SAT_COUNT%d", k);
    map.push_back({names[k], LM_REG_SAT_COUNT(k), 'R', 0, 0});
  }
  return map;
}

namespace {

void expect_register(Env &env, const RegisterSpec &spec, uint32_t want, const char *when) {
  uint32_t got = env.driver.read(spec.address);
  if (env.driver.last_error()) env.bench.fail(std::string("PSLVERR reading ") + spec.name + " " + when);
  if (got != want)
    env.bench.fail(std::string("MISMATCH ") + spec.name + " " + when + ": expected " + hex(want, 8) + " got " +
                   hex(got, 8));
}

void check_reset_values(Env &env, const char *when) {
  for (const RegisterSpec &spec : register_map()) expect_register(env, spec, spec.reset, when);
}

// Holds reset, queues an access and releases; the access must start in the
// first cycle out of reset and complete normally.
std::shared_ptr<ApbAccess> access_after_reset(Env &env, int cycles, bool write, uint32_t address, uint32_t data) {
  env.bench.set_reset(true);
  env.bench.ticks(static_cast<uint64_t>(cycles));
  auto access = env.apb.post(write, address, data);
  env.bench.set_reset(false);
  uint64_t first_cycle = env.bench.cycle() + 2;
  while (!access->done) env.bench.tick();
  if (access->start_cycle != first_cycle)
    env.bench.fail("APB access after reset started in cycle " + std::to_string(access->start_cycle) +
                   ", expected the first cycle out of reset " + std::to_string(first_cycle));
  if (access->done_cycle != access->start_cycle + 1)
    env.bench.fail("APB access after reset took " + std::to_string(access->done_cycle - access->start_cycle + 1) +
                   " cycles, expected 2");
  if (access->slave_error) env.bench.fail("PSLVERR on the access in the first cycle after reset");
  return access;
}

void test_regs(Env &env) {
  auto first = access_after_reset(env, 8, false, LM_REG_ID, 0);
  if (first->read_data != 0x4C4D0100u)
    env.bench.fail("MISMATCH ID read in the first cycle after reset: got " + hex(first->read_data, 8));
  check_reset_values(env, "after reset");

  // Every access takes two cycles
  auto timed = env.apb.post(false, LM_REG_CONFIG);
  while (!timed->done) env.bench.tick();
  if (timed->done_cycle != timed->start_cycle + 1) env.bench.fail("APB access did not complete in two cycles");

  // Read-write fields, one register at a time, back to reset value after
  const uint32_t patterns[] = {0xffffffffu, 0x00000000u, 0xa5a5a5a5u, 0x5a5a5a5au, 0x12345678u};
  for (const RegisterSpec &spec : register_map()) {
    if (spec.access != 'W') continue;
    for (uint32_t pattern : patterns) {
      env.driver.write(spec.address, pattern);
      if (env.driver.last_error()) env.bench.fail(std::string("PSLVERR writing ") + spec.name);
      expect_register(env, spec, pattern & spec.mask, "after a write");
    }
    env.driver.write(spec.address, spec.reset);
  }

  // Read-only registers ignore writes without error, and the W1C status has nothing to clear
  for (const RegisterSpec &spec : register_map()) {
    if (spec.access != 'R' && spec.access != 'C') continue;
    env.driver.write(spec.address, 0xffffffffu);
    if (env.driver.last_error()) env.bench.fail(std::string("PSLVERR writing read-only ") + spec.name);
  }
  check_reset_values(env, "after writes to read-only registers");

  // Write-only registers
  env.driver.write(LM_REG_COUNTER_CLEAR, 1);
  if (env.driver.last_error()) env.bench.fail("PSLVERR writing COUNTER_CLEAR");
  env.driver.write(LM_REG_ABORT, 0x0000007fu);
  if (env.driver.last_error()) env.bench.fail("PSLVERR writing ABORT without go");
  check_reset_values(env, "after writes to write-only registers");

  // Outside the map
  const uint32_t holes[] = {0x024, 0x028, 0x02c, 0x044, 0x048, 0x04c, 0x068, 0x06c,
                            0x074, 0x078, 0x07c, 0x0d4, 0x0e0, 0x0f8, 0x100, 0x400, 0x800, 0xffc};
  for (uint32_t address : holes) {
    uint32_t value = env.driver.read(address);
    if (!env.driver.last_error()) env.bench.fail("no PSLVERR reading " + hex(address, 3));
    if (value != 0) env.bench.fail("read of " + hex(address, 3) + " outside the map returned " + hex(value, 8));
    env.driver.write(address, 0xffffffffu);
    if (!env.driver.last_error()) env.bench.fail("no PSLVERR writing " + hex(address, 3));
  }
  check_reset_values(env, "after accesses outside the map");
  if (env.bench.top().o_irq) env.bench.fail("o_irq high with no job run");

  // Reset again with registers changed, and write in the first cycle after it
  env.driver.write(LM_REG_IRQ_ENABLE, 0x7);
  env.driver.write(LM_REG_DESC_SIZE, 0x5);
  env.driver.write(LM_REG_WDOG_LIMIT, 0x1000);
  access_after_reset(env, 3, true, LM_REG_IRQ_COAL_COUNT, 0x5);
  RegisterSpec coal = {"IRQ_COAL_COUNT", LM_REG_IRQ_COAL_COUNT, 'W', 0, 0xff};
  expect_register(env, coal, 0x5, "written in the first cycle after reset");
  env.driver.write(LM_REG_IRQ_COAL_COUNT, 1);
  check_reset_values(env, "after the second reset");
}

}  // namespace

// Shapes and traffic
JobConfig shape(int direction, int algorithm, int m, int k, int nb, int nsc, int nsym, int nt) {
  JobConfig config;
  config.direction = direction;
  config.algorithm = algorithm;
  config.m = m;
  config.k = k;
  config.nb = nb;
  config.nsc = nsc;
  config.nsym = nsym;
  config.nt = nt;
  config.noise_var = 1152;
  config.reg_term = algorithm == ALG_RZF ? 4096 : 0;
  config.out_shift = direction == DIR_DOWNLINK ? 0 : algorithm == ALG_ZF ? 14 : 12;
  return config;
}

StreamOptions stream_options(const JobConfig &config) {
  StreamOptions options;
  if (config.direction == DIR_DOWNLINK) options.symbol_amplitude = 4096;
  options.zf_probes = config.direction == DIR_UPLINK && config.algorithm == ALG_ZF;
  return options;
}

void expect_status(Env &env, const lm::Expected &want, const Job &job, int code, uint32_t flags,
                   uint32_t forbidden) {
  for (const lm::Completion &completion : want.completions) {
    if (completion.job_index != static_cast<uint32_t>(job.ring_index)) continue;
    uint32_t word = completion.bytes[0] | (completion.bytes[1] << 8) | (completion.bytes[2] << 16) |
                    (static_cast<uint32_t>(completion.bytes[3]) << 24);
    if (static_cast<int>((word >> 8) & 0xf) != code || ((word >> 16) & flags) != flags || ((word >> 16) & forbidden))
      env.bench.fail("cover: job " + std::to_string(job.ring_index) + " (" + job.label + ") has code " +
                     std::to_string((word >> 8) & 0xf) + " flags " + flag_text(word >> 16) + ", built for code " +
                     std::to_string(code) + " flags " + flag_text(flags));
    return;
  }
  env.bench.fail("cover: no completion expected for job " + std::to_string(job.ring_index));
}

void wait_until(Env &env, uint64_t limit, const std::string &what, const std::function<bool()> &done) {
  uint64_t deadline = env.bench.cycle() + limit;
  while (!done()) {
    if (env.bench.cycle() > deadline) env.bench.fail("timed out waiting for " + what);
    env.bench.tick();
  }
}

void submit_and_fetch(Env &env, const std::vector<Job *> &jobs) {
  for (Job *job : jobs) env.submit(*job);
  env.driver.doorbell();
  env.driver.wait_fetched();
}

const Completion *find_completion(Env &env, const Job &job) {
  for (const Completion &completion : env.driver.completions)
    if (completion.words[1] == static_cast<uint32_t>(job.ring_index)) return &completion;
  return nullptr;
}

std::string status_text(uint32_t word) {
  static const char *names[] = {"OK", "MALFORMED", "DESC_ERR", "ABORTED", "TIMEOUT"};
  uint32_t code = LM_CPL_CODE(word);
  return std::string(code < 5 ? names[code] : "?") + " flags " + flag_text(LM_CPL_FLAGS(word));
}

void busy_traffic(Env &env, double sink_ready) {
  env.memory.timing.read_latency_min = 6;
  env.memory.timing.read_latency_max = 40;
  env.memory.timing.r_valid = 0.8;
  env.memory.timing.ar_ready = 0.7;
  env.memory.timing.aw_ready = 0.7;
  env.memory.timing.w_ready = 0.8;
  env.memory.timing.b_valid = 0.8;
  env.layer_sink.ready = sink_ready;
  env.antenna_sink.ready = sink_ready;
}

namespace {

// Memory timing and output back-pressure drawn afresh
void random_traffic(Env &env) {
  env.memory.timing.read_latency_min = env.bench.uniform(2, 10);
  env.memory.timing.read_latency_max = env.memory.timing.read_latency_min + env.bench.uniform(0, 40);
  env.memory.timing.r_valid = 0.5 + 0.5 * env.bench.uniform(0, 10) / 10.0;
  env.memory.timing.ar_ready = 0.5 + 0.5 * env.bench.uniform(0, 10) / 10.0;
  env.memory.timing.aw_ready = 0.5 + 0.5 * env.bench.uniform(0, 10) / 10.0;
  env.memory.timing.w_ready = 0.5 + 0.5 * env.bench.uniform(0, 10) / 10.0;
  env.memory.timing.b_valid = 0.5 + 0.5 * env.bench.uniform(0, 10) / 10.0;
  env.layer_sink.ready = 0.3 + 0.7 * env.bench.uniform(0, 10) / 10.0;
  env.antenna_sink.ready = 0.3 + 0.7 * env.bench.uniform(0, 10) / 10.0;
}

// Submits the jobs, rings the doorbell once and streams them in ring order
void run_batch(Env &env, const std::vector<Job *> &batch, double idle) {
  submit_and_fetch(env, batch);
  for (Job *job : batch)
    if (!job->symbols.empty()) env.stream(*job, 0.0, idle);
}

// The reference must give the job the status it was built for, so that a
// change of the stimulus cannot lose the case unnoticed
void print_statuses(Env &env) {
  for (const Completion &completion : env.driver.completions) {
    uint32_t word = completion.words[0];
    std::printf("job %3u ring %5u: code %u flags %s\n", word & 0xff, completion.words[1], (word >> 8) & 0xf,
                flag_text(word >> 16).c_str());
  }
}

// Normalization exponent s of a block, as the Gram defines it
int norm_exponent(const ChannelBlock &block, const JobConfig &config) {
  uint64_t loading = config.algorithm == ALG_MMSE ? config.noise_var : config.algorithm == ALG_RZF ? config.reg_term : 0;
  int64_t largest = 0;
  for (int j = 0; j < config.k; ++j) {
    int64_t diagonal = 0;
    for (int a = 0; a < config.m; ++a)
      diagonal += static_cast<int64_t>(block.h[a][j][0]) * block.h[a][j][0] +
                  static_cast<int64_t>(block.h[a][j][1]) * block.h[a][j][1];
    if (diagonal == 0) continue;
    largest = std::max<int64_t>(largest, diagonal + static_cast<int64_t>(loading));
  }
  int bits = 0;
  while (largest >> bits) ++bits;
  return bits ? bits - 1 : 0;
}

// Scales blocks so that neighbours in frequency differ by one binade of their
// largest loaded diagonal, alternating s and s + 1
void alternate_binades(Bench &bench, Job &job) {
  const JobConfig &config = job.config;
  for (int b = 0; b < config.blocks(); ++b) {
    ChannelBlock &block = job.channel[static_cast<size_t>(b)];
    int base = norm_exponent(job.channel[0], config);
    int target = base + ((b % config.nfb()) % 2);
    for (int attempt = 0; attempt < 8 && norm_exponent(block, config) != target; ++attempt) {
      int now = norm_exponent(block, config);
      double scale = std::sqrt(std::ldexp(1.0, target - now));
      for (int a = 0; a < config.m; ++a)
        for (int j = 0; j < config.k; ++j)
          for (int part = 0; part < 2; ++part)
            block.h[a][j][part] = static_cast<int16_t>(std::lround(block.h[a][j][part] * scale));
    }
    if (norm_exponent(block, config) != target) bench.fail("could not set block " + std::to_string(b) + " to s " + std::to_string(target));
  }
  for (int f = 1; f < config.nfb(); ++f)
    if (std::abs(norm_exponent(job.channel[static_cast<size_t>(f)], config) - norm_exponent(job.channel[static_cast<size_t>(f - 1)], config)) != 1)
      bench.fail("adjacent blocks do not differ by one binade");
}

// Uplink

void test_ul_small(Env &env) {
  busy_traffic(env, 0.6);
  env.reset(10);
  env.start();

  JobConfig config = shape(DIR_UPLINK, ALG_MMSE, 8, 2, 4, 10, 4, 2);
  Job &first = env.make_job(config, {}, stream_options(config));
  config.nsc = 6;
  config.nsym = 3;
  Job &second = env.make_job(config, {}, stream_options(config));
  run_batch(env, {&first, &second}, 0.25);
  env.finish(400000);
  env.check_all();
}

void test_ul_64x16(Env &env) {
  busy_traffic(env, 0.7);
  env.reset(10);
  env.start();

  // Six frequency blocks, the last four subcarriers wide, and time blocks of 3, 3 and 1 symbols
  JobConfig config = shape(DIR_UPLINK, ALG_MMSE, 64, 16, 16, 84, 7, 3);
  Job &job = env.make_job(config, {}, stream_options(config));
  run_batch(env, {&job}, 0.3);
  env.finish(1000000);
  env.check_all();
}

// Downlink

void downlink_job(Env &env, int m, int k, int nb, int nsc, int nsym, int nt) {
  JobConfig config = shape(DIR_DOWNLINK, ALG_RZF, m, k, nb, nsc, nsym, nt);

  // Layer amplitudes fall evenly from 1 to 1/32, 30 dB of power between the strongest and the weakest
  ChannelOptions channel;
  for (int j = 0; j < k; ++j) channel.layer_gain.push_back(std::pow(2.0, -5.0 * j / std::max(k - 1, 1)));
  Job &job = env.make_job(config, channel, stream_options(config));
  alternate_binades(env.bench, job);
  job.symbols = make_symbols(env.bench, job.config, job.channel, stream_options(config));
  run_batch(env, {&job}, 0.2);
}

void test_dl_small(Env &env) {
  busy_traffic(env, 0.6);
  env.reset(10);
  env.start();
  downlink_job(env, 8, 2, 4, 10, 4, 2);
  env.finish(400000);
  env.check_all();
}

void test_dl_64x16(Env &env) {
  busy_traffic(env, 0.7);
  env.reset(10);
  env.start();
  downlink_job(env, 64, 16, 12, 56, 6, 3);
  env.finish(1000000);
  env.check_all();
}

// Uplink then downlink. The downlink stream follows the uplink one at full
// rate, long before its 40 blocks of weights can be ready, and a second
// uplink job switches back.
void test_ul_dl_mix(Env &env) {
  busy_traffic(env, 1.0);
  env.reset(10);
  env.start();

  JobConfig uplink = shape(DIR_UPLINK, ALG_MMSE, 64, 16, 16, 16, 2, 2);
  JobConfig downlink = shape(DIR_DOWNLINK, ALG_RZF, 64, 16, 16, 320, 4, 2);
  JobConfig again = shape(DIR_UPLINK, ALG_ZF, 32, 8, 8, 24, 3, 3);
  Job &first = env.make_job(uplink, {}, stream_options(uplink));
  Job &second = env.make_job(downlink, {}, stream_options(downlink));
  Job &third = env.make_job(again, {}, stream_options(again));
  run_batch(env, {&first, &second, &third}, 0.0);

  // The downlink stream must be offered long before its 40 blocks can be
  // built, which takes at least 40 Gram passes of 136 cycles
  while (env.source.segments_left() > 2) env.bench.tick();
  uint64_t offered = env.bench.cycle() - env.driver.doorbell_cycle();
  env.bench.note("downlink stream offered " + std::to_string(offered) + " cycles after the doorbell");
  if (offered >= 40 * 136) env.bench.fail("the downlink stream came too late to cover DR-02");

  env.finish(2000000);
  env.check_all();
}

// Reset in mid-traffic

void test_reset_mid(Env &env) {
  busy_traffic(env, 0.8);
  env.reset(10);
  env.start();

  JobConfig config = shape(DIR_UPLINK, ALG_MMSE, 64, 16, 16, 48, 4, 2);
  Job &cut = env.make_job(config, {}, stream_options(config));
  run_batch(env, {&cut}, 0.1);

  // Stop with the source inside the third symbol, between the two beats of
  // an RE, once the first time block has come out
  size_t beats_per_symbol = static_cast<size_t>(config.nsc * config.beats_per_re());
  size_t stop = 2 * beats_per_symbol + 2 * 17 + 1;
  env.source.pause_after(stop);
  while (env.source.accepted() < stop || env.layer_sink.beats.size() < static_cast<size_t>(2 * config.nsc))
    env.bench.tick();

  // What came out before the reset must be a prefix of the reference
  lm::Expected before = env.expected();
  env.check_outputs(before, true);
  uint64_t beats_before = env.layer_sink.beats.size();

  // The next beat is offered from the first cycle of reset on
  env.bench.set_reset(true);
  env.source.pause_after(UINT64_MAX);
  env.bench.ticks(5);
  if (!env.bench.top().i_sant_tvalid) env.bench.fail("the source is not offering a beat during reset");
  env.new_epoch();
  auto status = env.apb.post(false, LM_REG_STATUS);
  env.bench.set_reset(false);
  uint64_t first_cycle = env.bench.cycle() + 2;
  while (!status->done) env.bench.tick();
  if (status->start_cycle != first_cycle || status->slave_error || status->read_data != 0x100)
    env.bench.fail("STATUS in the first cycle after reset: start " + std::to_string(status->start_cycle) +
                   " expected " + std::to_string(first_cycle) + ", data " + hex(status->read_data, 8) +
                   (status->slave_error ? ", PSLVERR" : ""));

  // The rest of the cut symbol is dropped, and the next job must match the reference
  env.start();
  JobConfig next = shape(DIR_UPLINK, ALG_MMSE, 32, 6, 6, 20, 3, 2);
  Job &fresh = env.make_job(next, {}, stream_options(next));
  run_batch(env, {&fresh}, 0.1);
  env.finish(600000);
  if (env.source.accepted() <= stop) env.bench.fail("the source did not resume after reset");
  env.check_all();
  env.bench.note("reset after " + std::to_string(beats_before) + " output beats of the cut job");
}

// Random sizes

JobConfig random_shape(Bench &bench, bool large) {
  for (;;) {
    int direction = bench.uniform(0, 1);
    int algorithm = bench.uniform(0, 2);
    int m = large ? 64 : 8 * bench.uniform(1, 8);
    int k = large ? 16 : bench.uniform(1, std::min(16, m));
    JobConfig config = shape(direction, algorithm, m, k, bench.uniform(1, 16), bench.uniform(1, 48),
                             bench.uniform(1, 14), bench.uniform(1, 14));
    if (!large && bench.chance(0.5)) {
      config.nsym = bench.uniform(1, 4);
      config.nsc = bench.uniform(1, 24);
    }
    if (config.blocks() <= (large ? 24 : 40) && config.nsc * config.nsym <= 300) return config;
  }
}

void test_sizes(Env &env) {
  busy_traffic(env, 0.8);
  env.reset(10);
  env.start();

  for (int batch = 0; batch < 4; ++batch) {
    // Traffic changes between batches
    double ready = 0.2 + 0.2 * batch;
    env.layer_sink.ready = ready;
    env.antenna_sink.ready = 1.2 - ready;
    env.memory.timing.read_latency_max = 10 + 30 * batch;
    env.memory.timing.r_valid = 1.0 - 0.2 * batch;
    env.memory.timing.w_ready = 0.4 + 0.2 * batch;

    std::vector<Job *> jobs;
    for (int i = 0; i < 8; ++i) {
      JobConfig config = random_shape(env.bench, i % 2 == 0);
      jobs.push_back(&env.make_job(config, {}, stream_options(config)));
    }
    run_batch(env, jobs, 0.15);
    env.finish(3000000);
  }
  env.check_all();
}

// Faults

Descriptor malformed(Env &env, int kind) {
  JobConfig config = shape(DIR_UPLINK, ALG_MMSE, 16, 2, 8, 8, 2, 2);
  env.place(config);
  switch (kind) {
    case 0: config.algorithm = 3; break;
    case 1: config.m = 12; break;
    case 2: config.m = 72; break;
    case 3: config.k = 0; break;
    case 4: config.k = 17; config.m = 64; break;
    case 5: config.k = 12; config.m = 8; break;
    case 6: config.nb = 0; break;
    case 7: config.nb = 17; break;
    case 8: config.nt = 0; break;
    case 9: config.nt = 15; break;
    case 10: config.nsym = 0; break;
    case 11: config.nsym = 15; break;
    case 12: config.nsc = 0; break;
    case 13: config.nsc = 208 * 4; config.nb = 4; break;
    case 14: config.h_base += 16; break;
    case 15: config.h_stride += 8; break;
    case 16: config.h_stride = config.block_bytes() - 32; break;
    default: config.record_base += 64; break;
  }
  return encode_descriptor(config);
}

void test_faults(Env &env) {
  busy_traffic(env, 0.8);
  env.reset(10);
  env.start();

  std::vector<Job *> batch;
  std::vector<size_t> clean;
  auto single = [&](int direction, int algorithm, int m, int k) -> Job & {
    JobConfig config = shape(direction, algorithm, m, k, 8, 8, 2, 2);
    return env.make_job(config, {}, stream_options(config));
  };
  auto add_clean = [&](Job &job) {
    clean.push_back(env.jobs.size() - 1);
    batch.push_back(&job);
  };

  add_clean(single(DIR_UPLINK, ALG_MMSE, 32, 4));

  // Malformed descriptors. Two of them still get an antenna stream, which
  // must be dropped by its job number while the next uplink job waits.
  std::vector<size_t> malformed_jobs;
  for (int kind = 0; kind < 18; ++kind) {
    Job &job = env.make_job_raw(malformed(env, kind));
    malformed_jobs.push_back(env.jobs.size() - 1);
    bool streamed = kind == 1 || kind == 12;
    if (streamed) {
      JobConfig config = shape(DIR_UPLINK, ALG_MMSE, 16, 2, 8, 8, 2, 2);
      job.config = config;
      job.symbols = make_symbols(env.bench, config, make_channel(env.bench, config), stream_options(config));
    }
    batch.push_back(&job);
    if (streamed) add_clean(single(DIR_UPLINK, ALG_MMSE, 16, 2));
    if (kind == 5 || kind == 17) add_clean(single(DIR_DOWNLINK, ALG_RZF, 16, 4));
  }
  run_batch(env, batch, 0.1);
  env.finish(1000000);
  batch.clear();

  // Descriptor read error with the job's stream still sent
  Job &unreadable = single(DIR_UPLINK, ALG_MMSE, 16, 2);
  batch.push_back(&unreadable);
  add_clean(single(DIR_UPLINK, ALG_MMSE, 16, 2));
  Job *after_unreadable = batch.back();
  env.submit(unreadable);
  uint64_t slot = env.driver.slot_address(unreadable.ring_index);
  env.memory.faults.push_back(AxiFault{slot + 32, slot + 64, true, false, AXI_SLVERR, 0});
  env.submit(*batch.back());
  env.driver.doorbell();
  env.driver.wait_fetched();
  env.stream(unreadable, 0.0, 0.1);
  env.stream(*batch.back(), 0.0, 0.1);
  env.finish(1000000);
  batch.clear();

  // SLVERR and DECERR on H beats, random data in the error beats
  Job &slave_error = single(DIR_UPLINK, ALG_MMSE, 64, 8);
  Job &decode_error = single(DIR_DOWNLINK, ALG_RZF, 32, 4);
  batch.push_back(&slave_error);
  add_clean(single(DIR_UPLINK, ALG_ZF, 32, 4));
  batch.push_back(&decode_error);
  uint64_t beat = slave_error.config.h_base + 32u * 37;
  env.memory.faults.push_back(AxiFault{beat, beat + 32, true, false, AXI_SLVERR, 0});
  beat = decode_error.config.h_base;
  env.memory.faults.push_back(AxiFault{beat, beat + 32, true, false, AXI_DECERR, 0});

  // Zero layer column
  Job &dead = single(DIR_UPLINK, ALG_MMSE, 32, 4);
  for (int a = 0; a < 32; ++a) dead.channel[0].h[a][2][0] = dead.channel[0].h[a][2][1] = 0;
  dead.symbols = make_symbols(env.bench, dead.config, dead.channel, stream_options(dead.config));
  batch.push_back(&dead);
  Job &dead_down = single(DIR_DOWNLINK, ALG_ZF, 16, 3);
  for (int a = 0; a < 16; ++a) dead_down.channel[0].h[a][0][0] = dead_down.channel[0].h[a][0][1] = 0;
  batch.push_back(&dead_down);

  // ZF with a singular Gram: two equal columns, and a rank-one block
  Job &singular = single(DIR_UPLINK, ALG_ZF, 16, 4);
  for (int a = 0; a < 16; ++a)
    for (int part = 0; part < 2; ++part) singular.channel[0].h[a][3][part] = singular.channel[0].h[a][1][part];
  singular.symbols = make_symbols(env.bench, singular.config, singular.channel, stream_options(singular.config));
  batch.push_back(&singular);
  // A weak layer equal to another: the first retry's loading rescues it
  Job &rescued = single(DIR_UPLINK, ALG_ZF, 16, 4);
  for (int a = 0; a < 16; ++a)
    for (int part = 0; part < 2; ++part) {
      rescued.channel[0].h[a][1][part] = static_cast<int16_t>(rescued.channel[0].h[a][1][part] / 16);
      rescued.channel[0].h[a][3][part] = rescued.channel[0].h[a][1][part];
    }
  rescued.symbols = make_symbols(env.bench, rescued.config, rescued.channel, stream_options(rescued.config));
  batch.push_back(&rescued);
  Job &deficient = single(DIR_UPLINK, ALG_MMSE, 16, 4);
  for (int a = 0; a < 16; ++a)
    for (int part = 0; part < 2; ++part) deficient.channel[0].h[a][2][part] = deficient.channel[0].h[a][0][part];
  deficient.symbols = make_symbols(env.bench, deficient.config, deficient.channel, stream_options(deficient.config));
  batch.push_back(&deficient);
  Job &rank_one = single(DIR_DOWNLINK, ALG_ZF, 8, 4);
  for (int a = 0; a < 8; ++a)
    for (int j = 1; j < 4; ++j)
      for (int part = 0; part < 2; ++part) rank_one.channel[0].h[a][j][part] = rank_one.channel[0].h[a][0][part];
  batch.push_back(&rank_one);
  add_clean(single(DIR_DOWNLINK, ALG_MMSE, 64, 16));

  // Clipped samples
  Job &clipped = single(DIR_UPLINK, ALG_MMSE, 64, 4);
  clipped.symbols[0][3][5] = lane(32767, 100);
  clipped.symbols[1][6][40] = lane(-12, -32768);
  clipped.symbols[1][7][63] = lane(-32768, 32767);
  batch.push_back(&clipped);
  Job &clipped_down = single(DIR_DOWNLINK, ALG_RZF, 16, 4);
  clipped_down.symbols[0][1][3] = lane(-32768, 0);
  batch.push_back(&clipped_down);

  // Short and overlong symbols
  Job &ragged = single(DIR_UPLINK, ALG_MMSE, 64, 4);
  ragged.symbols[0].resize(5);
  ragged.symbols[1].push_back(ragged.symbols[1][0]);
  ragged.symbols[1].push_back(ragged.symbols[1][1]);
  batch.push_back(&ragged);
  Job &ragged_down = single(DIR_DOWNLINK, ALG_MMSE, 32, 4);
  ragged_down.symbols[0].push_back(ragged_down.symbols[0][2]);
  ragged_down.symbols[1].resize(7);
  batch.push_back(&ragged_down);
  add_clean(single(DIR_UPLINK, ALG_RZF, 24, 3));

  run_batch(env, batch, 0.1);
  env.finish(2000000);
  lm::Expected want = env.check_all();
  print_statuses(env);

  for (const AxiFault &fault : env.memory.faults)
    if (!fault.hits) env.bench.fail("cover: the error response at " + hex(fault.low) + " was never returned");
  for (int kind = 0; kind < 18; ++kind) expect_status(env, want, env.jobs[malformed_jobs[static_cast<size_t>(kind)]], 1, 0);
  expect_status(env, want, unreadable, 2, 0);
  expect_status(env, want, *after_unreadable, 0, LM_FLAG_DROPPED);
  expect_status(env, want, slave_error, 0, LM_FLAG_H_ERR);
  expect_status(env, want, decode_error, 0, LM_FLAG_H_ERR);
  expect_status(env, want, dead, 0, LM_FLAG_DEAD);
  expect_status(env, want, dead_down, 0, LM_FLAG_DEAD);
  expect_status(env, want, singular, 0, LM_FLAG_RETRIED);
  expect_status(env, want, rescued, 0, LM_FLAG_RETRIED, LM_FLAG_PIVOT_FAIL);
  expect_status(env, want, deficient, 0, 0, LM_FLAG_RETRIED | LM_FLAG_PIVOT_FAIL);
  expect_status(env, want, rank_one, 0, LM_FLAG_RETRIED);
  expect_status(env, want, clipped, 0, LM_FLAG_CLIPPED);
  expect_status(env, want, clipped_down, 0, LM_FLAG_CLIPPED);
  expect_status(env, want, ragged, 0, LM_FLAG_SHORT | LM_FLAG_EXCESS);
  expect_status(env, want, ragged_down, 0, LM_FLAG_SHORT | LM_FLAG_EXCESS);
  if (!env.zf_probes_checked) env.bench.fail("cover: no ZF probe RE was checked");

  // The jobs without faults again, alone after a reset, must give the same outputs
  std::vector<std::vector<Beat>> first_run;
  for (size_t index : clean) first_run.push_back(env.job_outputs(index));
  env.memory.faults.clear();
  env.reset(8);
  env.start();
  batch.clear();
  for (size_t index : clean) {
    Job copy = env.jobs[index];
    env.jobs.push_back(copy);
    batch.push_back(&env.jobs.back());
  }
  run_batch(env, batch, 0.1);
  env.finish(1000000);
  env.check_all();
  for (size_t i = 0; i < clean.size(); ++i) {
    std::vector<Beat> again = env.job_outputs(env.first_job + i);
    const std::vector<Beat> &before = first_run[i];
    if (again.size() != before.size())
      env.bench.fail("job " + std::to_string(clean[i]) + " gave " + std::to_string(before.size()) +
                     " beats among faults and " + std::to_string(again.size()) + " alone");
    for (size_t b = 0; b < again.size(); ++b)
      if (again[b].lanes != before[b].lanes || again[b].last != before[b].last ||
          (again[b].user & 0xff) != (before[b].user & 0xff))
        env.bench.fail("job " + std::to_string(clean[i]) + " beat " + std::to_string(b) +
                       " differs between the run among faults and the fault-free run");
  }
  env.bench.note(std::to_string(clean.size()) + " unaffected jobs identical to a fault-free run");
}

// Precoding within the pilot budget: all 207 blocks of a 64x16 downlink job
void test_precode_207(Env &env) {
  env.memory.timing.read_latency_min = 20;
  env.memory.timing.read_latency_max = 20;
  env.reset(10);
  env.start();

  JobConfig config = shape(DIR_DOWNLINK, ALG_RZF, 64, 16, 16, 3300, 1, 1);
  Job &job = env.make_job(config, {}, stream_options(config));
  env.submit(job);
  env.driver.doorbell();
  uint64_t start = env.bench.cycle();
  uint32_t progress = 0;
  while (!((progress = env.driver.read(LM_REG_PROGRESS)) & LM_PROGRESS_FIRST_TB)) {
    if (env.bench.cycle() - start > 200000) env.bench.fail("first time block not ready after 200000 cycles");
  }
  uint64_t cycles = env.bench.cycle() - start;
  std::printf("precoding: %llu cycles from the doorbell to the first time block ready (limit 54000)\n",
              static_cast<unsigned long long>(cycles));
  if ((progress & 0xff) != static_cast<uint32_t>(job.job_number()) || !(progress & LM_PROGRESS_VALID))
    env.bench.fail("PROGRESS " + hex(progress, 8) + " does not name the job");

  env.stream(job);
  env.finish(400000);
  env.check_all();
  if (cycles > 54000) env.bench.fail("precoding took " + std::to_string(cycles) + " cycles, over the 54000 budget");
}

// Uplink line rate: a 3300-subcarrier, 14-symbol slot at 64x16 with nt = 5,
// offered at one RE every 3.8 cycles once the first time block is ready
void test_linerate_slot(Env &env) {
  env.memory.timing.read_latency_min = 20;
  env.memory.timing.read_latency_max = 20;
  env.reset(10);
  env.start();

  JobConfig config = shape(DIR_UPLINK, ALG_MMSE, 64, 16, 16, 3300, 14, 5);
  Job &job = env.make_job(config, {}, stream_options(config));
  env.submit(job);
  env.driver.doorbell();
  env.driver.wait_fetched();
  env.stream(job, 3.8, 0.0, true);
  while (!(env.driver.read(LM_REG_PROGRESS) & LM_PROGRESS_FIRST_TB)) {
  }
  uint64_t start = env.bench.cycle();
  env.source.release();
  env.source.count_stalls(true);
  while (!env.source.idle()) env.bench.tick();
  env.source.count_stalls(false);
  uint64_t cycles = env.bench.cycle() - start;
  uint64_t stalls = env.source.stalls(PORT_ANTENNA);
  std::printf("line rate: %llu REs in %llu cycles, %llu cycles with tvalid high and tready low\n",
              static_cast<unsigned long long>(config.nsc * config.nsym), static_cast<unsigned long long>(cycles),
              static_cast<unsigned long long>(stalls));
  env.finish(400000);
  env.check_all();
  if (stalls) env.bench.fail("the antenna input was back-pressured for " + std::to_string(stalls) + " cycles");
}

// Helpers for cancelled and repeated jobs

uint32_t read_progress(Env &env) { return env.driver.read(LM_REG_PROGRESS); }

std::string progress_text(uint32_t progress) {
  char text[80];
  std::snprintf(text, sizeof text, "0x%08x (job %u%s%s, %u time blocks)", progress, LM_PROGRESS_JOB(progress),
                progress & LM_PROGRESS_VALID ? " valid" : "", progress & LM_PROGRESS_FIRST_TB ? " first ready" : "",
                LM_PROGRESS_TBS(progress));
  return text;
}

uint32_t beat_lane(const lm::Beat &beat, size_t lane) {
  uint32_t value = 0;
  for (int b = 0; b < 4; ++b) value |= static_cast<uint32_t>(beat.data[4 * lane + static_cast<size_t>(b)]) << (8 * b);
  return value;
}

}  // namespace

// Output beats that carry the job's number, over the whole run
std::vector<Beat> beats_of(Env &env, const Job &job) {
  const std::vector<Beat> &all = job.config.direction == DIR_UPLINK ? env.layer_sink.beats : env.antenna_sink.beats;
  std::vector<Beat> beats;
  for (const Beat &beat : all)
    if ((beat.user >> 8) == job.job_number()) beats.push_back(beat);
  return beats;
}

// A cancelled job must give the beats that it would have given without the
// cancel, up to some point, and from there zero beats with the aborted flag.
// A timed-out job may stop early because its late beats are dropped.
CancelledOutputs check_cancelled(Env &env, const Job &job, bool may_stop_early) {
  std::map<uint32_t, lm::StatusCode> saved = env.outcomes;
  env.outcomes.erase(static_cast<uint32_t>(job.ring_index));
  lm::Expected full = env.expected();
  env.outcomes = saved;

  std::vector<const lm::OutBeat *> want;
  for (const lm::OutBeat &beat : job.config.direction == DIR_UPLINK ? full.mlyr : full.mant)
    if (beat.job_index == static_cast<uint32_t>(job.ring_index)) want.push_back(&beat);
  std::vector<Beat> got = beats_of(env, job);

  CancelledOutputs result;
  result.expected = want.size();
  std::string name = "cancelled job " + std::to_string(job.ring_index) + " (" + job.label + ") beat ";
  for (size_t i = 0; i < got.size(); ++i) {
    if (i >= want.size())
      env.bench.fail("MISMATCH " + name + std::to_string(i) + ": more beats than its " + std::to_string(want.size()) +
                     " input beats give");
    const lm::Beat &model = want[i]->beat;
    const Beat &beat = got[i];
    if (!(beat.user & kUserAborted)) {
      if (result.cancelled)
        env.bench.fail("MISMATCH " + name + std::to_string(i) + ": tuser " + hex(beat.user, 4) +
                       " without the aborted flag after an aborted beat");
      bool same = beat.user == model.user && beat.last == model.last;
      for (size_t lane = 0; lane < beat.lanes.size() && same; ++lane) same = beat.lanes[lane] == beat_lane(model, lane);
      if (!same)
        env.bench.fail("MISMATCH " + name + std::to_string(i) + " before the cancel: tuser " + hex(beat.user, 4) +
                       " expected " + hex(model.user, 4) + ", or its lanes or tlast differ");
      ++result.normal;
      continue;
    }
    uint16_t user = static_cast<uint16_t>(model.user | kUserAborted);
    if (beat.user != user || beat.last != model.last)
      env.bench.fail("MISMATCH " + name + std::to_string(i) + " after the cancel: tuser " + hex(beat.user, 4) +
                     " tlast " + std::to_string(beat.last) + ", expected " + hex(user, 4) + " tlast " +
                     std::to_string(model.last));
    for (uint32_t value : beat.lanes)
      if (value) env.bench.fail("MISMATCH " + name + std::to_string(i) + " after the cancel: lanes not 0");
    ++result.cancelled;
  }
  if (!may_stop_early && got.size() != want.size())
    env.bench.fail("MISMATCH " + name + "count: " + std::to_string(got.size()) + " beats out for " +
                   std::to_string(want.size()) + " in");
  std::printf("job %d: %zu beats as computed, %zu aborted, %zu expected without the cancel\n", job.ring_index,
              result.normal, result.cancelled, result.expected);
  return result;
}

namespace {

// Below the testbench's own idle limit, so that a hang is reported with the block's state
constexpr uint64_t kHangLimit = 150000;

void finish_or_report(Env &env, uint64_t limit);

void compare_runs(Env &env, size_t index, const std::vector<Beat> &before, const std::vector<Beat> &again) {
  if (again.size() != before.size())
    env.bench.fail("job " + std::to_string(index) + " gave " + std::to_string(before.size()) +
                   " beats among faults and " + std::to_string(again.size()) + " in the fault-free run");
  for (size_t b = 0; b < again.size(); ++b)
    if (again[b].lanes != before[b].lanes || again[b].last != before[b].last ||
        (again[b].user & 0xff) != (before[b].user & 0xff))
      env.bench.fail("MISMATCH job " + std::to_string(index) + " beat " + std::to_string(b) +
                     " differs between the run among faults and the fault-free run");
}

// The given jobs again, alone after a reset, must give the same outputs
void compare_fault_free(Env &env, const std::vector<size_t> &clean, uint64_t limit) {
  std::vector<std::vector<Beat>> first_run;
  for (size_t index : clean) first_run.push_back(env.job_outputs(index));
  env.memory.faults.clear();
  env.reset(8);
  env.start();
  std::vector<Job *> batch;
  for (size_t index : clean) {
    Job copy = env.jobs[index];
    env.jobs.push_back(copy);
    batch.push_back(&env.jobs.back());
  }
  run_batch(env, batch, 0.1);
  finish_or_report(env, limit);
  env.check_all();
  for (size_t i = 0; i < clean.size(); ++i) compare_runs(env, clean[i], first_run[i], env.job_outputs(env.first_job + i));
  std::printf("%zu jobs identical to a fault-free run\n", clean.size());
}

size_t stream_beats(const Job &job) {
  size_t beats = 0;
  for (const Symbol &symbol : job.symbols) beats += symbol.size() * static_cast<size_t>(job.config.beats_per_re());
  return beats;
}

// Waits for every completion of the epoch, and reports where the block
// stands if they do not come
void finish_or_report(Env &env, uint64_t limit) {
  size_t count = env.jobs.size() - env.first_job;
  uint64_t deadline = env.bench.cycle() + limit;
  size_t seen = env.driver.completions.size();
  while (env.driver.completions.size() < count) {
    if (env.driver.completions.size() != seen) {
      seen = env.driver.completions.size();
      deadline = env.bench.cycle() + limit;
    }
    if (env.bench.cycle() > deadline) {
      std::printf("hang: %zu of %zu completions; STATUS 0x%08x PROGRESS %s DESC_HEAD %u CPL_HEAD %u\n",
                  env.driver.completions.size(), count, env.driver.read(LM_REG_STATUS),
                  progress_text(read_progress(env)).c_str(), env.driver.read(LM_REG_DESC_HEAD),
                  env.driver.read(LM_REG_CPL_HEAD));
      print_statuses(env);
      std::printf("hang: %llu input beats taken, %zu segments left\n",
                  static_cast<unsigned long long>(env.source.accepted()), env.source.segments_left());
      for (size_t i = env.first_job; i < env.jobs.size(); ++i) {
        const Job &job = env.jobs[i];
        std::printf("hang: job %d (%s): %zu input beats, %zu output beats\n", job.ring_index, job.label.c_str(),
                    stream_beats(job), beats_of(env, job).size());
      }
      env.bench.fail("no completion for " + std::to_string(limit) + " cycles");
    }
    env.bench.tick();
    env.driver.service();
  }
  env.bench.ticks(64);
}

// Abort during a weight build, and before a stream

void test_abort_switch(Env &env) {
  busy_traffic(env, 0.8);
  env.reset(10);
  env.start();

  // Four time blocks of weights; the stream stops inside the second symbol
  JobConfig long_shape = shape(DIR_UPLINK, ALG_MMSE, 64, 16, 16, 64, 8, 2);
  JobConfig down_shape = shape(DIR_DOWNLINK, ALG_RZF, 32, 8, 8, 32, 4, 2);
  JobConfig up_shape = shape(DIR_UPLINK, ALG_ZF, 32, 8, 8, 24, 3, 3);
  Job &aborted = env.make_job(long_shape, {}, stream_options(long_shape));
  std::vector<size_t> clean;
  Job &down = env.make_job(down_shape, {}, stream_options(down_shape));
  clean.push_back(env.jobs.size() - 1);
  Job &up = env.make_job(up_shape, {}, stream_options(up_shape));
  clean.push_back(env.jobs.size() - 1);

  size_t stop = static_cast<size_t>((long_shape.nsc + 10) * aborted.config.beats_per_re());
  env.source.pause_after(stop);
  run_batch(env, {&aborted, &down, &up}, 0.1);
  wait_until(env, 300000, "two full time blocks of the first job", [&] {
    return env.source.accepted() >= stop && LM_PROGRESS_TBS(read_progress(env)) >= 2;
  });
  // Both banks are taken, so the third time block's build waits
  env.bench.ticks(2000);
  uint32_t progress = read_progress(env);
  if (LM_PROGRESS_JOB(progress) != static_cast<uint32_t>(aborted.job_number()) || !(progress & LM_PROGRESS_VALID) ||
      LM_PROGRESS_TBS(progress) >= static_cast<uint32_t>(long_shape.ntb()))
    env.bench.fail("cover: the job to abort is not in its weight build, PROGRESS " + progress_text(progress));
  std::printf("abort of job %d at cycle %llu, PROGRESS %s, %llu input beats taken\n", aborted.job_number(),
              static_cast<unsigned long long>(env.bench.cycle()), progress_text(progress).c_str(),
              static_cast<unsigned long long>(env.source.accepted()));
  env.driver.write(LM_REG_ABORT, LM_ABORT(aborted.job_number()));
  env.outcomes[static_cast<uint32_t>(aborted.ring_index)] = lm::kStatusAborted;
  env.stream_ends[static_cast<uint32_t>(aborted.ring_index)] = static_cast<int64_t>(stop);
  env.source.pause_after(UINT64_MAX);
  finish_or_report(env, kHangLimit);

  // Abort right after the fetch, before any of the job's stream is sent.
  // The job ends at once, and the next job, of the same direction, takes the
  // stream that follows.
  JobConfig early_shape = shape(DIR_UPLINK, ALG_MMSE, 32, 4, 8, 32, 6, 3);
  JobConfig after_shape = shape(DIR_UPLINK, ALG_RZF, 16, 4, 8, 16, 2, 2);
  JobConfig last_shape = shape(DIR_DOWNLINK, ALG_MMSE, 64, 16, 16, 16, 2, 1);
  Job &early = env.make_job(early_shape, {}, stream_options(early_shape));
  Job &after = env.make_job(after_shape, {}, stream_options(after_shape));
  clean.push_back(env.jobs.size() - 1);
  Job &last = env.make_job(last_shape, {}, stream_options(last_shape));
  clean.push_back(env.jobs.size() - 1);
  for (Job *job : {&early, &after, &last}) env.submit(*job);
  env.driver.doorbell();
  env.driver.wait_fetched();
  progress = read_progress(env);
  if (LM_PROGRESS_JOB(progress) != static_cast<uint32_t>(early.job_number()) || !(progress & LM_PROGRESS_VALID))
    env.bench.fail("PROGRESS " + progress_text(progress) + " does not name the oldest job " +
                   std::to_string(early.job_number()));
  env.driver.write(LM_REG_ABORT, LM_ABORT(early.job_number()));
  env.outcomes[static_cast<uint32_t>(early.ring_index)] = lm::kStatusAborted;
  env.stream_ends[static_cast<uint32_t>(early.ring_index)] = 0;
  env.stream(after, 0.0, 0.1);
  env.stream(last, 0.0, 0.1);
  finish_or_report(env, kHangLimit);

  lm::Expected want = env.check_all();
  print_statuses(env);
  expect_status(env, want, aborted, lm::kStatusAborted, 0);
  expect_status(env, want, early, lm::kStatusAborted, 0);
  for (const Job *job : {&down, &up, &after, &last}) expect_status(env, want, *job, 0, 0, LM_FLAG_SHORT | LM_FLAG_MISSING);
  // The stream stopped on an RE boundary and its rest, sent after the abort, is discarded
  CancelledOutputs cut = check_cut_outputs(env, aborted, stop, stop);
  if (!cut.normal) env.bench.fail("cover: the aborted job gave no computed beat before the abort");
  if (!beats_of(env, early).empty()) env.bench.fail("the job aborted before its stream gave output beats");
  compare_fault_free(env, clean, kHangLimit);
}

// Watchdog

void test_watchdog(Env &env) {
  busy_traffic(env, 0.9);
  env.reset(10);
  env.start(6, 1);  // two completion slots, so the ring can fill
  const uint32_t limit = 3000;
  env.driver.write(LM_REG_WDOG_LIMIT, limit);
  std::vector<size_t> clean;

  // The stream stops after five REs of the second symbol. Its rest and then a
  // replay from its start of job arrive after the timeout.
  JobConfig cut_shape = shape(DIR_UPLINK, ALG_MMSE, 64, 8, 8, 32, 4, 4);
  JobConfig next_shape = shape(DIR_UPLINK, ALG_MMSE, 32, 4, 8, 24, 2, 2);
  Job &cut = env.make_job(cut_shape, {}, stream_options(cut_shape));
  Job &next = env.make_job(next_shape, {}, stream_options(next_shape));
  clean.push_back(env.jobs.size() - 1);
  env.submit(cut);
  env.submit(next);
  env.driver.doorbell();
  env.driver.wait_fetched();
  size_t taken_res = static_cast<size_t>(cut_shape.nsc + 5);
  size_t stop = taken_res * static_cast<size_t>(cut.config.beats_per_re());
  env.source.pause_after(stop);
  env.stream(cut, 0.0, 0.1);
  env.stream(cut, 0.0, 0.1);
  env.stream(next, 0.0, 0.1);
  uint64_t last_input = 0;
  wait_until(env, 200000, "the REs of the cut job", [&] {
    if (!last_input && env.source.accepted() >= stop) last_input = env.bench.cycle();
    return last_input && beats_of(env, cut).size() >= taken_res;
  });
  uint64_t last_output = env.layer_sink.cycles.back();
  wait_until(env, 200000, "the timeout", [&] { return !env.completion_writes.empty(); });
  uint64_t written = env.completion_writes[0].cycle;
  std::printf("timeout completion written %llu cycles after the last input beat and %llu after the last output beat "
              "(limit %u)\n", static_cast<unsigned long long>(written - last_input),
              static_cast<unsigned long long>(written - last_output), limit);
  // The count restarts a fixed delay after each RE taken in or sent out, and the completion follows the timeout
  uint64_t timeout = std::max(last_input - 1, last_output) + limit + kWatchdogRestartDelay;
  if (written <= timeout || written > last_output + limit + 1000)
    env.bench.fail("timeout completion " + std::to_string(written - last_input) + " cycles after the last input beat, limit " +
                   std::to_string(limit) + ", timeout " + std::to_string(timeout - last_input) + " cycles after it");
  env.outcomes[static_cast<uint32_t>(cut.ring_index)] = lm::kStatusTimeout;
  env.source.pause_after(UINT64_MAX);
  finish_or_report(env, kHangLimit);

  // The cut symbol is closed by the next job's start of job
  const std::vector<Beat> &layer = env.layer_sink.beats;
  size_t last_cut = layer.size();
  for (size_t i = 0; i < layer.size(); ++i)
    if ((layer[i].user >> 8) == cut.job_number()) last_cut = i;
  if (last_cut == layer.size() || last_cut + 1 >= layer.size()) env.bench.fail("cover: no output of the cut job, or none after it");
  if (layer[last_cut].last) env.bench.fail("cover: the cut job's output ended with tlast, no symbol was left open");
  uint16_t opener = layer[last_cut + 1].user;
  if (opener != user_word(kUserStart, next.job_number()))
    env.bench.fail("MISMATCH the beat after the cut job's open symbol has tuser " + hex(opener, 4) +
                   ", expected start of job " + std::to_string(next.job_number()));

  // A job queued behind a slow stream waits four limits without timing out
  JobConfig slow_shape = shape(DIR_UPLINK, ALG_MMSE, 32, 4, 8, 16, 2, 2);
  JobConfig queued_shape = shape(DIR_DOWNLINK, ALG_RZF, 16, 4, 4, 16, 2, 1);
  JobConfig behind_shape = shape(DIR_UPLINK, ALG_ZF, 16, 4, 8, 8, 2, 2);
  Job &slow = env.make_job(slow_shape, {}, stream_options(slow_shape));
  Job &queued = env.make_job(queued_shape, {}, stream_options(queued_shape));
  Job &behind = env.make_job(behind_shape, {}, stream_options(behind_shape));
  for (Job *job : {&slow, &queued, &behind}) env.submit(*job);
  env.driver.doorbell();
  env.driver.wait_fetched();
  uint64_t slow_start = env.bench.cycle();
  env.stream(slow, limit / 8.0, 0.0);
  env.stream(queued, 0.0, 0.1);
  env.stream(behind, 0.0, 0.1);
  finish_or_report(env, kHangLimit);
  uint64_t slow_cycles = env.bench.cycle() - slow_start;
  std::printf("slow stream: %llu cycles for %d REs\n", static_cast<unsigned long long>(slow_cycles),
              slow_shape.nsc * slow_shape.nsym);
  if (slow_cycles < 4ull * limit) env.bench.fail("cover: the slow stream took less than four watchdog limits");

  // Software stops taking completions, so the third job waits for ring room
  std::vector<Job *> held;
  for (int i = 0; i < 4; ++i) {
    JobConfig config = shape(i % 2 ? DIR_DOWNLINK : DIR_UPLINK, ALG_MMSE, 16, 4, 8, 8, 2, 2);
    held.push_back(&env.make_job(config, {}, stream_options(config)));
  }
  submit_and_fetch(env, held);
  for (Job *job : held) env.stream(*job, 0.0, 0.1);
  uint32_t consumed = static_cast<uint32_t>(env.driver.completions.size());
  const Job &waiting = *held[2];
  size_t waiting_beats = static_cast<size_t>(waiting.config.nsc * waiting.config.nsym * waiting.config.out_beats_per_re());
  wait_until(env, 200000, "the ring to fill and the third job's outputs", [&] {
    return beats_of(env, waiting).size() >= waiting_beats && env.source.idle() &&
           (env.driver.read(LM_REG_CPL_HEAD) & 0xffff) == ((consumed + 2) & 0xffff);
  });
  env.bench.ticks(4 * limit);
  uint32_t head = env.driver.read(LM_REG_CPL_HEAD) & 0xffff;
  uint32_t status = env.driver.read(LM_REG_STATUS);
  uint32_t progress = read_progress(env);
  std::printf("ring full for %u cycles: CPL_HEAD %u with %u taken, STATUS 0x%08x, PROGRESS %s\n", 4 * limit, head,
              consumed, status, progress_text(progress).c_str());
  if (head != ((consumed + 2) & 0xffff)) env.bench.fail("CPL_HEAD " + std::to_string(head) + " moved past a full ring");
  if (LM_STATUS_JOBS(status) != 2)
    env.bench.fail("STATUS " + hex(status, 8) + " while two jobs wait for ring room, expected 2 jobs");
  if (LM_PROGRESS_JOB(progress) != static_cast<uint32_t>(waiting.job_number()) || !(progress & LM_PROGRESS_VALID))
    env.bench.fail("PROGRESS " + progress_text(progress) + " does not name the job waiting for room");
  finish_or_report(env, kHangLimit);

  lm::Expected want = env.check_all();
  print_statuses(env);
  expect_status(env, want, cut, lm::kStatusTimeout, 0);
  for (size_t i = 1; i < env.jobs.size(); ++i)
    expect_status(env, want, env.jobs[i], 0, 0, LM_FLAG_SHORT | LM_FLAG_MISSING);
  CancelledOutputs outputs = check_cancelled(env, cut, true);
  if (outputs.normal != taken_res) env.bench.fail("the cut job gave " + std::to_string(outputs.normal) +
                                                  " REs as computed for the " + std::to_string(taken_res) + " it took");
  compare_fault_free(env, clean, kHangLimit);
}

// Short streams (SR-2): fourteen symbols announced, three sent, while the
// second time block's weights are already built

void test_short_stream(Env &env) {
  busy_traffic(env, 0.8);
  env.reset(10);
  env.start();

  // Only a start of job on the same input ends a stream, so each follower has
  // its short job's direction
  JobConfig long_shape = shape(DIR_UPLINK, ALG_MMSE, 64, 16, 16, 64, 14, 5);
  JobConfig long_down = shape(DIR_DOWNLINK, ALG_RZF, 64, 16, 16, 64, 14, 5);
  std::vector<std::pair<JobConfig, JobConfig>> pairs = {
      {long_shape, shape(DIR_UPLINK, ALG_MMSE, 32, 8, 8, 24, 3, 3)},
      {long_shape, shape(DIR_UPLINK, ALG_ZF, 32, 8, 8, 24, 3, 3)},
      {long_shape, shape(DIR_UPLINK, ALG_RZF, 16, 4, 8, 32, 4, 2)},
      {long_down, shape(DIR_DOWNLINK, ALG_MMSE, 32, 8, 8, 32, 4, 2)}};
  std::vector<Job *> shorts, nexts;
  std::vector<size_t> clean;
  for (const auto &pair : pairs) {
    const JobConfig &follower = pair.second;
    Job &cut = env.make_job(pair.first, {}, stream_options(pair.first));
    cut.symbols.resize(3);
    shorts.push_back(&cut);
    nexts.push_back(&env.make_job(follower, {}, stream_options(follower)));
    clean.push_back(env.jobs.size() - 1);
  }
  for (size_t i = 0; i < shorts.size(); ++i) {
    env.submit(*shorts[i]);
    env.submit(*nexts[i]);
  }
  env.driver.doorbell();
  env.driver.wait_fetched();

  uint64_t taken = 0;
  for (size_t i = 0; i < shorts.size(); ++i) {
    Job &cut = *shorts[i];
    env.stream(cut, 0.0, 0.1);
    taken += stream_beats(cut);
    env.source.pause_after(taken);
    uint32_t progress = 0;
    wait_until(env, 300000, "the second time block of short job " + std::to_string(cut.job_number()), [&] {
      if (env.source.accepted() < taken) return false;
      progress = read_progress(env);
      return LM_PROGRESS_JOB(progress) == static_cast<uint32_t>(cut.job_number()) && LM_PROGRESS_TBS(progress) >= 2;
    });
    std::printf("short job %d: stream ends after 3 symbols with PROGRESS %s\n", cut.job_number(),
                progress_text(progress).c_str());
    env.stream(*nexts[i], 0.0, 0.1);
    taken += stream_beats(*nexts[i]);
  }
  env.source.pause_after(UINT64_MAX);
  finish_or_report(env, kHangLimit);

  lm::Expected want = env.check_all();
  print_statuses(env);
  for (size_t i = 0; i < shorts.size(); ++i) {
    expect_status(env, want, *shorts[i], 0, LM_FLAG_SHORT, LM_FLAG_MISSING);
    expect_status(env, want, *nexts[i], 0, 0, LM_FLAG_SHORT | LM_FLAG_MISSING);
    const JobConfig &config = shorts[i]->config;
    size_t beats = beats_of(env, *shorts[i]).size();
    size_t want_beats = static_cast<size_t>(3 * config.nsc * config.out_beats_per_re());
    if (beats != want_beats)
      env.bench.fail("short job " + std::to_string(shorts[i]->job_number()) + " gave " + std::to_string(beats) +
                     " beats for " + std::to_string(3 * config.nsc) + " REs");
  }
  compare_fault_free(env, clean, kHangLimit);
}

// AXI errors, interrupt coalescing and weight readiness

Job &small_job(Env &env, int direction) {
  JobConfig config = shape(direction, direction == DIR_UPLINK ? ALG_MMSE : ALG_RZF, 16, 4, 8, 8, 2, 2);
  return env.make_job(config, {}, stream_options(config));
}

// Runs one job without taking its completion and returns the cycle in which
// the memory took the completion write
uint64_t run_unserviced(Env &env, Job &job) {
  size_t writes = env.completion_writes.size();
  env.submit(job);
  env.driver.doorbell();
  env.driver.wait_fetched();
  env.stream(job, 0.0, 0.1);
  wait_until(env, 100000, "the completion of job " + std::to_string(job.job_number()),
             [&] { return env.completion_writes.size() > writes; });
  return env.completion_writes.back().cycle;
}

void expect_irq(Env &env, bool level, const std::string &when) {
  if (static_cast<bool>(env.bench.top().o_irq) != level)
    env.bench.fail(std::string("o_irq ") + (level ? "low" : "high") + " " + when + ", IRQ_STATUS " +
                   hex(env.driver.read(LM_REG_IRQ_STATUS), 8));
}

void test_errors(Env &env) {
  busy_traffic(env, 0.9);
  env.reset(10);
  env.start();

  // SLVERR on one block record write of eight
  JobConfig config = shape(DIR_UPLINK, ALG_MMSE, 32, 4, 8, 32, 4, 2);
  Job &refused = env.make_job(config, {}, stream_options(config));
  Job &after_refused = small_job(env, DIR_DOWNLINK);
  uint64_t record = refused.config.record_base + 128u * 5;
  env.memory.faults.push_back(AxiFault{record, record + 128, false, true, AXI_SLVERR, 0});
  env.driver.irq_seen = 0;
  run_batch(env, {&refused, &after_refused}, 0.1);
  finish_or_report(env, kHangLimit);
  if (!(env.driver.irq_seen & LM_IRQ_ERROR)) env.bench.fail("IRQ_STATUS.ERROR not set for a job with REC_ERR");

  // A clean job raises no ERROR, then SLVERR on a completion write
  env.driver.irq_seen = 0;
  Job &plain = small_job(env, DIR_UPLINK);
  run_batch(env, {&plain}, 0.1);
  finish_or_report(env, kHangLimit);
  if (env.driver.irq_seen & LM_IRQ_ERROR) env.bench.fail("IRQ_STATUS.ERROR set by a clean job");
  Job &lost = small_job(env, DIR_DOWNLINK);
  Job &after_lost = small_job(env, DIR_UPLINK);
  env.submit(lost);
  uint64_t slot = Env::kCompletionBase + 32u * static_cast<uint64_t>(lost.ring_index % 64);
  env.memory.faults.push_back(AxiFault{slot, slot + 32, false, true, AXI_SLVERR, 0});
  env.submit(after_lost);
  env.driver.doorbell();
  env.driver.wait_fetched();
  env.stream(lost, 0.0, 0.1);
  env.stream(after_lost, 0.0, 0.1);
  finish_or_report(env, kHangLimit);
  if (!(env.driver.irq_seen & LM_IRQ_ERROR)) env.bench.fail("IRQ_STATUS.ERROR not set for an error on a completion write");

  // DECERR on an H beat
  Job &poisoned = small_job(env, DIR_UPLINK);
  uint64_t beat = poisoned.config.h_base + 32u * 3;
  env.memory.faults.push_back(AxiFault{beat, beat + 32, true, false, AXI_DECERR, 0});
  Job &after_poisoned = small_job(env, DIR_DOWNLINK);
  run_batch(env, {&poisoned, &after_poisoned}, 0.1);
  finish_or_report(env, kHangLimit);

  // The refused completion never reached memory, so it is checked as written
  int refused_writes = 0;
  for (size_t i = 0; i < env.completion_writes.size() && i < env.driver.completions.size(); ++i) {
    const AxiWrite &write = env.completion_writes[i];
    if (write.response == AXI_OKAY) continue;
    ++refused_writes;
    std::memcpy(env.driver.completions[i].words.data(), write.data.data(), 32);
  }
  if (refused_writes != 1) env.bench.fail("cover: " + std::to_string(refused_writes) + " completion writes refused, expected 1");
  lm::Expected want = env.check_all();
  print_statuses(env);
  for (const AxiFault &fault : env.memory.faults)
    if (!fault.hits) env.bench.fail("cover: the error response at " + hex(fault.low) + " was never returned");
  expect_status(env, want, refused, 0, LM_FLAG_REC_ERR);
  expect_status(env, want, poisoned, 0, LM_FLAG_H_ERR);
  for (const Job *job : {&after_refused, &plain, &lost, &after_lost, &after_poisoned})
    expect_status(env, want, *job, 0, 0, LM_FLAG_REC_ERR | LM_FLAG_H_ERR);
  env.next_batch();
  env.memory.faults.clear();
  env.driver.write(LM_REG_COUNTER_CLEAR, 1);

  // Coalescing by count: every third completion
  env.driver.poll(true);
  env.driver.write(LM_REG_IRQ_ENABLE, LM_IRQ_COMPLETE);
  env.driver.write(LM_REG_IRQ_COAL_COUNT, 3);
  env.driver.write(LM_REG_IRQ_STATUS, 0x7);
  expect_irq(env, false, "after clearing IRQ_STATUS");
  for (int i = 0; i < 6; ++i) {
    Job &job = small_job(env, i % 2);
    run_unserviced(env, job);
    env.bench.ticks(40);
    bool due = i % 3 == 2;
    expect_irq(env, due, "after completion " + std::to_string(i + 1) + " with IRQ_COAL_COUNT 3");
    if (due) {
      uint32_t status = env.driver.read(LM_REG_IRQ_STATUS);
      if (!(status & LM_IRQ_COMPLETE)) env.bench.fail("IRQ_STATUS " + hex(status, 8) + " without COMPLETE");
      env.driver.write(LM_REG_IRQ_STATUS, LM_IRQ_COMPLETE);
      env.bench.ticks(2);
      expect_irq(env, false, "after the W1C of COMPLETE");
    }
  }

  // A count of 0 acts as 1
  env.driver.write(LM_REG_IRQ_COAL_COUNT, 0);
  run_unserviced(env, small_job(env, DIR_UPLINK));
  env.bench.ticks(40);
  expect_irq(env, true, "after one completion with IRQ_COAL_COUNT 0");
  env.driver.write(LM_REG_IRQ_STATUS, LM_IRQ_COMPLETE);

  // Coalescing by timer: the count is never reached
  const uint32_t timer = 600;
  env.driver.write(LM_REG_IRQ_COAL_COUNT, 8);
  env.driver.write(LM_REG_IRQ_COAL_TIMER, timer);
  env.bench.ticks(4);
  expect_irq(env, false, "before the timer test");
  for (int round = 0; round < 2; ++round) {
    uint64_t written = run_unserviced(env, small_job(env, round % 2));
    uint64_t rise = 0;
    wait_until(env, 4 * timer, "the coalescing timer", [&] {
      if (env.bench.top().o_irq) rise = env.bench.cycle();
      return rise != 0;
    });
    uint64_t delay = rise - written;
    std::printf("timer %u: o_irq rose %llu cycles after the completion write\n", timer,
                static_cast<unsigned long long>(delay));
    if (delay < timer || delay > timer + 40)
      env.bench.fail("o_irq rose " + std::to_string(delay) + " cycles after the completion write, timer " +
                     std::to_string(timer));
    env.driver.write(LM_REG_IRQ_STATUS, LM_IRQ_COMPLETE);
  }

  // o_irq follows IRQ_ENABLE
  env.driver.write(LM_REG_IRQ_COAL_COUNT, 1);
  env.driver.write(LM_REG_IRQ_COAL_TIMER, 0);
  env.driver.write(LM_REG_IRQ_ENABLE, 0);
  run_unserviced(env, small_job(env, DIR_DOWNLINK));
  env.bench.ticks(40);
  expect_irq(env, false, "with IRQ_ENABLE 0");
  uint32_t status = env.driver.read(LM_REG_IRQ_STATUS);
  if (!(status & LM_IRQ_COMPLETE)) env.bench.fail("IRQ_STATUS " + hex(status, 8) + " without COMPLETE while disabled");
  env.driver.write(LM_REG_IRQ_ENABLE, LM_IRQ_COMPLETE);
  env.bench.ticks(2);
  expect_irq(env, true, "once COMPLETE is enabled");
  env.driver.write(LM_REG_IRQ_STATUS, LM_IRQ_COMPLETE);

  // TB_READY and PROGRESS with the stream held: two banks fill, the third
  // time block waits until the stream frees one
  env.driver.write(LM_REG_IRQ_ENABLE, LM_IRQ_TB_READY);
  env.driver.write(LM_REG_IRQ_STATUS, 0x7);
  uint32_t progress = read_progress(env);
  if (progress != 0) env.bench.fail("PROGRESS " + progress_text(progress) + " with no job in the queue");
  JobConfig tiled = shape(DIR_UPLINK, ALG_MMSE, 32, 8, 8, 16, 8, 2);
  Job &ready = env.make_job(tiled, {}, stream_options(tiled));
  env.submit(ready);
  env.driver.doorbell();
  env.driver.wait_fetched();
  env.stream(ready, 0.0, 0.0, true);
  int events = 0;
  uint32_t last_tbs = 0;
  auto take_event = [&](const std::string &what) {
    wait_until(env, 100000, what, [&] { return env.bench.top().o_irq != 0; });
    uint32_t bits = env.driver.read(LM_REG_IRQ_STATUS);
    uint32_t now = read_progress(env);
    env.driver.write(LM_REG_IRQ_STATUS, LM_IRQ_TB_READY);
    ++events;
    std::printf("TB_READY %d: IRQ_STATUS 0x%x, PROGRESS %s\n", events, bits, progress_text(now).c_str());
    if (!(bits & LM_IRQ_TB_READY)) env.bench.fail("o_irq without TB_READY, IRQ_STATUS " + hex(bits, 8));
    if ((now & LM_PROGRESS_VALID) && LM_PROGRESS_JOB(now) == static_cast<uint32_t>(ready.job_number())) {
      if (!(now & LM_PROGRESS_FIRST_TB) || LM_PROGRESS_TBS(now) < last_tbs + 1)
        env.bench.fail("PROGRESS " + progress_text(now) + " after TB_READY " + std::to_string(events));
      last_tbs = LM_PROGRESS_TBS(now);
    }
  };
  take_event("the first full time block");
  take_event("the second full time block");
  env.bench.ticks(5000);
  progress = read_progress(env);
  if (env.bench.top().o_irq || LM_PROGRESS_TBS(progress) != 2)
    env.bench.fail("with both banks full and the stream held: o_irq " + std::to_string(env.bench.top().o_irq) +
                   ", PROGRESS " + progress_text(progress));
  env.source.release();
  while (events < tiled.ntb()) take_event("time block " + std::to_string(events + 1));
  size_t completions = env.jobs.size() - env.first_job;
  wait_until(env, 200000, "the last completion", [&] {
    env.driver.service();
    return env.driver.completions.size() >= completions;
  });
  env.bench.ticks(40);
  expect_irq(env, false, "after the last time block");
  progress = read_progress(env);
  if (progress != 0) env.bench.fail("PROGRESS " + progress_text(progress) + " after the last job completed");
  finish_or_report(env, kHangLimit);
  env.check_all();
}

// Robustness: many single-block jobs with bad channels and bad input

enum RobustFault {
  FAULT_NONE,
  FAULT_DEFICIENT,
  FAULT_ZERO_COLUMN,
  FAULT_CLIPPED,
  FAULT_ZF_SINGULAR,
  FAULT_SHORT_SYMBOL,
  FAULT_LONG_SYMBOL,
  FAULT_H_SLVERR,
  FAULT_MALFORMED,
  FAULT_DEPENDENT,
  FAULT_KINDS
};

const char *const kFaultNames[] = {"none",           "rank deficient", "zero column", "clipped",  "ZF singular",
                                   "short symbol",   "long symbol",    "H SLVERR",    "malformed", "dependent"};

struct RobustJob {
  size_t index;
  RobustFault fault;
};

JobConfig single_block(Bench &bench, RobustFault fault) {
  int direction = bench.uniform(0, 1);
  int algorithm = fault == FAULT_ZF_SINGULAR ? ALG_ZF : fault == FAULT_DEFICIENT ? ALG_MMSE : bench.uniform(0, 2);
  int m = 8 * bench.uniform(1, 8);
  int k = bench.uniform(1, std::min(16, m));
  if ((fault == FAULT_DEFICIENT || fault == FAULT_ZF_SINGULAR || fault == FAULT_DEPENDENT) && k < 2) k = 2;
  int nb = bench.uniform(1, 16);
  int nsc = bench.uniform(1, nb);
  if (fault == FAULT_SHORT_SYMBOL && nsc < 2) {
    nb = std::max(nb, 2);
    nsc = 2;
  }
  int nt = bench.uniform(1, 14);
  return shape(direction, algorithm, m, k, nb, nsc, bench.uniform(1, nt), nt);
}

Job &robust_job(Env &env, RobustFault fault) {
  Bench &bench = env.bench;
  if (fault == FAULT_MALFORMED) return env.make_job_raw(malformed(env, bench.uniform(0, 17)));
  JobConfig shape_only = single_block(bench, fault);
  Job &job = env.make_job(shape_only, {}, stream_options(shape_only));
  const JobConfig &config = job.config;
  // A fault on a probe RE would break the ZF residual bound, so faulted jobs are not probed
  if (fault != FAULT_NONE) job.zf_probes = false;
  ChannelBlock &h = job.channel[0];
  int m = config.m, k = config.k;
  int column = bench.uniform(0, k - 1);
  int other = (column + bench.uniform(1, std::max(k - 1, 1))) % k;
  int symbol = bench.uniform(0, config.nsym - 1);
  Symbol &re_list = job.symbols[static_cast<size_t>(symbol)];
  switch (fault) {
    case FAULT_DEFICIENT:
    case FAULT_ZF_SINGULAR:
      for (int a = 0; a < m; ++a)
        for (int part = 0; part < 2; ++part) h.h[a][other][part] = h.h[a][column][part];
      job.symbols = make_symbols(bench, config, job.channel, stream_options(config));
      break;
    case FAULT_ZERO_COLUMN:
      for (int a = 0; a < m; ++a) h.h[a][column][0] = h.h[a][column][1] = 0;
      job.symbols = make_symbols(bench, config, job.channel, stream_options(config));
      break;
    case FAULT_CLIPPED: {
      int used = config.direction == DIR_UPLINK ? m : k;
      size_t re = static_cast<size_t>(bench.uniform(0, config.nsc - 1));
      size_t at = static_cast<size_t>(bench.uniform(0, used - 1));
      re_list[re][at] = bench.chance(0.5) ? lane(32767, bench.uniform(-500, 500)) : lane(bench.uniform(-500, 500), -32768);
      break;
    }
    case FAULT_SHORT_SYMBOL:
      re_list.resize(static_cast<size_t>(bench.uniform(1, config.nsc - 1)));
      break;
    case FAULT_LONG_SYMBOL:
      for (int extra = bench.uniform(1, 3); extra > 0; --extra) re_list.push_back(re_list[static_cast<size_t>(extra) % re_list.size()]);
      break;
    case FAULT_H_SLVERR: {
      uint64_t beat = config.h_base + 32u * static_cast<uint64_t>(bench.uniform(0, k * m / 8 - 1));
      env.memory.faults.push_back(AxiFault{beat, beat + 32, true, false, AXI_SLVERR, 0});
      break;
    }
    case FAULT_DEPENDENT: {
      static const int kDivisors[] = {1, 4, 16, 64, 256, 1024};
      int divisor = kDivisors[bench.uniform(0, 5)];
      make_dependent(bench, job, column, other, divisor, divisor <= 16 ? bench.uniform(0, 4) : 0);
      job.symbols = make_symbols(bench, config, job.channel, stream_options(config));
      break;
    }
    default:
      break;
  }
  return job;
}

uint16_t expected_flags(const lm::Expected &want, const Job &job, int *code) {
  for (const lm::Completion &completion : want.completions) {
    if (completion.job_index != static_cast<uint32_t>(job.ring_index)) continue;
    *code = completion.bytes[1] & 0xf;
    return static_cast<uint16_t>(completion.bytes[2] | (completion.bytes[3] << 8));
  }
  *code = -1;
  return 0;
}

// One shard of the robustness run. Batch b reseeds the random stream with
// seed + b, so shards given disjoint seed ranges never repeat a batch.
void test_robust(Env &env) {
  const int count = env.job_count > 0 ? env.job_count : 1250;
  const int batch_size = 25;
  const uint64_t first_seed = env.bench.seed();
  env.bench.set_cycle_limit(static_cast<uint64_t>(count) * 40000u + 1000000u);
  env.reset(10);
  env.start();

  int made = 0, batches = 0;
  uint64_t clean_jobs = 0;
  uint64_t by_fault[FAULT_KINDS] = {};
  uint64_t codes[5] = {};
  uint64_t dependent_by_pair[6] = {};
  uint64_t dependent_retried = 0;
  while (made < count) {
    int size = std::min(batch_size, count - made);
    uint64_t batch_seed = first_seed + static_cast<uint64_t>(batches);
    env.bench.rng().seed(batch_seed);
    ++batches;
    std::printf("batch %d seed %llu, %d jobs from job %d\n", batches, static_cast<unsigned long long>(batch_seed), size,
                made);
    std::fflush(stdout);
    env.next_batch();
    env.driver.write(LM_REG_COUNTER_CLEAR, 1);
    uint64_t mark = env.allocation_mark();
    random_traffic(env);

    std::vector<RobustJob> batch;
    std::vector<Job *> order;
    for (int i = 0; i < size; ++i) {
      RobustFault fault = env.bench.chance(0.5) ? FAULT_NONE : static_cast<RobustFault>(env.bench.uniform(1, FAULT_KINDS - 1));
      Job &job = robust_job(env, fault);
      batch.push_back({env.jobs.size() - 1, fault});
      order.push_back(&job);
    }
    // Some malformed jobs still get a stream, in the next job's direction,
    // which ingress must drop by its job number
    for (int i = 0; i + 1 < size; ++i) {
      Job &job = *order[static_cast<size_t>(i)];
      const Job &next = *order[static_cast<size_t>(i + 1)];
      if (batch[static_cast<size_t>(i)].fault != FAULT_MALFORMED || batch[static_cast<size_t>(i + 1)].fault == FAULT_MALFORMED ||
          !env.bench.chance(0.5))
        continue;
      JobConfig config = shape(next.config.direction, ALG_MMSE, 16, 2, 8, 8, 2, 2);
      job.config = config;
      job.symbols = make_symbols(env.bench, config, make_channel(env.bench, config), stream_options(config));
    }
    run_batch(env, order, 0.1);
    finish_or_report(env, kHangLimit);
    if (!env.source.idle()) env.bench.fail("input beats left over after batch " + std::to_string(batches));
    lm::Expected want = env.check_all();

    // The reference must show every fault as the flag or code it causes
    std::vector<Job> copies;
    std::vector<std::vector<Beat>> first_run;
    for (const RobustJob &entry : batch) {
      const Job &job = env.jobs[entry.index];
      int code = 0;
      uint16_t flags = expected_flags(want, job, &code);
      if (code >= 0 && code < 5) ++codes[code];
      ++by_fault[entry.fault];
      uint16_t sign = 0;
      switch (entry.fault) {
        case FAULT_ZERO_COLUMN: sign = LM_FLAG_DEAD; break;
        case FAULT_CLIPPED: sign = LM_FLAG_CLIPPED; break;
        case FAULT_ZF_SINGULAR: sign = LM_FLAG_RETRIED; break;
        case FAULT_SHORT_SYMBOL: sign = LM_FLAG_SHORT; break;
        case FAULT_LONG_SYMBOL: sign = LM_FLAG_EXCESS; break;
        case FAULT_H_SLVERR: sign = LM_FLAG_H_ERR; break;
        default: break;
      }
      // A dependent layer may pass at once or retry, so its flags are only those of the reference
      if (entry.fault == FAULT_DEPENDENT) {
        ++dependent_by_pair[3 * job.config.direction + job.config.algorithm];
        if (flags & LM_FLAG_RETRIED) ++dependent_retried;
      }
      bool seen = entry.fault == FAULT_MALFORMED ? code == lm::kStatusMalformed
                                                 : code == lm::kStatusOk && (!sign || (flags & sign));
      if (!seen)
        env.bench.fail("cover: job " + std::to_string(job.ring_index) + " (" + job.label + ") with fault " +
                       kFaultNames[entry.fault] + " has code " + std::to_string(code) + " flags " + flag_text(flags));
      if (entry.fault != FAULT_NONE) continue;
      copies.push_back(job);
      first_run.push_back(env.job_outputs(entry.index));
    }
    made += size;

    // The unfaulted jobs again, in a batch of their own without faults
    env.memory.faults.clear();
    if (!copies.empty()) {
      env.next_batch();
      env.driver.write(LM_REG_COUNTER_CLEAR, 1);
      std::vector<Job *> again;
      for (const Job &copy : copies) {
        env.jobs.push_back(copy);
        again.push_back(&env.jobs.back());
      }
      run_batch(env, again, 0.1);
      finish_or_report(env, kHangLimit);
      if (!env.source.idle()) env.bench.fail("input beats left over after the fault-free run of batch " + std::to_string(batches));
      env.check_all();
      for (size_t i = 0; i < copies.size(); ++i)
        compare_runs(env, env.first_job + i, first_run[i], env.job_outputs(env.first_job + i));
      clean_jobs += copies.size();
    }
    env.rewind(mark);
  }

  // Counts per condition and status code, and the shard's totals
  const char *const code_names[5] = {"OK", "MALFORMED", "DESC_ERR", "ABORTED", "TIMEOUT"};
  for (int kind = 0; kind < FAULT_KINDS; ++kind)
    std::printf("condition %-15s %6llu jobs\n", kFaultNames[kind], static_cast<unsigned long long>(by_fault[kind]));
  for (int code = 0; code < 5; ++code)
    std::printf("code %-10s %6llu jobs\n", code_names[code], static_cast<unsigned long long>(codes[code]));
  const char *const pair_names[6] = {"UL/MMSE", "UL/ZF", "UL/RZF", "DL/MMSE", "DL/ZF", "DL/RZF"};
  std::printf("dependent:");
  for (int pair = 0; pair < 6; ++pair)
    std::printf(" %s %llu", pair_names[pair], static_cast<unsigned long long>(dependent_by_pair[pair]));
  std::printf(", %llu retried\n", static_cast<unsigned long long>(dependent_retried));
  std::printf("robust total: seeds %llu to %llu, %d jobs in %d batches, %llu unfaulted jobs identical to a "
              "fault-free run, %llu cycles\n",
              static_cast<unsigned long long>(first_seed), static_cast<unsigned long long>(first_seed + batches - 1),
              made, batches, static_cast<unsigned long long>(clean_jobs),
              static_cast<unsigned long long>(env.bench.cycle()));
  for (int kind = 1; kind < FAULT_KINDS; ++kind)
    if (!by_fault[kind]) env.bench.fail(std::string("cover: no job with fault ") + kFaultNames[kind]);
  for (int pair = 0; pair < 6; ++pair)
    if (!dependent_by_pair[pair]) env.bench.fail(std::string("cover: no dependent job in ") + pair_names[pair]);
}

// Random sizes over every legal value of M, K, nb and nt

struct SizeCoverage {
  CoverField pair{"direction and algorithm", value_range(0, 5),
                  {"UL/MMSE", "UL/ZF", "UL/RZF", "DL/MMSE", "DL/ZF", "DL/RZF"}};
  CoverField m{"M", value_range(8, 64, 8)};
  CoverField k{"K", value_range(1, 16)};
  CoverField nb{"nb", value_range(1, 16)};
  CoverField nt{"nt", value_range(1, 14)};
};

// Half the draws take a legal value that no job has reached yet, so that a
// run of 100 jobs reaches every value
int draw(Bench &bench, const CoverField &field, const std::vector<int> &legal) {
  std::vector<int> open;
  for (int value : field.unreached())
    if (std::find(legal.begin(), legal.end(), value) != legal.end()) open.push_back(value);
  const std::vector<int> &from = !open.empty() && bench.chance(0.5) ? open : legal;
  return from[static_cast<size_t>(bench.uniform(0, static_cast<int>(from.size()) - 1))];
}

JobConfig covered_shape(Bench &bench, const SizeCoverage &cover) {
  int pair = draw(bench, cover.pair, value_range(0, 5));
  int m = draw(bench, cover.m, value_range(8, 64, 8));
  int k = draw(bench, cover.k, value_range(1, std::min(16, m)));
  int nb = draw(bench, cover.nb, value_range(1, 16));
  int nt = draw(bench, cover.nt, value_range(1, 14));
  JobConfig config = shape(pair / 3, pair % 3, m, k, nb, 1, 1, nt);

  // At most 40 blocks and 300 REs a job
  do {
    config.nsc = bench.uniform(1, 48);
    config.nsym = bench.uniform(1, 14);
  } while (config.blocks() > 40 || config.nsc * config.nsym > 300);
  return config;
}

void test_sizes_sweep(Env &env) {
  const int count = env.job_count > 0 ? env.job_count : 100;
  const int batch_size = 10;
  env.bench.set_cycle_limit(static_cast<uint64_t>(count) * 100000u + 1000000u);
  env.reset(10);
  env.start();

  SizeCoverage cover;
  int made = 0;
  while (made < count) {
    int size = std::min(batch_size, count - made);
    env.next_batch();
    env.driver.write(LM_REG_COUNTER_CLEAR, 1);
    uint64_t mark = env.allocation_mark();
    random_traffic(env);

    // Coverage is sampled from the descriptors as written to the ring
    std::vector<Job *> batch;
    for (int i = 0; i < size; ++i) {
      JobConfig config = covered_shape(env.bench, cover);
      Job &job = env.make_job(config, {}, stream_options(config));
      JobConfig sent = decode_descriptor(job.descriptor);
      cover.pair.sample(3 * sent.direction + sent.algorithm);
      cover.m.sample(sent.m);
      cover.k.sample(sent.k);
      cover.nb.sample(sent.nb);
      cover.nt.sample(sent.nt);
      batch.push_back(&job);
    }
    run_batch(env, batch, 0.05 * env.bench.uniform(0, 4));
    finish_or_report(env, kHangLimit);
    if (!env.source.idle()) env.bench.fail("input beats left over after job " + std::to_string(made));
    lm::Expected want = env.check_all();

    // A shape the model does not run would leave its outputs unchecked
    for (const Job *job : batch) {
      int code = 0;
      expected_flags(want, *job, &code);
      if (code != lm::kStatusOk)
        env.bench.fail("job " + std::to_string(job->ring_index) + " (" + job->label + ") has code " +
                       std::to_string(code) + " in the model");
    }
    env.rewind(mark);
    made += size;
  }

  std::printf("%d jobs checked against the model\n", made);
  bool holes = false;
  for (const CoverField *field : {&cover.pair, &cover.m, &cover.k, &cover.nb, &cover.nt}) {
    field->print();
    holes = holes || !field->unreached().empty() || field->illegal();
  }
  if (holes) env.bench.fail("cover: a field has a value never reached or outside its legal values");
}
}  // namespace

const TestCase kTests[] = {
    {"top_regs", test_regs, 20000},
    {"top_ul_small", test_ul_small, 500000},
    {"top_ul_64x16", test_ul_64x16, 1500000},
    {"top_dl_small", test_dl_small, 500000},
    {"top_dl_64x16", test_dl_64x16, 1500000},
    {"top_ul_dl_mix", test_ul_dl_mix, 3000000},
    {"top_reset_mid", test_reset_mid, 1500000},
    {"top_sizes", test_sizes, 20000000},
    {"top_faults", test_faults, 6000000},
    {"top_precode_207", test_precode_207, 1000000},
    {"top_linerate_slot", test_linerate_slot, 2000000},
    {"top_abort_switch", test_abort_switch, 3000000},
    {"top_watchdog", test_watchdog, 3000000},
    {"top_short_stream", test_short_stream, 3000000},
    {"top_errors", test_errors, 3000000},
    {"top_robust_shard0", test_robust, 1000000},
    {"top_robust_shard1", test_robust, 1000000},
    {"top_robust_shard2", test_robust, 1000000},
    {"top_robust_shard3", test_robust, 1000000},
    {"top_robust_shard4", test_robust, 1000000},
    {"top_robust_shard5", test_robust, 1000000},
    {"top_robust_shard6", test_robust, 1000000},
    {"top_robust_shard7", test_robust, 1000000},
    {"top_sizes_100", test_sizes_sweep, 1000000},
    {"top_sizes_500", test_sizes_sweep, 1000000},
    {"top_num_ul", test_jobs_from_file, 20000000},
    {"top_num_dl", test_jobs_from_file, 20000000},
    {"top_num_store", test_jobs_from_file, 20000000},
    {"top_gain", test_jobs_from_file, 20000000},
    {"top_accuracy", test_jobs_from_file, 20000000},
    {"top_pack_shapes", test_pack_shapes, 3000000},
    {"top_backpressure_ul", test_backpressure_ul, 2000000},
    {"top_backpressure_dl", test_backpressure_dl, 2000000},
    {"top_grant_spacing", test_grant_spacing, 2000000},
    {"top_grant_spacing_dl", test_grant_spacing_dl, 2000000},
    {"top_issue_tags", test_issue_tags, 2000000},
    {"top_swap_reset", test_swap_reset, 1500000},
    {"top_narrow_blocks", test_narrow_blocks, 3000000},
    {"top_apb_strobes", test_apb_strobes, 1000000},
    {"top_idle_drop", test_idle_drop, 1000000},
    {"top_ring_control", test_ring_control, 2000000},
    {"top_desc_garbage", test_descriptor_garbage, 2000000},
    {"top_watchdog_cycle", test_watchdog_cycle, 1000000},
    {"top_watchdog_late", test_watchdog_late, 1000000},
    {"top_apb_error_phase", test_apb_error_phase, 200000},
    {"top_irq_enable", test_irq_enable, 1000000},
    {"top_same_cycle", test_same_cycle, 6000000},
    {"top_cancel_h_read", test_cancel_h_read, 3000000},
    {"top_other_direction", test_other_direction, 3000000},
    {"top_other_input_drop", test_other_input_drop, 3000000},
    {"top_drop_abort", test_drop_abort, 2000000},
    {"top_abort_stream", test_abort_stream, 3000000},
    {"top_robust_events", test_robust_events, 20000000},
    {"top_abort_first_re", test_abort_first_re, 3000000},
    {"top_dlcol_faint_jobs", test_jobs_from_file, 2000000},
    {"top_dlcol_ordinary_jobs", test_jobs_from_file, 2000000},
    {"top_column_stress", test_column_stress, 3000000},
    {"top_dlcol_own_diag", test_dlcol_own_diag, 3000000},
    {"top_reset_short", test_reset_short, 3000000},
    {"top_reset_ports", test_reset_ports, 3000000},
};
const int kTestCount = static_cast<int>(sizeof kTests / sizeof kTests[0]);
