// Job descriptors, channel estimates and input streams
#ifndef LM_JOBS_H
#define LM_JOBS_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "axi_memory.h"
#include "bench.h"
#include "streams.h"

enum Direction { DIR_UPLINK = 0, DIR_DOWNLINK = 1 };
enum Algorithm { ALG_MMSE = 0, ALG_ZF = 1, ALG_RZF = 2 };

struct JobConfig {
  int direction = DIR_UPLINK;
  int algorithm = ALG_MMSE;
  int m = 8;
  int k = 2;
  int nb = 4;
  int nsc = 8;
  int nsym = 2;
  int nt = 2;
  uint32_t noise_var = 0;
  uint32_t reg_term = 0;
  int out_shift = 0;
  uint64_t h_base = 0;
  uint32_t h_stride = 0;
  uint64_t record_base = 0;
  uint32_t cookie = 0;

  int nfb() const { return (nsc + nb - 1) / nb; }
  int ntb() const { return (nsym + nt - 1) / nt; }
  int blocks() const { return nfb() * ntb(); }
  int beats_per_re() const { return direction == DIR_UPLINK ? (m + 31) / 32 : 1; }
  int out_beats_per_re() const { return direction == DIR_UPLINK ? 1 : (m + 31) / 32; }
  uint32_t block_bytes() const { return 4u * static_cast<uint32_t>(k * m); }
  std::string text() const;
};

using Descriptor = std::array<uint32_t, 16>;

Descriptor encode_descriptor(const JobConfig &config);
JobConfig decode_descriptor(const Descriptor &words);
bool descriptor_malformed(const Descriptor &words);

// H of one coherence block, h[antenna][layer][re, im]
struct ChannelBlock {
  int16_t h[64][16][2];
};

// Input of one RE: every lane that goes on the wire, padding lanes included
using ReLanes = std::vector<uint32_t>;
using Symbol = std::vector<ReLanes>;

struct ChannelOptions {
  double amplitude = 1024.0;
  std::vector<double> layer_gain;  // per layer, default 1
};

struct StreamOptions {
  double noise = 24.0;          // per component, uplink
  double symbol_amplitude = 1;  // QPSK per component: uplink 1, downlink scaled
  bool padding = true;          // random lanes at or beyond M or K
  bool zf_probes = false;       // first REs of each block carry columns of H
};

struct Job {
  JobConfig config;
  Descriptor descriptor{};
  std::vector<ChannelBlock> channel;
  std::vector<Symbol> symbols;
  int ring_index = -1;
  bool zf_probes = false;
  std::string label;

  int job_number() const { return ring_index & 0xff; }
};

// Layout in memory

void write_channel(AxiMemory &memory, Bench &bench, const JobConfig &config, const std::vector<ChannelBlock> &channel);
uint64_t block_address(const JobConfig &config, int t, int f);

// Generation

std::vector<ChannelBlock> make_channel(Bench &bench, const JobConfig &config, const ChannelOptions &options = {});
std::vector<Symbol> make_symbols(Bench &bench, const JobConfig &config, const std::vector<ChannelBlock> &channel,
                                 const StreamOptions &options = {});
std::vector<Beat> frame_stream(const JobConfig &config, int job_number, const std::vector<Symbol> &symbols);
StreamSegment stream_segment(const Job &job);

// Layer copy of every block becomes layer source over divisor, plus integer noise of at most noise
// per component, with the source redrawn on a grid of the divisor (at least 16) so that the
// divisor divides it exactly. An RZF job gets a regularization of 2^-32 of the largest Gram
// diagonal, so that it retries like ZF. The caller remakes the symbols.
void make_dependent(Bench &bench, Job &job, int source, int copy, int divisor, int noise);

// Condition number of the Gram of an M x K channel, in double
double condition_number(const int16_t h[64][16][2], int m, int k);

// Block (t, f) of subcarrier sc in symbol sym
inline int block_of(const JobConfig &config, int symbol, int subcarrier) {
  return (symbol / config.nt) * config.nfb() + subcarrier / config.nb;
}

#endif
