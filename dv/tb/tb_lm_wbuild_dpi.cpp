// DPI glue between tb_lm_wbuild and the reference model
#include <stdint.h>

#include "lm_model.h"

extern "C" {

// One block from H: Gram, decomposition, post-processing and build
void tb_wb_model_block(const short *h, int m, int k, int dir, int alg, unsigned noise_var,
                       unsigned reg_term, int poison, unsigned *ginv, int *s, unsigned *dead_mask,
                       int *retries, int *failed, short *hi, short *lo, int *e, unsigned *value,
                       unsigned *weak_mask, short *words, unsigned char *shift,
                       signed char *base_exp) {
  const auto *h3 = reinterpret_cast<const int16_t(*)[16][2]>(h);
  uint32_t a[136][2];
  uint32_t dead = 0;
  lm_model_gram(h3, m, k, alg, noise_var, reg_term, poison, a, s, &dead);
  lm_model_chol(a, k, dead, poison, reinterpret_cast<uint32_t(*)[2]>(ginv), retries, failed);
  *dead_mask = dead;
  uint32_t weak = 0;
  lm_model_post(reinterpret_cast<const uint32_t(*)[2]>(ginv), k, dir, alg, noise_var, reg_term, *s,
                *retries, *failed, poison, dead, reinterpret_cast<int16_t(*)[16][2]>(hi),
                reinterpret_cast<int16_t(*)[16][2]>(lo), e, value, &weak);
  *weak_mask = weak;
  lm_model_build(reinterpret_cast<const int16_t(*)[16][2]>(hi),
                 reinterpret_cast<const int16_t(*)[16][2]>(lo), h3, m, k, dir, e, *s,
                 reinterpret_cast<int16_t(*)[32][2]>(words), shift,
                 reinterpret_cast<int8_t *>(base_exp));
}

}
