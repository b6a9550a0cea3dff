// Reference glue of tb_lm_wbuild_post: G^-1 and the build operands of one block from H
#include <stdint.h>

#include "lm_model.h"
#include "lm_model_util.h"

extern "C" {

void tb_wbp_block(const short *h, int m, int k, int dir, int alg, unsigned noise_var,
                  unsigned reg_term, int poison, unsigned *ginv, int *s, unsigned *dead_mask,
                  int *retries, int *failed, short *hi, short *lo, int *e) {
  const auto *h3 = reinterpret_cast<const int16_t(*)[16][2]>(h);
  uint32_t a[136][2];
  uint32_t dead = 0;
  lm_model_gram(h3, m, k, alg, noise_var, reg_term, poison, a, s, &dead);
  lm_model_chol(a, k, dead, poison, reinterpret_cast<uint32_t(*)[2]>(ginv), retries, failed);
  *dead_mask = dead;
  lm_model_post(reinterpret_cast<const uint32_t(*)[2]>(ginv), k, dir, *s, *failed, poison, dead,
                reinterpret_cast<int16_t(*)[16][2]>(hi), reinterpret_cast<int16_t(*)[16][2]>(lo), e);
}

// Column weights w_j of the spread test and the squared spreads S_k^2 of one block
void tb_wbp_spread(const short *h, int m, int k, int s, unsigned live, const unsigned *ginv, unsigned *w,
                   unsigned *spread_sq) {
  const auto *h3 = reinterpret_cast<const int16_t(*)[16][2]>(h);
  for (int j = 0; j < 16; ++j) {
    w[j] = 0;
    if (j >= k || !((live >> j) & 1u)) continue;
    int64_t diag = 0;
    for (int ant = 0; ant < m; ++ant) {
      diag += int64_t(h3[ant][j][0]) * h3[ant][j][0] + int64_t(h3[ant][j][1]) * h3[ant][j][1];
    }
    uint32_t normalized = lm::fp_scale_exact(lm::fp_from_wide(static_cast<uint64_t>(diag)), -s);
    w[j] = lm::fp_mul(normalized, lm_rsqrt(normalized));
  }
  uint32_t spread[16];
  lm_model_spread(reinterpret_cast<const uint32_t(*)[2]>(ginv), h3, m, k, s, live, spread);
  for (int layer = 0; layer < 16; ++layer) spread_sq[layer] = lm::fp_mul(spread[layer], spread[layer]);
}

}
