// DPI glue between tb_lm_wbuild_gain and the reference model's store
#include <stdint.h>

#include "lm_model.h"

extern "C" {

// Sideband gains and exponents of 16 uplink layers with zero rows
void tb_wbg_model(const unsigned *factor, unsigned *gain, int *base_exp) {
  static const int16_t rows[16][64][2] = {};
  uint32_t factors[16];
  int16_t words[32][32][2];
  uint8_t shift[64];
  int8_t exps[16];
  uint16_t gains[16];
  for (int layer = 0; layer < 16; ++layer) factors[layer] = factor[layer];
  lm_model_store(rows, factors, 64, 16, LM_DIR_UL, words, shift, exps, gains);
  for (int layer = 0; layer < 16; ++layer) {
    gain[layer] = gains[layer];
    base_exp[layer] = exps[layer];
  }
}

}
