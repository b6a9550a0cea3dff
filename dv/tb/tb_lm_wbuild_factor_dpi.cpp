// Reference of lm_wbuild_factor, one layer per call
#include <stdint.h>

#include "lm_model.h"
#include "lm_model_util.h"

namespace {

const uint32_t kFpNegZero = 0x80000000u;
const uint32_t kFpInf = 0x7f800000u;
const uint32_t kSpreadMax = 0x51800000u;

typedef unsigned __int128 u128;

}  // namespace

extern "C" {

// Right-hand side of the spread test, mul(mul(g_k, value_k), 2^36)
unsigned tb_wbf_spread_limit(unsigned long long pow, int value_exp, unsigned gdiag) {
  uint32_t power = lm::fp_from_wide(pow);
  uint32_t value = lm::fp_scale_exact(power, value_exp);
  return lm_fma(lm_fma(gdiag, value, kFpNegZero), kSpreadMax, kFpNegZero);
}

void tb_wbf_reference(int dir, int live, unsigned noise_var, int value_exp, long long diag_re,
                      long long diag_im, unsigned long long intf_lo,
                      unsigned long long intf_hi, unsigned long long pow, int faint, unsigned spread,
                      unsigned gdiag, int *mant, int *exp, int *weak, int *dead, unsigned *value) {
  *mant = 0;
  *exp = 0;
  *weak = 0;
  *dead = 0;
  *value = 0;
  if (!live) return;

  uint32_t factor;
  if (dir == LM_DIR_UL) {
    long long im_mag = diag_im < 0 ? -diag_im : diag_im;
    if (diag_re <= 0 || diag_re <= 4 * im_mag) {
      *weak = 1;
      return;
    }
    u128 re = static_cast<u128>(diag_re < 0 ? -diag_re : diag_re);
    u128 im = static_cast<u128>(diag_im < 0 ? -diag_im : diag_im);
    u128 signal = re * re + im * im;
    u128 intf = static_cast<u128>(intf_hi) << 64 | intf_lo;
    factor = lm_recip(lm::fp_from_wide(static_cast<u128>(diag_re)));
    uint32_t den = lm_fma(lm::fp_from_wide(noise_var), lm::fp_from_wide(pow), lm::fp_from_wide(intf));
    *value = lm::fp_value(den) > 0.0 ? lm_fma(lm::fp_from_wide(signal), lm_recip(den), kFpNegZero) : kFpInf;
  } else {
    if (pow == 0) {
      *dead = 1;
      return;
    }
    uint32_t power = lm::fp_from_wide(pow);
    factor = lm_rsqrt(power);
    *value = lm::fp_scale_exact(power, value_exp);
    if (faint || lm::fp_value(spread) > lm::fp_value(tb_wbf_spread_limit(pow, value_exp, gdiag))) {
      *weak = 1;
      *value = 0;
      return;
    }
  }

  int factor_exp = static_cast<int>((factor >> 23) & 0xff);
  if (factor_exp != 0) {
    *mant = static_cast<int>((factor & 0x7fffff) | 0x800000);
    *exp = factor_exp - 127;
  }
}

}
