// Reference of lm_wbuild_factor, one layer per call
#include <stdint.h>

#include "lm_model.h"

namespace {

const uint32_t kFpNegZero = 0x80000000u;
const uint32_t kFpInf = 0x7f800000u;

typedef unsigned __int128 u128;

// Nearest even, exact below 2^24; inputs stay far below 2^128
uint32_t cvt(u128 x) {
  if (x == 0) return 0;
  int bits = 0;
  for (u128 v = x; v != 0; v >>= 1) bits++;
  int e = bits - 1;
  uint64_t m;
  if (bits <= 24) {
    m = static_cast<uint64_t>(x) << (24 - bits);
  } else {
    int shift = bits - 24;
    u128 rest = x & ((static_cast<u128>(1) << shift) - 1);
    u128 half = static_cast<u128>(1) << (shift - 1);
    m = static_cast<uint64_t>(x >> shift);
    if (rest > half || (rest == half && (m & 1))) m++;
    if (m == (1u << 24)) {
      m >>= 1;
      e++;
    }
  }
  return static_cast<uint32_t>(e + 127) << 23 | static_cast<uint32_t>(m & 0x7fffff);
}

bool positive(uint32_t x) {
  uint32_t exp = (x >> 23) & 0xff;
  bool nan = exp == 0xff && (x & 0x7fffff) != 0;
  return (x >> 31) == 0 && exp != 0 && !nan;
}

// Exact scaling by 2^shift, +0 below 2^-126 and +inf from 2^128
uint32_t scale_pow2(uint32_t x, int shift) {
  int exp = static_cast<int>((x >> 23) & 0xff);
  if (exp == 0) return 0;
  int biased = exp + shift;
  if (biased <= 0) return 0;
  if (biased >= 255) return kFpInf;
  return static_cast<uint32_t>(biased) << 23 | (x & 0x7fffff);
}

}  // namespace

extern "C" {

void tb_wbf_reference(int dir, int live, unsigned noise_var, int value_exp, long long diag_re,
                      long long diag_im, unsigned long long intf_lo,
                      unsigned long long intf_hi, unsigned long long pow, int *mant, int *exp,
                      int *weak, unsigned *value) {
  *mant = 0;
  *exp = 0;
  *weak = 0;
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
    factor = lm_recip(cvt(static_cast<u128>(diag_re)));
    uint32_t den = lm_fma(cvt(noise_var), cvt(pow), cvt(intf));
    *value = positive(den) ? lm_fma(cvt(signal), lm_recip(den), kFpNegZero) : kFpInf;
  } else {
    if (pow == 0) {
      *weak = 1;
      return;
    }
    uint32_t power = cvt(pow);
    factor = lm_rsqrt(power);
    *value = scale_pow2(power, value_exp);
  }

  int factor_exp = static_cast<int>((factor >> 23) & 0xff);
  if (factor_exp != 0) {
    *mant = static_cast<int>((factor & 0x7fffff) | 0x800000);
    *exp = factor_exp - 127;
  }
}

}
