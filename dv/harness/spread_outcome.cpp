// Downlink spread test of one block in the reference model, with the diagonal of any block
#include "spread_outcome.h"

#include "lm_model.h"

// The steps of lm_model_build up to the column tests, with lm_model_spread fed the other H
SpreadOutcome spread_outcome(const int16_t h[64][16][2], int m, int k, int algorithm, uint32_t noise_var,
                             uint32_t reg_term, const int16_t diagonal[64][16][2], int diagonal_s) {
  static uint32_t matrix[136][2], ginv[136][2];
  static int16_t hi[16][16][2], lo[16][16][2];
  static int64_t acc[2][16][32][2];
  static int16_t rows[16][64][2];
  int e[16], z[16], bits[16];
  int64_t gain[16];
  uint64_t signal[16][2], interference[16][2], power[16];
  uint32_t factor[16], value[16], spread[16];

  SpreadOutcome outcome;
  uint32_t dead = 0;
  int failed = 0;
  lm_model_gram(h, m, k, algorithm, noise_var, reg_term, 0, matrix, &outcome.s, &dead);
  lm_model_chol(matrix, k, dead, 0, ginv, &outcome.retries, &failed);
  lm_model_post(ginv, k, LM_DIR_DL, outcome.s, failed, 0, dead, hi, lo, e);
  uint32_t live = lm_model_live_mask(k, dead, failed, 0);
  lm_model_block_acc(hi, lo, h, m, k, LM_DIR_DL, acc);
  lm_model_rows(acc, m, k, live, rows, z);
  lm_model_sums(rows, h, m, k, LM_DIR_DL, live, gain, signal, interference, power);

  uint32_t unpowered = 0;
  lm_model_factors(gain, signal, interference, power, k, LM_DIR_DL, noise_var, live, z, e, outcome.s, factor, value,
                   &outcome.weak, &unpowered);
  lm_model_column_bits(acc, m, k, live, bits);
  lm_model_spread(ginv, diagonal, m, k, diagonal_s < 0 ? outcome.s : diagonal_s, live, spread);
  lm_model_column_tests(bits, spread, ginv, k, live, unpowered, factor, value, &outcome.weak);
  return outcome;
}
