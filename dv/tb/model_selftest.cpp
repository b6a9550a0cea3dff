// Self-test of the job-level reference model against the unit routines
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "lm_job_model.h"
#include "lm_model.h"
#include "lm_model_util.h"

using namespace lm;

namespace {

std::string g_first_failure;

void check(bool condition, const std::string &what) {
  if (!condition && g_first_failure.empty()) g_first_failure = what;
}

// Fixed-seed generator, the same on every host
struct Random {
  uint64_t state;
  explicit Random(uint64_t seed) : state(seed) {}
  uint32_t next() {
    state = state * 6364136223846793005ull + 1442695040888963407ull;
    return static_cast<uint32_t>(state >> 33);
  }
  int range(int lo, int hi) { return lo + static_cast<int>(next() % static_cast<uint32_t>(hi - lo + 1)); }
};

struct JobSpec {
  int dir, alg, m, k, nb, nsc, nsym, nt;
  uint32_t noise_var, reg_term;
  int out_shift;
  uint64_t h_base, rec_base;
  uint32_t h_stride, cookie;
};

void write_descriptor(Memory &memory, uint64_t addr, const JobSpec &spec) {
  uint8_t raw[64] = {};
  auto put = [&](int word, uint32_t value) {
    for (int i = 0; i < 4; ++i) raw[4 * word + i] = static_cast<uint8_t>(value >> (8 * i));
  };
  put(0, spec.dir | (spec.alg << 1) | (spec.m << 8) | (spec.k << 16) | (spec.nb << 24));
  put(1, spec.nsc | (spec.nsym << 16) | (spec.nt << 24));
  put(2, spec.noise_var);
  put(3, spec.reg_term);
  put(4, static_cast<uint8_t>(spec.out_shift));
  put(6, static_cast<uint32_t>(spec.h_base));
  put(7, static_cast<uint32_t>(spec.h_base >> 32));
  put(8, spec.h_stride);
  put(10, static_cast<uint32_t>(spec.rec_base));
  put(11, static_cast<uint32_t>(spec.rec_base >> 32));
  put(12, spec.cookie);
  memory.write(addr, raw, 64);
}

// H of every block, layer-major, plus junk beyond the block
void write_channel(Memory &memory, const JobSpec &spec, Random &rng, int amplitude) {
  int blocks = ((spec.nsym + spec.nt - 1) / spec.nt) * ((spec.nsc + spec.nb - 1) / spec.nb);
  for (int b = 0; b < blocks; ++b) {
    uint64_t base = spec.h_base + static_cast<uint64_t>(b) * spec.h_stride;
    for (uint32_t offset = 0; offset < spec.h_stride; offset += 2)
      memory.write16(base + offset, static_cast<uint16_t>(rng.range(-amplitude, amplitude)));
  }
}

void read_block_h(const Memory &memory, const JobSpec &spec, int block, int16_t h[64][16][2]) {
  std::memset(h, 0, sizeof(int16_t) * 64 * 16 * 2);
  uint64_t base = spec.h_base + static_cast<uint64_t>(block) * spec.h_stride;
  for (int j = 0; j < spec.k; ++j) {
    for (int a = 0; a < spec.m; ++a) {
      h[a][j][0] = memory.read_s16(base + 4ull * (j * spec.m + a));
      h[a][j][1] = memory.read_s16(base + 4ull * (j * spec.m + a) + 2);
    }
  }
}

Beat make_beat(int bytes, Random &rng, int amplitude, bool last, uint16_t user) {
  Beat beat;
  beat.data.resize(bytes);
  for (int i = 0; i < bytes; i += 2) {
    uint16_t v = static_cast<uint16_t>(rng.range(-amplitude, amplitude));
    beat.data[i] = static_cast<uint8_t>(v);
    beat.data[i + 1] = static_cast<uint8_t>(v >> 8);
  }
  beat.last = last;
  beat.user = user;
  return beat;
}

int16_t lane(const std::vector<uint8_t> &data, int n, int part) {
  return static_cast<int16_t>(data[4 * n + 2 * part] | (data[4 * n + 2 * part + 1] << 8));
}

// Weights of one block straight from the unit routines
struct Direct {
  int16_t words[32][32][2];
  int f_exp[64];
  uint16_t gain[16];
  uint32_t value[16];
  uint32_t dead, weak;
  int s, retries, failed;
};

void direct_block(const int16_t h[64][16][2], const JobSpec &spec, int poison, Direct &out) {
  uint32_t a[136][2], ginv[136][2];
  int16_t hi[16][16][2], lo[16][16][2];
  int e[16];
  uint8_t shift[64];
  int8_t base_exp[16];
  lm_model_gram(h, spec.m, spec.k, spec.alg, spec.noise_var, spec.reg_term, poison, a, &out.s, &out.dead);
  lm_model_chol(a, spec.k, out.dead, poison, ginv, &out.retries, &out.failed);
  lm_model_post(ginv, spec.k, spec.dir, out.s, out.failed, poison, out.dead, hi, lo, e);
  uint32_t live = lm_model_live_mask(spec.k, out.dead, out.failed, poison);
  uint32_t unpowered = 0;
  lm_model_build(ginv, hi, lo, h, spec.m, spec.k, spec.dir, e, out.s, spec.noise_var, live, out.words, shift, base_exp,
                 out.value, &out.weak, &unpowered, out.gain);
  out.dead |= unpowered;
  for (int i = 0; i < 64; ++i)
    out.f_exp[i] = spec.dir == LM_DIR_UL ? (i < 32 ? base_exp[i / 2] - shift[i] : 0) : base_exp[0] - shift[i];
}

}  // namespace

int main(int argc, char **argv) {
  std::string name = "model_job";
  for (int i = 1; i + 1 < argc; ++i)
    if (std::string(argv[i]) == "--name") name = argv[i + 1];

  Random rng(1);
  JobModel model;
  model.ring.desc_base = 0x1000;
  model.ring.desc_size_log2 = 3;
  model.ring.desc_head = 0;
  model.ring.desc_count = 3;
  model.ring.cpl_base = 0x2000;
  model.ring.cpl_size_log2 = 2;

  // Uplink MMSE 16x3, nsc 10 in blocks of 4 (last one 2 wide), 3 symbols in time blocks of 2
  JobSpec ul = {LM_DIR_UL, LM_ALG_MMSE, 16, 3, 4, 10, 3, 2, 5000, 0, 11, 0x10000, 0x40000, 192, 0xc0ffee01};
  // Malformed: K above M
  JobSpec bad = {LM_DIR_UL, LM_ALG_ZF, 8, 9, 4, 10, 3, 2, 0, 0, 0, 0x10000, 0x40000, 1024, 0xbad00002};
  // Downlink RZF 40x4, nsc 7 in blocks of 3, 2 symbols in time blocks of 1
  JobSpec dl = {LM_DIR_DL, LM_ALG_RZF, 40, 4, 3, 7, 2, 1, 100, 800000, 15, 0x20000, 0x48000, 640, 0xc0ffee03};

  write_descriptor(model.memory, 0x1000, ul);
  write_descriptor(model.memory, 0x1040, bad);
  write_descriptor(model.memory, 0x1080, dl);
  write_channel(model.memory, ul, rng, 6000);
  write_channel(model.memory, dl, rng, 6000);

  // DL block (t 1, f 0) gets an error response on one H beat
  uint64_t poisoned_block = 1 * 3 + 0;
  model.faults.h_error_beat.insert(dl.h_base + poisoned_block * dl.h_stride + 32 * 5);

  // Uplink stream: two stray beats, then 10 REs, 12 REs (2 excess), 8 REs (short)
  const int per_symbol_ul[3] = {10, 12, 8};
  model.sant.push_back(make_beat(128, rng, 3000, false, 0));
  model.sant.push_back(make_beat(128, rng, 3000, true, 0));
  for (int sym = 0; sym < 3; ++sym) {
    for (int n = 0; n < per_symbol_ul[sym]; ++n) {
      uint16_t user = sym == 0 && n == 0 ? 1 : 0;
      Beat beat = make_beat(128, rng, 3000, n == per_symbol_ul[sym] - 1, user);
      if (sym == 0 && n == 3) {
        beat.data[4 * 7] = 0x00;
        beat.data[4 * 7 + 1] = 0x80;  // antenna 7 I at -32768
      }
      if (sym == 1 && n == 4) {
        beat.data[4 * 20] = 0xff;
        beat.data[4 * 20 + 1] = 0x7f;  // antenna 20 is beyond M, ignored
      }
      model.sant.push_back(beat);
    }
  }

  // Downlink stream: job number 2, two symbols of 7 REs
  for (int sym = 0; sym < 2; ++sym)
    for (int n = 0; n < 7; ++n)
      model.slyr.push_back(make_beat(64, rng, 8000, n == 6, sym == 0 && n == 0 ? (2 << 8) | 1 : 2 << 8));

  Expected expected = model.run();
  bool ul_saturated = false;
  bool dl_saturated = false;
  uint64_t dl_sat_count = 0;
  uint64_t ul_sat_count[16] = {};

  // Uplink outputs against the unit routines
  {
    Direct blocks[6];
    for (int b = 0; b < 6; ++b) {
      int16_t h[64][16][2];
      read_block_h(model.memory, ul, b, h);
      direct_block(h, ul, 0, blocks[b]);
    }
    check(expected.mlyr.size() == 30, "uplink job must give 30 layer beats, got " + std::to_string(expected.mlyr.size()));
    size_t beat_index = 2;
    size_t out_index = 0;
    for (int sym = 0; sym < 3 && out_index < expected.mlyr.size(); ++sym) {
      for (int n = 0; n < per_symbol_ul[sym] && out_index < expected.mlyr.size(); ++n, ++out_index) {
        const Beat &in = model.sant[beat_index++];
        const OutBeat &out = expected.mlyr[out_index];
        bool excess = n >= ul.nsc;
        bool clip = sym == 0 && n == 3;
        uint16_t user = (sym == 0 && n == 0 ? 1 : 0) | (excess ? 2 : 0) | (clip ? 16 : 0);
        check(out.beat.user == user, "uplink RE " + std::to_string(out_index) + " tuser");
        check(out.beat.last == (n == per_symbol_ul[sym] - 1), "uplink RE " + std::to_string(out_index) + " tlast");
        if (excess) {
          for (int k = 0; k < 16; ++k)
            check(lane(out.beat.data, k, 0) == 0 && lane(out.beat.data, k, 1) == 0, "excess RE must be zero");
          continue;
        }
        const Direct &w = blocks[(sym / ul.nt) * 3 + n / ul.nb];
        int16_t x[64][2] = {};
        for (int a = 0; a < ul.m; ++a) {
          x[a][0] = lane(in.data, a, 0);
          x[a][1] = lane(in.data, a, 1);
        }
        int64_t y[16][2];
        int f_r[16];
        lm_model_filter_ul(w.words, w.f_exp, ul.m, x, y, f_r);
        for (int k = 0; k < 16; ++k) {
          int sat_re = 0, sat_im = 0;
          int64_t gain = w.gain[k];
          int16_t want_re = k < ul.k ? lm_model_egress(y[k][0] * gain, f_r[k], ul.out_shift, &sat_re) : 0;
          int16_t want_im = k < ul.k ? lm_model_egress(y[k][1] * gain, f_r[k], ul.out_shift, &sat_im) : 0;
          if (k < ul.k && (sat_re || sat_im)) {
            ul_saturated = true;
            ++ul_sat_count[k];
          }
          check(lane(out.beat.data, k, 0) == want_re && lane(out.beat.data, k, 1) == want_im,
                "uplink RE " + std::to_string(out_index) + " layer " + std::to_string(k));
        }
      }
    }
  }

  // Downlink outputs, two beats per RE at M = 40
  {
    check(expected.mant.size() == 28, "downlink job must give 28 antenna beats, got " + std::to_string(expected.mant.size()));
    size_t out_index = 0;
    for (int sym = 0; sym < 2; ++sym) {
      for (int n = 0; n < 7 && out_index + 1 < expected.mant.size(); ++n, out_index += 2) {
        const Beat &in = model.slyr[sym * 7 + n];
        int block = sym * 3 + n / dl.nb;
        int16_t h[64][16][2];
        read_block_h(model.memory, dl, block, h);
        Direct w;
        direct_block(h, dl, block == static_cast<int>(poisoned_block), w);
        bool zero = block == static_cast<int>(poisoned_block);
        int16_t x[16][2] = {};
        for (int k = 0; k < dl.k; ++k) {
          x[k][0] = lane(in.data, k, 0);
          x[k][1] = lane(in.data, k, 1);
        }
        int64_t y[64][2];
        int f_r[64];
        lm_model_filter_dl(w.words, w.f_exp, dl.m, x, y, f_r);
        for (int b = 0; b < 2; ++b) {
          const OutBeat &out = expected.mant[out_index + b];
          uint16_t user = (2 << 8) | (sym == 0 && n == 0 && b == 0 ? 1 : 0) | (zero ? 4 : 0);
          check(out.beat.user == user, "downlink RE " + std::to_string(out_index / 2) + " tuser");
          check(out.beat.last == (n == 6 && b == 1), "downlink RE " + std::to_string(out_index / 2) + " tlast");
          for (int l = 0; l < 32; ++l) {
            int a = 32 * b + l;
            int sat_re = 0, sat_im = 0;
            int16_t want_re = a < dl.m && !zero ? lm_model_egress(y[a][0], f_r[a], dl.out_shift, &sat_re) : 0;
            int16_t want_im = a < dl.m && !zero ? lm_model_egress(y[a][1], f_r[a], dl.out_shift, &sat_im) : 0;
            if (a < dl.m && !zero && (sat_re || sat_im)) {
              dl_saturated = true;
              ++dl_sat_count;
            }
            check(lane(out.beat.data, l, 0) == want_re && lane(out.beat.data, l, 1) == want_im,
                  "downlink RE " + std::to_string(out_index / 2) + " antenna " + std::to_string(a));
          }
        }
      }
    }
  }

  // Block records
  check(expected.records.size() == 12, "expected 12 block records, got " + std::to_string(expected.records.size()));
  for (const BlockRecord &record : expected.records) {
    bool is_ul = record.job_index == 0;
    const JobSpec &spec = is_ul ? ul : dl;
    int block = record.t * 3 + record.f;
    check(record.addr == spec.rec_base + 128ull * block, "record address");
    check(!record.optional, "records of a complete job are not optional");
    int16_t h[64][16][2];
    read_block_h(model.memory, spec, block, h);
    bool poison = !is_ul && block == static_cast<int>(poisoned_block);
    Direct w;
    direct_block(h, spec, poison, w);
    std::array<uint8_t, 128> want{};
    if (poison) {
      want[69] = 2;
    } else {
      for (int k = 0; k < 16; ++k)
        for (int i = 0; i < 4; ++i) want[4 * k + i] = static_cast<uint8_t>(w.value[k] >> (8 * i));
      want[64] = static_cast<uint8_t>(w.dead);
      want[65] = static_cast<uint8_t>(w.dead >> 8);
      want[66] = static_cast<uint8_t>(w.weak);
      want[67] = static_cast<uint8_t>(w.weak >> 8);
      want[68] = static_cast<uint8_t>(w.retries);
      want[69] = static_cast<uint8_t>(w.failed | (spec.dir << 2));
      want[70] = static_cast<uint8_t>(w.s);
    }
    want[71] = static_cast<uint8_t>(record.job_index);
    want[72] = static_cast<uint8_t>(record.t);
    want[74] = static_cast<uint8_t>(record.f);
    check(record.bytes == want, "record of job " + std::to_string(record.job_index) + " block " + std::to_string(block));
    if (!poison) check(w.value[0] != 0, "live layer 0 has a record value");
  }

  // Completions in ring order
  check(expected.completions.size() == 3, "expected 3 completions");
  if (expected.completions.size() == 3) {
    const uint16_t ul_flags = kFlagDropped | kFlagShort | kFlagExcess | kFlagClipped | (ul_saturated ? kFlagOutSat : 0);
    const uint16_t dl_flags = kFlagHErr | (dl_saturated ? kFlagOutSat : 0);
    const uint32_t want_word0[3] = {static_cast<uint32_t>(ul_flags) << 16, 1u | (1u << 8),
                                    2u | (static_cast<uint32_t>(dl_flags) << 16)};
    const uint32_t cookies[3] = {ul.cookie, bad.cookie, dl.cookie};
    for (int i = 0; i < 3; ++i) {
      const Completion &cpl = expected.completions[i];
      uint8_t actual[32] = {};
      for (int b = 0; b < 4; ++b) {
        actual[b] = static_cast<uint8_t>(want_word0[i] >> (8 * b));
        actual[8 + b] = static_cast<uint8_t>(cookies[i] >> (8 * b));
      }
      actual[4] = static_cast<uint8_t>(i);
      std::string message;
      check(compare_completion(cpl, actual, &message), message);
      check(cpl.addr == 0x2000 + 32ull * i, "completion address");
    }
  }

  // Counters
  check(expected.counters_min.clip == 1 && expected.counters_max.clip == 1, "one clipped RE");
  check(expected.counters_min.drop == 2, "two dropped beats, got " + std::to_string(expected.counters_min.drop));
  check(expected.counters_min.fail == 0 && expected.counters_min.retry == 0, "no retries or failures");
  check(expected.counters_min.dl_sat == dl_sat_count, "downlink saturation count");
  for (int k = 0; k < 16; ++k) check(expected.counters_min.sat[k] == ul_sat_count[k], "uplink saturation count");
  check(dl_saturated && !ul_saturated, "the downlink job saturates and the uplink job does not");

  // Stream comparison helper
  {
    std::vector<Beat> actual;
    for (const OutBeat &out : expected.mlyr) actual.push_back(out.beat);
    std::string message;
    check(compare_stream(expected.mlyr, actual, &message), "stream compare of identical beats: " + message);
    actual[4].data[0] ^= 1;
    check(!compare_stream(expected.mlyr, actual, &message), "stream compare must find a changed lane");
  }

  // Aborted uplink job: status forced, outputs and flags not compared
  {
    JobModel aborted = model;
    aborted.set_outcome(0, kStatusAborted);
    Expected result = aborted.run();
    check(result.completions.size() == 3 && (result.completions[0].bytes[1] & 0xf) == kStatusAborted,
          "aborted job completes with ABORTED");
    check(result.completions[0].care[2] == 0 && result.completions[0].care[3] == 0, "aborted job flags are not compared");
    bool all_ignored = true;
    for (const OutBeat &out : result.mlyr) all_ignored = all_ignored && out.ignore;
    check(all_ignored, "aborted job outputs are ignored");
    check(result.completions[2].bytes == expected.completions[2].bytes, "the downlink job is unaffected");
    std::vector<Beat> actual;
    std::string message;
    for (const OutBeat &out : expected.mant) actual.push_back(out.beat);
    check(compare_stream(result.mant, actual, &message), "downlink stream unaffected: " + message);
  }

  // Ingress framing across a job number wrap: early start, older start, skipped job
  {
    JobModel framing;
    framing.ring.desc_base = 0x8000;
    framing.ring.desc_size_log2 = 2;
    framing.ring.desc_head = 254;
    framing.ring.desc_count = 4;
    framing.ring.cpl_base = 0x9000;
    framing.ring.cpl_size_log2 = 2;
    framing.ring.cpl_head = 3;
    JobSpec small = {LM_DIR_UL, LM_ALG_ZF, 8, 1, 1, 2, 2, 1, 0, 0, 4, 0x30000, 0x50000, 32, 0};
    for (uint32_t i = 0; i < 4; ++i) {
      JobSpec spec = small;
      spec.cookie = 0x100 + i;
      spec.h_base = 0x30000 + 0x1000 * i;
      spec.rec_base = 0x50000 + 0x1000 * i;
      write_descriptor(framing.memory, 0x8000 + 64 * ((254 + i) % 4), spec);
      write_channel(framing.memory, spec, rng, 3000);
    }
    auto beat = [&](bool last, int soj, int jobnum) {
      framing.sant.push_back(make_beat(128, rng, 1000, last, static_cast<uint16_t>((jobnum << 8) | soj)));
    };
    beat(false, 1, 254);  // job 254: one symbol, then the next start ends it short
    beat(true, 0, 0);
    for (int sym = 0; sym < 2; ++sym) {  // job 255 complete
      beat(false, sym == 0, 255);
      beat(true, 0, 0);
    }
    beat(false, 1, 255);  // older start of job and the beat behind it are dropped
    beat(true, 0, 0);
    for (int sym = 0; sym < 2; ++sym) {  // job number 1 skips job number 0
      beat(false, sym == 0, 1);
      beat(true, 0, 0);
    }
    Expected result = framing.run();

    check(result.mlyr.size() == 10, "framing: 10 output REs, got " + std::to_string(result.mlyr.size()));
    check(result.counters_min.drop == 2 && result.counters_max.drop == 2, "framing: two dropped beats");
    const uint16_t flags[4] = {kFlagShort, 0, kFlagMissing | kFlagDropped, 0};
    check(result.completions.size() == 4, "framing: four completions");
    for (size_t i = 0; i < result.completions.size() && i < 4; ++i) {
      const Completion &cpl = result.completions[i];
      uint32_t word0 = cpl.bytes[0] | (cpl.bytes[1] << 8) | (cpl.bytes[2] << 16) | (cpl.bytes[3] << 24);
      uint32_t index = cpl.bytes[4] | (cpl.bytes[5] << 8);
      check(word0 == (((254u + i) & 0xff) | (static_cast<uint32_t>(flags[i]) << 16)),
            "framing: completion word 0 of job " + std::to_string(254 + i) + " is " + std::to_string(word0));
      check(index == 254 + i, "framing: completion ring index");
      check(cpl.addr == 0x9000 + 32ull * ((3 + i) % 4), "framing: completion address wraps");
    }
    int optional = 0;
    for (const BlockRecord &record : result.records) optional += record.optional;
    check(result.records.size() == 16 && optional == 6,
          "framing: 16 records, of which job 254 t 1 and all of job 256 are optional");
    check(result.mlyr[0].beat.user == ((254 << 8) | 1) && result.mlyr[2].beat.user == ((255 << 8) | 1) &&
              result.mlyr[6].beat.user == ((1 << 8) | 1),
          "framing: start of job on the first RE of each job");
  }

  // Dropped-beat records, one per input, across a change of direction and a timeout
  {
    JobModel records;
    records.ring.desc_base = 0xa000;
    records.ring.desc_size_log2 = 3;
    records.ring.desc_count = 5;
    records.ring.cpl_base = 0xb000;
    records.ring.cpl_size_log2 = 3;
    for (uint32_t i = 0; i < 5; ++i) {
      int dir = i % 2 ? LM_DIR_DL : LM_DIR_UL;
      JobSpec spec = {dir, LM_ALG_MMSE, 8, 1, 1, 1, dir == LM_DIR_UL && i == 0 ? 2 : 1, 1, 100, 0, 4,
                      0x60000 + 0x1000 * i, 0x70000 + 0x1000 * i, 32, 0x200 + i};
      write_descriptor(records.memory, 0xa000 + 64 * i, spec);
      write_channel(records.memory, spec, rng, 3000);
    }
    auto antenna = [&](std::vector<Beat> &stream, bool last, int soj, int jobnum) {
      stream.push_back(make_beat(128, rng, 1000, last, static_cast<uint16_t>((jobnum << 8) | soj)));
    };
    auto layer = [&](std::vector<Beat> &stream, bool last, int soj, int jobnum) {
      stream.push_back(make_beat(64, rng, 1000, last, static_cast<uint16_t>((jobnum << 8) | soj)));
    };
    antenna(records.sant, false, 1, 250);  // stale, with a beat behind it
    antenna(records.sant, true, 0, 0);
    antenna(records.sant, true, 1, 0);
    antenna(records.sant, true, 0, 0);
    antenna(records.sant, true, 1, 2);
    antenna(records.sant, true, 1, 0);  // stale, while the downlink job 3 may wait
    antenna(records.sant, true, 1, 4);
    layer(records.slyr, true, 1, 1);
    layer(records.slyr, true, 1, 1);  // stale
    layer(records.slyr, true, 1, 3);

    auto word0 = [](const Completion &cpl) {
      return static_cast<uint32_t>(cpl.bytes[0] | (cpl.bytes[1] << 8) | (cpl.bytes[2] << 16) | (cpl.bytes[3] << 24));
    };
    auto care0 = [](const Completion &cpl) {
      return static_cast<uint32_t>(cpl.care[0] | (cpl.care[1] << 8) | (cpl.care[2] << 16) | (cpl.care[3] << 24));
    };
    Expected plain = records.run();
    const uint16_t plain_flags[5] = {kFlagDropped, 0, 0, kFlagDropped, kFlagDropped};
    check(plain.completions.size() == 5, "records: five completions");
    for (size_t i = 0; i < plain.completions.size() && i < 5; ++i)
      check(word0(plain.completions[i]) >> 16 == plain_flags[i] && care0(plain.completions[i]) >> 16 == 0xffff,
            "records: flags of job " + std::to_string(i) + " are " + std::to_string(word0(plain.completions[i]) >> 16));
    check(plain.counters_min.drop == 4 && plain.counters_max.drop == 4, "records: four dropped beats");

    // Timeout of job 2 where the model cannot tell: DROPPED of job 4 is left open, job 3 stays exact
    JobModel open = records;
    open.set_outcome(2, kStatusTimeout);
    Expected left = open.run();
    check(left.completions.size() == 5 && !(care0(left.completions[4]) & (kFlagDropped << 16)) &&
              (care0(left.completions[3]) & (kFlagDropped << 16)) && (word0(left.completions[3]) & (kFlagDropped << 16)),
          "records: an unplaced timeout opens DROPPED of the next job of its input only");
    check(left.counters_min.drop == 4 && left.counters_max.drop == 5, "records: an unplaced timeout widens DROP_COUNT");

    // Timeout of job 2 before its start of job: its beat is dropped and it takes no record
    JobModel early = records;
    early.set_outcome(2, kStatusTimeout);
    early.set_stream_end(2, 0);
    Expected before = early.run();
    check(before.completions.size() == 5 && care0(before.completions[2]) >> 16 == kFlagDropped &&
              !(word0(before.completions[2]) & (kFlagDropped << 16)) && word0(before.completions[4]) >> 16 == kFlagDropped &&
              care0(before.completions[4]) >> 16 == 0xffff,
          "records: a job timed out before its start of job passes the record on");
    check(before.counters_min.drop == 5 && before.counters_max.drop == 5, "records: five dropped beats");

    // An abort once job 0's whole stream is in leaves the stream and the records as they were,
    // and a later start of job naming the job is dropped as that of an ended job
    JobModel abort = records;
    abort.set_outcome(0, kStatusAborted);
    abort.set_stream_end(0, JobModel::kWholeStream);
    Expected aborted = abort.run();
    check(aborted.completions.size() == 5 && word0(aborted.completions[0]) >> 16 == kFlagDropped &&
              care0(aborted.completions[0]) >> 16 == kFlagDropped && aborted.counters_min.drop == 4 &&
              aborted.counters_max.drop == 4,
          "records: an aborted job takes the record of its input at its start of job");
    for (size_t i = 1; i < aborted.completions.size(); ++i)
      check(aborted.completions[i].bytes == plain.completions[i].bytes, "records: an abort alone changes no other job");

    // An abort before job 0's start of job, placed after the two beats dropped ahead of it: the job
    // takes the record as ingress ends it, and its late stream and the later start of job naming it
    // are discarded without a count or a record
    JobModel before_start = records;
    before_start.set_outcome(0, kStatusAborted);
    before_start.set_stream_end(0, 0);
    before_start.set_end_input(0, 2, 2);
    Expected late = before_start.run();
    const uint16_t late_flags[5] = {kFlagDropped, 0, 0, kFlagDropped, 0};
    check(late.completions.size() == 5 && care0(late.completions[0]) >> 16 == kFlagDropped &&
              late.counters_min.drop == 3 && late.counters_max.drop == 3,
          "records: the late stream of a job aborted before its start is discarded without a count");
    for (size_t i = 0; i < late.completions.size() && i < 5; ++i)
      check(word0(late.completions[i]) >> 16 == late_flags[i] && care0(late.completions[i]) >> 16 == (i ? 0xffff : kFlagDropped),
            "records: after an abort before the start, flags of job " + std::to_string(i) + " are " +
                std::to_string(word0(late.completions[i]) >> 16));

    // The same abort placed before the two beats: they flag job 2, whose start of job follows
    JobModel early_abort = before_start;
    early_abort.set_end_input(0, 0, 0);
    Expected first = early_abort.run();
    check(first.completions.size() == 5 && !(word0(first.completions[0]) & (kFlagDropped << 16)) &&
              word0(first.completions[2]) >> 16 == kFlagDropped && care0(first.completions[2]) == 0xffffffffu &&
              first.counters_min.drop == 3 && first.counters_max.drop == 3,
          "records: beats dropped after the abort of a job flag the next job of its input");

    // Unplaced, the two beats may fall on either side of the end, so both flags are open
    JobModel unplaced_end = records;
    unplaced_end.set_outcome(0, kStatusAborted);
    unplaced_end.set_stream_end(0, 0);
    Expected either = unplaced_end.run();
    check(either.completions.size() == 5 && !(care0(either.completions[0]) & (kFlagDropped << 16)) &&
              !(care0(either.completions[2]) & (kFlagDropped << 16)) && care0(either.completions[4]) == 0xffffffffu &&
              either.counters_min.drop == 3 && either.counters_max.drop == 3,
          "records: an abort placed only before the start of job leaves the record around it open");

    // Placed only between 0 and 2 beats, the two beats may fall on either side
    JobModel window = before_start;
    window.set_end_input(0, 0, 2);
    Expected ranged = window.run();
    check(ranged.completions.size() == 5 && !(care0(ranged.completions[0]) & (kFlagDropped << 16)) &&
              !(care0(ranged.completions[2]) & (kFlagDropped << 16)) && care0(ranged.completions[4]) == 0xffffffffu,
          "records: an end placed between two dropped beats leaves both flags open");
    window.set_end_input(0, 2, 4);
    Expected after_drops = window.run();
    for (size_t i = 0; i < after_drops.completions.size(); ++i)
      check(after_drops.completions[i].bytes == late.completions[i].bytes &&
                after_drops.completions[i].care == late.completions[i].care,
            "records: an end placed among discarded beats only is exact");

    // The same abort when the stream never comes gives every job the same outcome
    JobModel absent = before_start;
    absent.sant.erase(absent.sant.begin() + 2, absent.sant.begin() + 4);
    Expected passed = absent.run();
    check(passed.completions.size() == 5 && passed.counters_min.drop == 3 && passed.counters_max.drop == 3,
          "records: three dropped beats without the aborted job's stream");
    for (size_t i = 0; i < passed.completions.size(); ++i)
      check(passed.completions[i].bytes == late.completions[i].bytes,
            "records: the jobs behind an aborted job see the same whether its stream comes or not");

    // An abort after the first beat of job 0: the rest of its stream is discarded, and so is the
    // later start of job naming it
    JobModel cut_abort = records;
    cut_abort.set_outcome(0, kStatusAborted);
    cut_abort.set_stream_end(0, 1);
    Expected cut_off = cut_abort.run();
    check(cut_off.completions.size() == 5 && word0(cut_off.completions[0]) >> 16 == kFlagDropped &&
              cut_off.counters_min.drop == 3 && cut_off.counters_max.drop == 3,
          "records: the rest of a stream an abort cut is discarded without a count");
    for (size_t i = 1; i < cut_off.completions.size(); ++i)
      check(cut_off.completions[i].bytes == late.completions[i].bytes,
            "records: where the abort ended job 0 changes no other job");

    // An abort whose cut the test does not know: the later start of job naming the job may be
    // discarded or dropped, which opens DROPPED of job 4 only
    JobModel unplaced = records;
    unplaced.set_outcome(0, kStatusAborted);
    Expected open_abort = unplaced.run();
    check(open_abort.counters_min.drop == 3 && open_abort.counters_max.drop == 4 &&
              !(care0(open_abort.completions[4]) & (kFlagDropped << 16)),
          "records: an unplaced abort leaves the count of a later start of job naming the job open");
    for (size_t i = 1; i < 4; ++i)
      check(open_abort.completions[i].bytes == plain.completions[i].bytes && care0(open_abort.completions[i]) == 0xffffffffu,
            "records: an unplaced abort leaves jobs 1 to 3 exact");

    // Beats without a start of job behind an aborted job's whole stream widen the count only
    // when the test does not place the abort
    JobModel tail = records;
    tail.sant.insert(tail.sant.begin() + 4, make_beat(128, rng, 1000, true, 0));
    tail.set_outcome(0, kStatusAborted);
    Expected tail_open = tail.run();
    check(tail_open.counters_min.drop == 3 && tail_open.counters_max.drop == 5 &&
              !(care0(tail_open.completions[2]) & (kFlagDropped << 16)),
          "records: a beat behind an unplaced abort's stream leaves DROPPED of the next job open");
    tail.set_stream_end(0, 1);
    Expected tail_cut = tail.run();
    check(tail_cut.counters_min.drop == 3 && tail_cut.counters_max.drop == 3 &&
              !(word0(tail_cut.completions[2]) & (kFlagDropped << 16)) && (care0(tail_cut.completions[2]) & (kFlagDropped << 16)),
          "records: a beat behind a cut stream is discarded with it");

    // An abort that meets the watchdog timeout after the first beat ends the stream as a timeout
    JobModel met = records;
    met.set_outcome(0, kStatusAborted);
    met.set_stream_end(0, 1);
    met.set_timeout_stream(0);
    Expected as_timeout = met.run();
    check(as_timeout.completions.size() == 5 && (as_timeout.completions[0].bytes[1] & 0xf) == kStatusAborted &&
              as_timeout.counters_min.drop == 5 && as_timeout.counters_max.drop == 5 &&
              word0(as_timeout.completions[2]) >> 16 == kFlagDropped && word0(as_timeout.completions[4]) >> 16 == kFlagDropped,
          "records: an abort that meets a timeout drops and counts the rest of the stream");

    // A start of job that ends job 0 short waits while downlink job 1 takes its stream
    JobModel cut = records;
    cut.sant.clear();
    antenna(cut.sant, true, 1, 0);
    antenna(cut.sant, true, 1, 2);
    antenna(cut.sant, true, 1, 4);
    cut.slyr.clear();
    layer(cut.slyr, true, 1, 1);
    layer(cut.slyr, true, 1, 3);
    Expected shortened = cut.run();
    const uint16_t cut_flags[5] = {kFlagShort, 0, 0, 0, 0};
    check(shortened.completions.size() == 5, "records: five completions after a short stream");
    for (size_t i = 0; i < shortened.completions.size() && i < 5; ++i)
      check(word0(shortened.completions[i]) >> 16 == cut_flags[i],
            "records: after a short stream, flags of job " + std::to_string(i) + " are " +
                std::to_string(word0(shortened.completions[i]) >> 16));
  }

  // Wide integers to FP32, nearest even
  {
    const unsigned __int128 one = 1;
    check(fp_from_wide((one << 24) + 1) == 0x4b800000u, "cvt: 2^24 + 1 rounds to even");
    check(fp_from_wide((one << 24) + 3) == 0x4b800002u, "cvt: 2^24 + 3 rounds up");
    check(fp_from_wide((one << 77) + (one << 53)) == 0x66000000u, "cvt: tie at 2^77 rounds to even");
    check(fp_from_wide((one << 77) + (one << 53) + 1) == 0x66000001u, "cvt: above the tie at 2^77 rounds up");
    check(fp_from_wide((one << 81) - 1) == 0x68000000u, "cvt: 2^81 - 1 carries into the exponent");
    Random wide_rng(7);
    for (int i = 0; i < 100000; ++i) {
      uint64_t v = (static_cast<uint64_t>(wide_rng.next()) << 32 | wide_rng.next()) >> (i % 64);
      float ref = static_cast<float>(v);
      uint32_t ref_bits;
      std::memcpy(&ref_bits, &ref, sizeof ref_bits);
      check(fp_from_wide(v) == ref_bits, "cvt: 64-bit value " + std::to_string(v));
    }
  }

  for (const std::string &note : expected.notes) std::printf("note: %s\n", note.c_str());
  if (!g_first_failure.empty()) {
    std::printf("FAIL: %s\n", g_first_failure.c_str());
    return 1;
  }
  std::printf("job model: %zu layer beats, %zu antenna beats, %zu records, %zu completions\n", expected.mlyr.size(),
              expected.mant.size(), expected.records.size(), expected.completions.size());
  std::printf("TEST PASSED %s\n", name.c_str());
  return 0;
}
