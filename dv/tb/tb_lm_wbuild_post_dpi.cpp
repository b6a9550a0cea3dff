// Reference glue of tb_lm_wbuild_post: G^-1 and the build operands of one block from H
#include <stdint.h>

#include "lm_model.h"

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

}
