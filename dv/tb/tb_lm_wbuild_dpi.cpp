// DPI glue between tb_lm_wbuild and the reference model
#include <stdint.h>

#include "lm_model.h"
#include "lm_model_util.h"

extern "C" {

// One block from H: Gram, decomposition, post-processing and build
void tb_wb_model_block(const short *h, int m, int k, int dir, int alg, unsigned noise_var,
                       unsigned reg_term, int poison, unsigned *ginv, int *s, unsigned *dead_mask,
                       int *retries, int *failed, short *hi, short *lo, int *e, unsigned *value,
                       unsigned *weak_mask, unsigned *unpowered_mask, short *words, unsigned char *shift,
                       signed char *base_exp, unsigned *gain) {
  const auto *h3 = reinterpret_cast<const int16_t(*)[16][2]>(h);
  uint32_t a[136][2];
  uint32_t dead = 0;
  lm_model_gram(h3, m, k, alg, noise_var, reg_term, poison, a, s, &dead);
  lm_model_chol(a, k, dead, poison, reinterpret_cast<uint32_t(*)[2]>(ginv), retries, failed);
  *dead_mask = dead;
  lm_model_post(reinterpret_cast<const uint32_t(*)[2]>(ginv), k, dir, *s, *failed, poison, dead,
                reinterpret_cast<int16_t(*)[16][2]>(hi), reinterpret_cast<int16_t(*)[16][2]>(lo), e);
  uint32_t live = lm_model_live_mask(k, dead, *failed, poison);
  uint32_t weak = 0;
  uint32_t unpowered = 0;
  uint16_t layer_gain[16];
  lm_model_build(reinterpret_cast<const uint32_t(*)[2]>(ginv), reinterpret_cast<const int16_t(*)[16][2]>(hi),
                 reinterpret_cast<const int16_t(*)[16][2]>(lo), h3, m, k, dir, e, *s, noise_var, live,
                 reinterpret_cast<int16_t(*)[32][2]>(words), shift,
                 reinterpret_cast<int8_t *>(base_exp), value, &weak, &unpowered, layer_gain);
  for (int layer = 0; layer < 16; ++layer) gain[layer] = layer_gain[layer];
  *weak_mask = weak;
  *unpowered_mask = unpowered;
}

// N_j of every layer below K as lm_gram sends it: the unloaded diagonal in FP32, scaled by 2^-s
void tb_wb_model_norm(const short *h, int m, int k, int s, unsigned *norm) {
  const auto *h3 = reinterpret_cast<const int16_t(*)[16][2]>(h);
  for (int j = 0; j < 16; ++j) {
    norm[j] = 0;
    if (j >= k) continue;
    uint64_t diag = 0;
    for (int ant = 0; ant < m; ++ant) {
      int64_t re = h3[ant][j][0], im = h3[ant][j][1];
      diag += static_cast<uint64_t>(re * re + im * im);
    }
    norm[j] = lm::fp_scale_exact(lm::fp_from_wide(diag), -s);
  }
}

// Column weights w_j = N_j rsqrt(N_j) of the spread test, 0 where the layer is not live
void tb_wb_model_weights(const short *h, int m, int k, int s, unsigned live_mask, unsigned *weight) {
  unsigned norm[16];
  tb_wb_model_norm(h, m, k, s, norm);
  for (int j = 0; j < 16; ++j) {
    weight[j] = (live_mask >> j) & 1u ? lm::fp_mul(norm[j], lm_rsqrt(norm[j])) : 0;
  }
}

// The same block's filter rows t[layer][antenna], their shifts Z_k and the factors f_k
void tb_wb_model_rows(const short *h, int m, int k, int dir, int alg, unsigned noise_var, unsigned reg_term,
                      int poison, short *rows, int *z, unsigned *factor) {
  const auto *h3 = reinterpret_cast<const int16_t(*)[16][2]>(h);
  uint32_t a[136][2];
  uint32_t ginv[136][2];
  uint32_t dead = 0;
  int s = 0, retries = 0, failed = 0;
  lm_model_gram(h3, m, k, alg, noise_var, reg_term, poison, a, &s, &dead);
  lm_model_chol(a, k, dead, poison, ginv, &retries, &failed);

  int16_t hi[16][16][2];
  int16_t lo[16][16][2];
  int e[16];
  lm_model_post(ginv, k, dir, s, failed, poison, dead, hi, lo, e);
  uint32_t live = lm_model_live_mask(k, dead, failed, poison);

  int64_t acc[2][16][32][2];
  lm_model_block_acc(hi, lo, h3, m, k, dir, acc);
  auto *t = reinterpret_cast<int16_t(*)[64][2]>(rows);
  lm_model_rows(acc, m, k, live, t, z);

  int64_t diag[16];
  uint64_t signal[16][2];
  uint64_t interference[16][2];
  uint64_t power[16];
  uint32_t value[16];
  uint32_t weak = 0;
  uint32_t unpowered = 0;
  lm_model_sums(t, h3, m, k, dir, live, diag, signal, interference, power);
  lm_model_factors(diag, signal, interference, power, k, dir, noise_var, live, z, e, s, factor, value, &weak,
                   &unpowered);
  if (dir == LM_DIR_DL) {
    int bits[16];
    uint32_t spread[16];
    lm_model_column_bits(acc, m, k, live, bits);
    lm_model_spread(ginv, h3, m, k, s, live, spread);
    lm_model_column_tests(bits, spread, ginv, k, live, unpowered, factor, value, &weak);
  }
}

// Which live downlink layers of the block fail the built-column test and which the spread test
void tb_wb_model_tests(const short *h, int m, int k, int alg, unsigned noise_var, unsigned reg_term,
                       unsigned *bits_mask, unsigned *spread_mask) {
  const auto *h3 = reinterpret_cast<const int16_t(*)[16][2]>(h);
  uint32_t a[136][2];
  uint32_t ginv[136][2];
  uint32_t dead = 0;
  int s = 0, retries = 0, failed = 0;
  lm_model_gram(h3, m, k, alg, noise_var, reg_term, 0, a, &s, &dead);
  lm_model_chol(a, k, dead, 0, ginv, &retries, &failed);

  int16_t hi[16][16][2];
  int16_t lo[16][16][2];
  int e[16];
  lm_model_post(ginv, k, LM_DIR_DL, s, failed, 0, dead, hi, lo, e);
  uint32_t live = lm_model_live_mask(k, dead, failed, 0);

  int64_t acc[2][16][32][2];
  int16_t t[16][64][2];
  int z[16];
  lm_model_block_acc(hi, lo, h3, m, k, LM_DIR_DL, acc);
  lm_model_rows(acc, m, k, live, t, z);

  int64_t diag[16];
  uint64_t signal[16][2];
  uint64_t interference[16][2];
  uint64_t power[16];
  uint32_t factor[16];
  uint32_t value[16];
  uint32_t weak = 0;
  uint32_t unpowered = 0;
  lm_model_sums(t, h3, m, k, LM_DIR_DL, live, diag, signal, interference, power);
  lm_model_factors(diag, signal, interference, power, k, LM_DIR_DL, noise_var, live, z, e, s, factor, value,
                   &weak, &unpowered);

  int bits[16];
  uint32_t spread[16];
  lm_model_column_bits(acc, m, k, live, bits);
  lm_model_spread(ginv, h3, m, k, s, live, spread);
  int no_bits[16];
  uint32_t no_spread[16];
  for (int layer = 0; layer < 16; ++layer) {
    no_bits[layer] = 64;
    no_spread[layer] = 0;
  }
  uint32_t factor_copy[16];
  uint32_t value_copy[16];
  uint32_t only_bits = 0;
  uint32_t only_spread = 0;
  for (int layer = 0; layer < 16; ++layer) {
    factor_copy[layer] = factor[layer];
    value_copy[layer] = value[layer];
  }
  lm_model_column_tests(bits, no_spread, ginv, k, live, unpowered, factor_copy, value_copy, &only_bits);
  lm_model_column_tests(no_bits, spread, ginv, k, live, unpowered, factor, value, &only_spread);
  *bits_mask = only_bits;
  *spread_mask = only_spread;
}

}
