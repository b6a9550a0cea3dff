// Top-level test cases
#include "tests.h"

#include "lm_regs.h"

#include <cmath>
#include <cstdio>

namespace {

// Registers

struct RegisterSpec {
  const char *name;
  uint32_t address;
  char access;  // R read-only, W read-write, C write-one-to-clear, O write-only
  uint32_t reset;
  uint32_t mask;  // writable bits of a read-write register
};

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

std::vector<RegisterSpec> register_map() {
  std::vector<RegisterSpec> map(std::begin(kRegisters), std::end(kRegisters));
  static char names[16][16];
  for (int k = 0; k < 16; ++k) {
    std::snprintf(names[k], sizeof names[k], "SAT_COUNT%d", k);
    map.push_back({names[k], LM_REG_SAT_COUNT(k), 'R', 0, 0});
  }
  return map;
}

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

// Submits the jobs, rings the doorbell once and streams them in ring order
void run_batch(Env &env, const std::vector<Job *> &batch, double idle) {
  for (Job *job : batch) env.submit(*job);
  env.driver.doorbell();
  env.driver.wait_fetched();
  for (Job *job : batch)
    if (!job->symbols.empty()) env.stream(*job, 0.0, idle);
}

// The reference must give the job the status it was built for, so that a
// change of the stimulus cannot lose the case unnoticed
void expect_status(Env &env, const lm::Expected &want, const Job &job, int code, uint32_t flags,
                   uint32_t forbidden = 0) {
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
};
const int kTestCount = static_cast<int>(sizeof kTests / sizeof kTests[0]);
