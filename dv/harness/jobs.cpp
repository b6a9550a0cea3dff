// Job descriptors, channel estimates and input streams
#include "jobs.h"

#include <algorithm>
#include <cmath>
#include <cstring>

#include "lm_regs.h"

std::string JobConfig::text() const {
  static const char *algorithms[] = {"MMSE", "ZF", "RZF", "alg3"};
  char buffer[160];
  std::snprintf(buffer, sizeof buffer, "%s %s M %d K %d nb %d nsc %d nsym %d nt %d nv %u reg %u shift %d",
                direction == DIR_UPLINK ? "UL" : "DL", algorithms[algorithm & 3], m, k, nb, nsc, nsym, nt, noise_var,
                reg_term, out_shift);
  return buffer;
}

// Descriptor

Descriptor encode_descriptor(const JobConfig &config) {
  Descriptor words{};
  words[0] = LM_DESC_CFG(config.direction, config.algorithm, config.m, config.k, config.nb);
  words[1] = LM_DESC_SHAPE(config.nsc, config.nsym, config.nt);
  words[2] = config.noise_var;
  words[3] = config.reg_term;
  words[4] = static_cast<uint8_t>(config.out_shift);
  words[6] = static_cast<uint32_t>(config.h_base);
  words[7] = static_cast<uint32_t>(config.h_base >> 32) & 0xff;
  words[8] = config.h_stride & 0xffffff;
  words[10] = static_cast<uint32_t>(config.record_base);
  words[11] = static_cast<uint32_t>(config.record_base >> 32) & 0xff;
  words[12] = config.cookie;
  return words;
}

JobConfig decode_descriptor(const Descriptor &words) {
  JobConfig config;
  config.direction = words[0] & 1;
  config.algorithm = (words[0] >> 1) & 3;
  config.m = (words[0] >> 8) & 0x7f;
  config.k = (words[0] >> 16) & 0x1f;
  config.nb = (words[0] >> 24) & 0x1f;
  config.nsc = words[1] & 0xfff;
  config.nsym = (words[1] >> 16) & 0xf;
  config.nt = (words[1] >> 24) & 0xf;
  config.noise_var = words[2];
  config.reg_term = words[3];
  config.out_shift = static_cast<int8_t>(words[4] & 0xff);
  config.h_base = words[6] | (static_cast<uint64_t>(words[7] & 0xff) << 32);
  config.h_stride = words[8] & 0xffffff;
  config.record_base = words[10] | (static_cast<uint64_t>(words[11] & 0xff) << 32);
  config.cookie = words[12];
  return config;
}

bool descriptor_malformed(const Descriptor &words) {
  JobConfig config = decode_descriptor(words);
  if (config.algorithm == 3) return true;
  if (config.m < 8 || config.m > 64 || config.m % 8) return true;
  if (config.k < 1 || config.k > 16 || config.k > config.m) return true;
  if (config.nb < 1 || config.nb > 16) return true;
  if (config.nt < 1 || config.nt > 14) return true;
  if (config.nsym < 1 || config.nsym > 14) return true;
  if (config.nsc == 0) return true;
  if (config.nfb() > 207) return true;
  if (config.h_base % 32) return true;
  if (config.h_stride % 32 || config.h_stride < config.block_bytes()) return true;
  if (config.record_base % 128) return true;
  return false;
}

// Memory layout: layer j holds M/8 beats, antenna 8b + n in lane n of beat b

uint64_t block_address(const JobConfig &config, int t, int f) {
  return config.h_base + static_cast<uint64_t>(t * config.nfb() + f) * config.h_stride;
}

void write_channel(AxiMemory &memory, Bench &bench, const JobConfig &config, const std::vector<ChannelBlock> &channel) {
  for (int t = 0; t < config.ntb(); ++t) {
    for (int f = 0; f < config.nfb(); ++f) {
      const ChannelBlock &block = channel[static_cast<size_t>(t * config.nfb() + f)];
      std::vector<uint32_t> words(config.h_stride / 4);
      for (uint32_t &word : words) word = static_cast<uint32_t>(bench.rng()());
      for (int j = 0; j < config.k; ++j)
        for (int a = 0; a < config.m; ++a)
          words[static_cast<size_t>(j * config.m + a)] = lane(block.h[a][j][0], block.h[a][j][1]);
      memory.write(block_address(config, t, f), words.data(), words.size() * 4);
    }
  }
}

// Generation

namespace {

int16_t clamp16(double value) {
  long rounded = std::lround(value);
  if (rounded > 32766) rounded = 32766;
  if (rounded < -32767) rounded = -32767;
  return static_cast<int16_t>(rounded);
}

double gaussian(Bench &bench) { return std::normal_distribution<double>(0.0, 1.0)(bench.rng()); }

uint32_t random_lane(Bench &bench) { return static_cast<uint32_t>(bench.rng()()); }

}  // namespace

std::vector<ChannelBlock> make_channel(Bench &bench, const JobConfig &config, const ChannelOptions &options) {
  std::vector<ChannelBlock> channel(static_cast<size_t>(config.blocks()));
  for (size_t b = 0; b < channel.size(); ++b) {
    ChannelBlock &block = channel[b];
    std::memset(&block, 0, sizeof block);
    for (int j = 0; j < config.k; ++j) {
      double gain = static_cast<size_t>(j) < options.layer_gain.size() ? options.layer_gain[static_cast<size_t>(j)] : 1.0;
      double scale = options.amplitude * gain;
      for (int a = 0; a < config.m; ++a) {
        block.h[a][j][0] = clamp16(scale * (2.0 * std::uniform_real_distribution<double>(0, 1)(bench.rng()) - 1.0));
        block.h[a][j][1] = clamp16(scale * (2.0 * std::uniform_real_distribution<double>(0, 1)(bench.rng()) - 1.0));
      }
    }
  }
  return channel;
}

std::vector<Symbol> make_symbols(Bench &bench, const JobConfig &config, const std::vector<ChannelBlock> &channel,
                                 const StreamOptions &options) {
  int lanes = config.direction == DIR_UPLINK ? kAntennaLanes * config.beats_per_re() : kLayerLanes;
  int used = config.direction == DIR_UPLINK ? config.m : config.k;
  std::vector<Symbol> symbols(static_cast<size_t>(config.nsym));

  for (int sym = 0; sym < config.nsym; ++sym) {
    Symbol &symbol = symbols[static_cast<size_t>(sym)];
    symbol.resize(static_cast<size_t>(config.nsc));
    for (int sc = 0; sc < config.nsc; ++sc) {
      ReLanes &re = symbol[static_cast<size_t>(sc)];
      re.assign(static_cast<size_t>(lanes), 0);
      if (options.padding)
        for (int n = used; n < lanes; ++n) re[static_cast<size_t>(n)] = random_lane(bench);

      // Layer symbols, QPSK
      double s[16][2];
      for (int j = 0; j < 16; ++j)
        for (int part = 0; part < 2; ++part) s[j][part] = (bench.rng()() & 1) ? options.symbol_amplitude : -options.symbol_amplitude;

      if (config.direction == DIR_DOWNLINK) {
        for (int j = 0; j < config.k; ++j) re[static_cast<size_t>(j)] = lane(clamp16(s[j][0]), clamp16(s[j][1]));
        continue;
      }

      // Uplink: x = H s + n, or a column of H on a probe RE
      const ChannelBlock &block = channel[static_cast<size_t>(block_of(config, sym, sc))];
      int first_sym = (sym / config.nt) * config.nt;
      int first_sc = (sc / config.nb) * config.nb;
      int width = std::min(config.nb, config.nsc - first_sc);
      int probe = (sym - first_sym) * width + (sc - first_sc);
      bool is_probe = options.zf_probes && probe < config.k;
      for (int a = 0; a < config.m; ++a) {
        double x[2] = {0.0, 0.0};
        if (is_probe) {
          x[0] = block.h[a][probe][0];
          x[1] = block.h[a][probe][1];
        } else {
          for (int j = 0; j < config.k; ++j) {
            double hr = block.h[a][j][0], hi = block.h[a][j][1];
            x[0] += hr * s[j][0] - hi * s[j][1];
            x[1] += hr * s[j][1] + hi * s[j][0];
          }
          x[0] += options.noise * gaussian(bench);
          x[1] += options.noise * gaussian(bench);
        }
        re[static_cast<size_t>(a)] = lane(clamp16(x[0]), clamp16(x[1]));
      }
    }
  }
  return symbols;
}

std::vector<Beat> frame_stream(const JobConfig &config, int job_number, const std::vector<Symbol> &symbols) {
  std::vector<Beat> beats;
  int per_re = config.beats_per_re();
  int width = config.direction == DIR_UPLINK ? kAntennaLanes : kLayerLanes;
  for (size_t sym = 0; sym < symbols.size(); ++sym) {
    const Symbol &symbol = symbols[sym];
    for (size_t re = 0; re < symbol.size(); ++re) {
      for (int b = 0; b < per_re; ++b) {
        Beat beat;
        beat.lanes.assign(symbol[re].begin() + b * width, symbol[re].begin() + (b + 1) * width);
        beat.last = re + 1 == symbol.size() && b + 1 == per_re;
        beat.user = user_word(beats.empty() ? kUserStart : 0, job_number);
        beats.push_back(std::move(beat));
      }
    }
  }
  return beats;
}

StreamSegment stream_segment(const Job &job) {
  StreamSegment segment;
  segment.port = job.config.direction == DIR_UPLINK ? PORT_ANTENNA : PORT_LAYER;
  segment.beats = frame_stream(job.config, job.job_number(), job.symbols);
  segment.beats_per_re = job.config.beats_per_re();
  segment.label = job.label;
  return segment;
}

// Dependent layers

void make_dependent(Bench &bench, Job &job, int source, int copy, int divisor, int noise) {
  JobConfig &config = job.config;
  int grid = std::max(16, divisor);
  int reach = 32767 / grid;
  double largest = 0.0;
  for (ChannelBlock &block : job.channel) {
    for (int a = 0; a < config.m; ++a) {
      for (int part = 0; part < 2; ++part) {
        int base = grid * bench.uniform(-reach, reach);
        block.h[a][source][part] = static_cast<int16_t>(base);
        block.h[a][copy][part] = static_cast<int16_t>(base / divisor + bench.uniform(-noise, noise));
      }
    }
    for (int j = 0; j < config.k; ++j) {
      double power = 0.0;
      for (int a = 0; a < config.m; ++a)
        for (int part = 0; part < 2; ++part) power += static_cast<double>(block.h[a][j][part]) * block.h[a][j][part];
      largest = std::max(largest, power);
    }
  }

  if (config.algorithm == ALG_RZF) {
    config.reg_term = static_cast<uint32_t>(std::max(1.0, std::round(std::ldexp(largest, -32))));
    job.descriptor = encode_descriptor(config);
    job.label = config.text();
  }
}

// Eigenvalues of the Hermitian Gram by cyclic Jacobi on its real 2K x 2K form
double condition_number(const int16_t h[64][16][2], int m, int k) {
  int n = 2 * k;
  std::vector<double> a(static_cast<size_t>(n * n), 0.0);
  auto at = [&](int row, int col) -> double & { return a[static_cast<size_t>(row * n + col)]; };
  for (int r = 0; r < k; ++r) {
    for (int c = 0; c < k; ++c) {
      double re = 0.0, im = 0.0;
      for (int ant = 0; ant < m; ++ant) {
        double ar = h[ant][r][0], ai = h[ant][r][1], br = h[ant][c][0], bi = h[ant][c][1];
        re += ar * br + ai * bi;
        im += ar * bi - ai * br;
      }
      at(r, c) = re;
      at(r + k, c + k) = re;
      at(r, c + k) = -im;
      at(r + k, c) = im;
    }
  }
  for (int sweep = 0; sweep < 60; ++sweep) {
    double off = 0.0, diagonal = 0.0;
    for (int p = 0; p < n; ++p) {
      diagonal += at(p, p) * at(p, p);
      for (int q = p + 1; q < n; ++q) off += at(p, q) * at(p, q);
    }
    if (off <= 1e-24 * diagonal) break;
    for (int p = 0; p < n; ++p) {
      for (int q = p + 1; q < n; ++q) {
        if (at(p, q) == 0.0) continue;
        double theta = (at(q, q) - at(p, p)) / (2.0 * at(p, q));
        double t = (theta >= 0 ? 1.0 : -1.0) / (std::fabs(theta) + std::sqrt(theta * theta + 1.0));
        double c = 1.0 / std::sqrt(t * t + 1.0), s = t * c;
        for (int i = 0; i < n; ++i) {
          double x = at(i, p), y = at(i, q);
          at(i, p) = c * x - s * y;
          at(i, q) = s * x + c * y;
        }
        for (int i = 0; i < n; ++i) {
          double x = at(p, i), y = at(q, i);
          at(p, i) = c * x - s * y;
          at(q, i) = s * x + c * y;
        }
      }
    }
  }
  double low = at(0, 0), high = at(0, 0);
  for (int i = 1; i < n; ++i) {
    low = std::min(low, at(i, i));
    high = std::max(high, at(i, i));
  }
  return low > 0.0 ? high / low : INFINITY;
}
