// Reference model of Lalitpur-MIMO, unit-level routines
#include "lm_model.h"

#include <cfenv>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <initializer_list>

#if defined(__SSE__)
#include <xmmintrin.h>
#endif

#include "lm_model_util.h"

namespace lm {

// Integer helpers

int64_t rhu(int64_t x, int d) {
  if (d <= 0) return x;
  if (d > 63) d = 63;
  __int128 wide = static_cast<__int128>(x) + (static_cast<__int128>(1) << (d - 1));
  return static_cast<int64_t>(wide >> d);
}

int64_t sat16(int64_t x) {
  if (x > 32767) return 32767;
  if (x < -32768) return -32768;
  return x;
}

int bitlen(uint64_t x) {
  int n = 0;
  while (x) {
    ++n;
    x >>= 1;
  }
  return n;
}

int fit(const int64_t *values, int count) {
  uint64_t largest = 0;
  for (int i = 0; i < count; ++i) {
    int64_t v = values[i];
    uint64_t mag = v >= 0 ? static_cast<uint64_t>(v) : static_cast<uint64_t>(-(v + 1));
    if (mag > largest) largest = mag;
  }
  int shift = bitlen(largest) - 15;
  return shift > 0 ? shift : 0;
}

// FP32 helpers

static float as_float(uint32_t x) {
  float f;
  std::memcpy(&f, &x, sizeof f);
  return f;
}

static uint32_t as_bits(float f) {
  uint32_t x;
  std::memcpy(&x, &f, sizeof x);
  return x;
}

uint32_t fp_flush(uint32_t x) { return ((x >> 23) & 0xff) == 0 ? (x & kFpSign) : x; }

bool fp_is_nan(uint32_t x) { return ((x >> 23) & 0xff) == 0xff && (x & 0x7fffff) != 0; }

double fp_value(uint32_t x) { return static_cast<double>(as_float(x)); }

uint32_t fp_mul(uint32_t a, uint32_t b) { return lm_fma(a, b, kFpNegZero); }

uint32_t fp_add(uint32_t a, uint32_t b) { return lm_fma(a, kFpOne, b); }

// Integer to FP32, nearest even; every value here fits in 40 bits
uint32_t fp_from_int(int64_t v) { return as_bits(static_cast<float>(v)); }

// Exact power-of-two scaling of a normal value; a subnormal result is flushed
uint32_t fp_scale(uint32_t x, int exp) {
  return fp_flush(as_bits(std::ldexp(as_float(x), exp)));
}

// Unsigned integer of any width to FP32, nearest even, rounded once from the integer itself
uint32_t fp_from_wide(unsigned __int128 mag) {
  if (mag == 0) return 0;
  int len = 0;
  for (unsigned __int128 rest = mag; rest; rest >>= 1) ++len;
  int exp = len - 1;
  uint64_t mant;
  if (len <= 24) {
    mant = static_cast<uint64_t>(mag) << (24 - len);
  } else {
    int n = len - 24;
    mant = static_cast<uint64_t>(mag >> n);
    unsigned __int128 rem = mag & ((static_cast<unsigned __int128>(1) << n) - 1);
    unsigned __int128 half = static_cast<unsigned __int128>(1) << (n - 1);
    if (rem > half || (rem == half && (mant & 1))) ++mant;
    if (mant == (1u << 24)) {
      mant >>= 1;
      ++exp;
    }
  }
  return (static_cast<uint32_t>(exp + 127) << 23) | (static_cast<uint32_t>(mant) & 0x7fffff);
}

// Power-of-two scaling by the exponent field: below 2^-126 gives a signed zero, overflow infinity
uint32_t fp_scale_exact(uint32_t x, int exp) {
  int biased = static_cast<int>((x >> 23) & 0xff);
  if (biased == 0 || biased == 0xff) return x;
  int scaled = biased + exp;
  if (scaled <= 0) return x & kFpSign;
  if (scaled >= 0xff) return (x & kFpSign) | kFpInf;
  return (x & ~(0xffu << 23)) | (static_cast<uint32_t>(scaled) << 23);
}

// The host must round to nearest and keep subnormals, or fmaf is not the recipe
static void check_float_environment() {
  bool bad = std::fegetround() != FE_TONEAREST;
#if defined(__SSE__)
  // FTZ is bit 15 and DAZ bit 6 of MXCSR
  bad = bad || (_mm_getcsr() & 0x8040u) != 0;
#endif
  if (bad) {
    std::fprintf(stderr, "lm_model: the floating-point environment is not round-to-nearest with subnormals\n");
    std::abort();
  }
}

// Seed tables

static double rn8(double value) {
  int exp = 0;
  double mant = std::frexp(value, &exp);
  return std::ldexp(std::nearbyint(mant * 256.0), exp - 8);
}

namespace {
struct SeedTables {
  float recip[64];
  float rsqrt[2][64];
  SeedTables() {
    check_float_environment();
    for (int i = 0; i < 64; ++i) {
      double base = 1.0 + (2.0 * i + 1.0) / 128.0;
      recip[i] = static_cast<float>(rn8(1.0 / base));
      rsqrt[0][i] = static_cast<float>(rn8(1.0 / std::sqrt(base)));
      rsqrt[1][i] = static_cast<float>(rn8(1.0 / std::sqrt(2.0 * base)));
    }
  }
};

const SeedTables &seed_tables() {
  static const SeedTables tables;
  return tables;
}
}  // namespace

float recip_seed(int index) { return seed_tables().recip[index]; }
float rsqrt_seed(int parity, int index) { return seed_tables().rsqrt[parity][index]; }

}  // namespace lm

using namespace lm;

// FP32 primitives

extern "C" uint32_t lm_fma(uint32_t a, uint32_t b, uint32_t c) {
  check_float_environment();
  float result = std::fmaf(as_float(fp_flush(a)), as_float(fp_flush(b)), as_float(fp_flush(c)));
  uint32_t bits = as_bits(result);
  if (fp_is_nan(bits)) return kFpQnan;
  return fp_flush(bits);
}

extern "C" uint32_t lm_recip(uint32_t x) {
  x = fp_flush(x);
  if (fp_is_nan(x)) return kFpQnan;
  uint32_t sign = x & kFpSign;
  int biased = static_cast<int>((x >> 23) & 0xff);
  if (biased == 0) return sign | kFpInf;
  if (biased == 0xff) return sign;
  int exp = biased - 127;
  if (exp >= 126) return sign;

  int index = static_cast<int>((x & 0x7fffff) >> 17);
  uint32_t y = sign | as_bits(std::ldexp(recip_seed(index), -exp));

  for (int step = 0; step < 2; ++step) {
    uint32_t e = lm_fma(x ^ kFpSign, y, kFpOne);
    y = lm_fma(y, e, y);
  }
  return y;
}

extern "C" uint32_t lm_rsqrt(uint32_t x) {
  x = fp_flush(x);
  if (fp_is_nan(x)) return kFpQnan;
  if ((x & 0x7fffffff) == 0) return kFpInf;
  if (x & kFpSign) return kFpQnan;
  if (x == kFpInf) return 0;

  int exp = static_cast<int>((x >> 23) & 0xff) - 127;
  int parity = exp & 1;
  int half_exp = (exp - parity) / 2;
  int index = static_cast<int>((x & 0x7fffff) >> 17);
  uint32_t y = as_bits(std::ldexp(rsqrt_seed(parity, index), -half_exp));

  for (int step = 0; step < 2; ++step) {
    uint32_t t = fp_mul(y, y);
    uint32_t e = lm_fma(x ^ kFpSign, t, kFpOne);
    // y/2 by the exponent field, exact for every seed and iterate in range
    uint32_t biased = (y >> 23) & 0xff;
    uint32_t half = biased > 1 ? y - (1u << 23) : (y & kFpSign);
    y = lm_fma(half, e, y);
  }
  return y;
}

// Complex FP32 operations

namespace {

struct Cfp {
  uint32_t re;
  uint32_t im;
};

const Cfp kCzero = {0, 0};

// c - p conj(q)
Cfp sub_conj(Cfp c, Cfp p, Cfp q) {
  Cfp out;
  uint32_t t = lm_fma(p.re ^ kFpSign, q.re, c.re);
  out.re = lm_fma(p.im ^ kFpSign, q.im, t);
  t = lm_fma(p.im ^ kFpSign, q.re, c.im);
  out.im = lm_fma(p.re, q.im, t);
  return out;
}

// Diagonal form of sub_conj, real part only
Cfp sub_conj_diag(Cfp c, Cfp p, Cfp q) {
  uint32_t t = lm_fma(p.re ^ kFpSign, q.re, c.re);
  return {lm_fma(p.im ^ kFpSign, q.im, t), 0};
}

// s + conj(p) q
Cfp acc_conj(Cfp s, Cfp p, Cfp q) {
  Cfp out;
  uint32_t t = lm_fma(p.re, q.re, s.re);
  out.re = lm_fma(p.im, q.im, t);
  t = lm_fma(p.re, q.im, s.im);
  out.im = lm_fma(p.im ^ kFpSign, q.re, t);
  return out;
}

Cfp acc_conj_diag(Cfp s, Cfp p, Cfp q) {
  uint32_t t = lm_fma(p.re, q.re, s.re);
  return {lm_fma(p.im, q.im, t), 0};
}

Cfp scale(Cfp v, uint32_t factor) { return {fp_mul(factor, v.re), fp_mul(factor, v.im)}; }

Cfp conj(Cfp v) { return {v.re, v.im ^ kFpSign}; }

bool live_layer(int layer, int k, uint32_t dead_mask) {
  return layer < k && !((dead_mask >> layer) & 1u);
}

// One decomposition attempt; false on a failed pivot
bool decompose(const Cfp input[16][16], int k, uint32_t dead_mask, int attempt, bool check,
               Cfp ginv[16][16]) {
  Cfp a[16][16];
  std::memcpy(a, input, sizeof a);

  // Retry loading
  uint32_t loaded_diag[16];
  for (int j = 0; j < k; ++j) {
    if (attempt > 0 && live_layer(j, k, dead_mask)) a[j][j].re = fp_add(a[j][j].re, kRetryLoading[attempt]);
    loaded_diag[j] = a[j][j].re;
  }

  // Cholesky
  uint32_t r[16];
  Cfp u[16][16];
  for (int j = 0; j < k; ++j) {
    uint32_t d = a[j][j].re;
    if (check) {
      double pivot = fp_value(d);
      double threshold = attempt == 0 ? std::ldexp(1.0, kPivotFloorExp)
                                      : std::ldexp(fp_value(loaded_diag[j]), kRetryPivotRelExp);
      if (!(pivot >= threshold) || !std::isfinite(pivot)) return false;
    }
    r[j] = lm_rsqrt(d);
    for (int i = j + 1; i < k; ++i) u[j][i] = scale(a[j][i], r[j]);
    for (int row = j + 1; row < k; ++row) {
      a[row][row] = sub_conj_diag(a[row][row], u[j][row], u[j][row]);
      for (int col = row + 1; col < k; ++col) a[row][col] = sub_conj(a[row][col], u[j][col], u[j][row]);
    }
  }

  // Forward substitution, X = L^-1
  Cfp x[16][16];
  for (int j = 0; j < k; ++j) {
    x[j][j] = {r[j], 0};
    for (int i = j + 1; i < k; ++i) {
      Cfp sum = kCzero;
      for (int m = j; m < i; ++m) sum = acc_conj(sum, u[m][i], x[m][j]);
      x[i][j] = scale(sum, r[i] ^ kFpSign);
    }
  }

  // G^-1 = X^H X, upper triangle
  for (int row = 0; row < 16; ++row)
    for (int col = 0; col < 16; ++col) ginv[row][col] = kCzero;
  for (int row = 0; row < k; ++row) {
    for (int col = row; col < k; ++col) {
      Cfp sum = kCzero;
      for (int m = col; m < k; ++m)
        sum = row == col ? acc_conj_diag(sum, x[m][row], x[m][col]) : acc_conj(sum, x[m][row], x[m][col]);
      ginv[row][col] = sum;
    }
  }
  return true;
}

// Block floating point of one output layer
void to_block_float(const Cfp values[16], int count, int16_t hi[16][2], int16_t lo[16][2], int *exponent) {
  int largest = 0;
  bool any = false;
  for (int j = 0; j < count; ++j) {
    for (uint32_t v : {values[j].re, values[j].im}) {
      if ((v & 0x7fffffff) == 0) continue;
      int e = static_cast<int>((v >> 23) & 0xff) - 127;
      if (!any || e > largest) largest = e;
      any = true;
    }
  }
  *exponent = any ? largest : 0;

  for (int j = 0; j < 16; ++j) {
    for (int part = 0; part < 2; ++part) {
      int64_t big = 0;
      if (j < count) {
        uint32_t v = part ? values[j].im : values[j].re;
        int biased = static_cast<int>((v >> 23) & 0xff);
        if ((v & 0x7fffffff) != 0 && biased != 0xff) {
          // |v| 2^(29 - E) = mant 2^(e - E + 6), rounded to nearest even
          uint64_t mant = (1u << 23) | (v & 0x7fffff);
          int shift = (biased - 127) - largest + 6;
          uint64_t mag;
          if (shift >= 0) {
            mag = mant << shift;
          } else if (-shift >= 64) {
            mag = 0;
          } else {
            int n = -shift;
            mag = mant >> n;
            uint64_t rem = mant & ((1ull << n) - 1);
            uint64_t half = 1ull << (n - 1);
            if (rem > half || (rem == half && (mag & 1))) ++mag;
          }
          big = (v & kFpSign) ? -static_cast<int64_t>(mag) : static_cast<int64_t>(mag);
        } else if (biased == 0xff) {
          // Unreachable for a passed decomposition; saturate rather than wrap
          big = (v & kFpSign) ? -(1ll << 30) + 1 : (1ll << 30) - 1;
        }
      }
      int64_t high = big >> 15;
      hi[j][part] = static_cast<int16_t>(high);
      lo[j][part] = static_cast<int16_t>(big - high * 32768);
    }
  }
}

uint32_t loading_term(int alg, uint32_t noise_var, uint32_t reg_term) {
  if (alg == LM_ALG_MMSE) return noise_var;
  if (alg == LM_ALG_RZF) return reg_term;
  return 0;
}

}  // namespace

// Gram, loading, normalization and conversion

extern "C" void lm_model_gram(const int16_t h[64][16][2], int m, int k, int alg, uint32_t noise_var,
                              uint32_t reg_term, int poison, uint32_t a_out[136][2], int *s,
                              uint32_t *dead_mask) {
  int64_t gram[16][16][2] = {};
  for (int a = 0; a < k; ++a) {
    for (int b = a; b < k; ++b) {
      int64_t re = 0;
      int64_t im = 0;
      for (int ant = 0; ant < m; ++ant) {
        int64_t ar = h[ant][a][0], ai = h[ant][a][1];
        int64_t br = h[ant][b][0], bi = h[ant][b][1];
        re += ar * br + ai * bi;
        im += ar * bi - ai * br;
      }
      gram[a][b][0] = re;
      gram[a][b][1] = im;
    }
  }

  // Dead layers and loading
  uint32_t dead = 0;
  if (!poison)
    for (int j = 0; j < k; ++j)
      if (gram[j][j][0] == 0) dead |= 1u << j;
  int64_t loading = loading_term(alg, noise_var, reg_term);
  int64_t largest = 0;
  for (int j = 0; j < k; ++j) {
    if ((dead >> j) & 1u) continue;
    gram[j][j][0] += loading;
    if (gram[j][j][0] > largest) largest = gram[j][j][0];
  }
  int norm = largest > 0 ? bitlen(static_cast<uint64_t>(largest)) - 1 : 0;

  // Conversion
  for (int a = 0; a < 16; ++a) {
    for (int b = a; b < 16; ++b) {
      int idx = tri_index(a, b);
      uint32_t re = 0, im = 0;
      if (b < k) {
        bool dead_pos = ((dead >> a) & 1u) || ((dead >> b) & 1u);
        if (dead_pos) {
          re = a == b ? kFpOne : 0;
        } else {
          re = fp_scale(fp_from_int(gram[a][b][0]), -norm);
          im = fp_scale(fp_from_int(gram[a][b][1]), -norm);
        }
      }
      a_out[idx][0] = re;
      a_out[idx][1] = im;
    }
  }
  *s = norm;
  *dead_mask = dead;
}

// Decomposition with pivot checks and retries

extern "C" void lm_model_chol(const uint32_t a_in[136][2], int k, uint32_t dead_mask, int poison,
                              uint32_t ginv[136][2], int *retries, int *failed) {
  Cfp input[16][16];
  for (int a = 0; a < 16; ++a) {
    for (int b = 0; b < 16; ++b) {
      if (b >= a) {
        int idx = tri_index(a, b);
        input[a][b] = {a_in[idx][0], a_in[idx][1]};
      } else {
        input[a][b] = kCzero;
      }
    }
  }

  Cfp result[16][16];
  int attempt = 0;
  bool ok = false;
  if (poison) {
    ok = decompose(input, k, dead_mask, 0, false, result);
  } else {
    for (attempt = 0; attempt <= 2; ++attempt) {
      ok = decompose(input, k, dead_mask, attempt, true, result);
      if (ok) break;
    }
  }

  for (int a = 0; a < 16; ++a) {
    for (int b = a; b < 16; ++b) {
      int idx = tri_index(a, b);
      ginv[idx][0] = ok ? result[a][b].re : 0;
      ginv[idx][1] = ok ? result[a][b].im : 0;
    }
  }
  *retries = ok ? attempt : 2;
  *failed = ok ? 0 : 1;
}

// Post-processing and block floating point

extern "C" uint32_t lm_model_live_mask(int k, uint32_t dead_mask, int failed, int poison) {
  if (failed || poison) return 0;
  uint32_t live = 0;
  for (int layer = 0; layer < k && layer < 16; ++layer)
    if (live_layer(layer, k, dead_mask)) live |= 1u << layer;
  return live;
}

extern "C" void lm_model_post(const uint32_t ginv[136][2], int k, int dir, int s, int failed, int poison,
                              uint32_t dead_mask, int16_t hi[16][16][2], int16_t lo[16][16][2], int e[16]) {
  auto entry = [&](int row, int col) -> Cfp {
    if (row <= col) {
      int idx = tri_index(row, col);
      return {ginv[idx][0], ginv[idx][1]};
    }
    int idx = tri_index(col, row);
    return conj(Cfp{ginv[idx][0], ginv[idx][1]});
  };

  // Output layer k of R (uplink) or C (downlink), indexed by step j
  Cfp out[16][16];
  for (int i = 0; i < 16; ++i)
    for (int j = 0; j < 16; ++j) out[i][j] = kCzero;

  uint32_t live = lm_model_live_mask(k, dead_mask, failed, poison);
  for (int layer = 0; layer < k; ++layer) {
    if (!((live >> layer) & 1u)) continue;
    if (dir == LM_DIR_UL) {
      for (int j = 0; j < k; ++j) out[layer][j] = entry(layer, j);
    } else {
      uint32_t g = entry(layer, layer).re;
      uint32_t gg = (s & 1) ? fp_mul(g, kFpTwo) : g;
      uint32_t dsc = lm_rsqrt(gg);
      for (int j = 0; j < k; ++j) out[layer][j] = scale(entry(j, layer), dsc);
    }
  }

  for (int layer = 0; layer < 16; ++layer) to_block_float(out[layer], k, hi[layer], lo[layer], &e[layer]);
}

// Raw array build

extern "C" void lm_model_array_build(int steps, int conj, const int16_t lo[16][16][2],
                                     const int16_t hi[16][16][2], const int16_t col[16][32][2],
                                     int64_t acc[16][32][2]) {
  auto pass = [&](const int16_t x[16][16][2]) {
    for (int row = 0; row < 16; ++row) {
      for (int lane = 0; lane < 32; ++lane) {
        for (int j = 0; j < steps; ++j) {
          int64_t xr = x[j][row][0], xi = x[j][row][1];
          int64_t yr = col[j][lane][0], yi = col[j][lane][1];
          if (conj) {
            acc[row][lane][0] += xr * yr + xi * yi;
            acc[row][lane][1] += xi * yr - xr * yi;
          } else {
            acc[row][lane][0] += xr * yr - xi * yi;
            acc[row][lane][1] += xr * yi + xi * yr;
          }
        }
      }
    }
  };

  std::memset(acc, 0, sizeof(int64_t) * 16 * 32 * 2);
  pass(lo);
  for (int row = 0; row < 16; ++row)
    for (int lane = 0; lane < 32; ++lane)
      for (int part = 0; part < 2; ++part) acc[row][lane][part] = rhu(acc[row][lane][part], 15);
  pass(hi);
}

// Filter rows

extern "C" void lm_model_rows(const int64_t acc[2][16][32][2], int m, int k, uint32_t live_mask,
                              int16_t t[16][64][2], int z[16]) {
  std::memset(t, 0, sizeof(int16_t) * 16 * 64 * 2);
  for (int layer = 0; layer < 16; ++layer) {
    z[layer] = 0;
    if (layer >= k || !((live_mask >> layer) & 1u)) continue;

    int64_t flat[128];
    int count = 0;
    for (int ant = 0; ant < m; ++ant)
      for (int part = 0; part < 2; ++part) flat[count++] = acc[ant / 32][layer][ant % 32][part];
    int shift = fit(flat, count);
    z[layer] = shift;

    for (int ant = 0; ant < m; ++ant)
      for (int part = 0; part < 2; ++part)
        t[layer][ant][part] = static_cast<int16_t>(sat16(rhu(acc[ant / 32][layer][ant % 32][part], shift)));
  }
}

// Measurement

extern "C" void lm_model_sums(const int16_t t[16][64][2], const int16_t h[64][16][2], int m, int k, int dir,
                              uint32_t live_mask, int64_t diag[16], uint64_t signal[16][2],
                              uint64_t interference[16][2], uint64_t power[16]) {
  for (int layer = 0; layer < 16; ++layer) {
    diag[layer] = 0;
    signal[layer][0] = signal[layer][1] = 0;
    interference[layer][0] = interference[layer][1] = 0;
    power[layer] = 0;
    if (layer >= k || !((live_mask >> layer) & 1u)) continue;

    for (int ant = 0; ant < m; ++ant) {
      int64_t tr = t[layer][ant][0], ti = t[layer][ant][1];
      power[layer] += static_cast<uint64_t>(tr * tr + ti * ti);
    }
    if (dir != LM_DIR_UL) continue;

    unsigned __int128 own = 0, other = 0;
    for (int j = 0; j < k; ++j) {
      int64_t re = 0, im = 0;
      for (int ant = 0; ant < m; ++ant) {
        int64_t tr = t[layer][ant][0], ti = t[layer][ant][1];
        int64_t hr = h[ant][j][0], hi = h[ant][j][1];
        re += tr * hr - ti * hi;
        im += tr * hi + ti * hr;
      }
      unsigned __int128 mag = static_cast<unsigned __int128>(static_cast<__int128>(re) * re) +
                              static_cast<unsigned __int128>(static_cast<__int128>(im) * im);
      if (j == layer) {
        diag[layer] = re;
        own = mag;
      } else {
        other += mag;
      }
    }
    signal[layer][0] = static_cast<uint64_t>(own);
    signal[layer][1] = static_cast<uint64_t>(own >> 64);
    interference[layer][0] = static_cast<uint64_t>(other);
    interference[layer][1] = static_cast<uint64_t>(other >> 64);
  }
}

// Factors and record values

extern "C" void lm_model_factors(const int64_t diag[16], const uint64_t signal[16][2],
                                 const uint64_t interference[16][2], const uint64_t power[16], int k, int dir,
                                 uint32_t noise_var, uint32_t live_mask, const int z[16], const int e[16], int s,
                                 uint32_t factor[16], uint32_t value[16], uint32_t *weak_mask,
                                 uint32_t *dead_mask) {
  auto wide = [](const uint64_t words[2]) {
    return (static_cast<unsigned __int128>(words[1]) << 64) | words[0];
  };

  uint32_t nv = fp_from_wide(noise_var);
  uint32_t weak = 0;
  uint32_t dead = 0;
  for (int layer = 0; layer < 16; ++layer) {
    factor[layer] = 0;
    value[layer] = 0;
    if (layer >= k || !((live_mask >> layer) & 1u)) continue;

    if (dir == LM_DIR_UL) {
      // A > 4 |B| with B the imaginary part of T[k][k], from B^2 = S - A^2
      unsigned __int128 a2 = static_cast<unsigned __int128>(diag[layer] * static_cast<__int128>(diag[layer]));
      if (!(diag[layer] > 0) || !(17 * a2 > 16 * wide(signal[layer]))) {
        weak |= 1u << layer;
        continue;
      }
      factor[layer] = lm_recip(fp_from_wide(static_cast<uint64_t>(diag[layer])));
      uint32_t den = lm_fma(nv, fp_from_wide(power[layer]), fp_from_wide(wide(interference[layer])));
      value[layer] = fp_value(den) > 0.0 ? fp_mul(fp_from_wide(wide(signal[layer])), lm_recip(den)) : kFpInf;
    } else {
      if (power[layer] == 0) {
        dead |= 1u << layer;
        continue;
      }
      uint32_t measured = fp_from_wide(power[layer]);
      factor[layer] = lm_rsqrt(measured);
      int unit = 14 - e[layer] + (s >> 1);
      value[layer] = fp_scale_exact(measured, 2 * (z[layer] - unit));
    }
  }
  *weak_mask = weak;
  *dead_mask = dead;
}

// Downlink column tests

extern "C" void lm_model_column_bits(const int64_t acc[2][16][32][2], int m, int k, uint32_t live_mask,
                                     int bits[16]) {
  for (int layer = 0; layer < 16; ++layer) {
    bits[layer] = 0;
    if (layer >= k || !((live_mask >> layer) & 1u)) continue;
    uint64_t largest = 0;
    for (int ant = 0; ant < m; ++ant) {
      for (int part = 0; part < 2; ++part) {
        int64_t v = acc[ant / 32][layer][ant % 32][part];
        uint64_t mag = v >= 0 ? static_cast<uint64_t>(v) : static_cast<uint64_t>(-(v + 1));
        if (mag > largest) largest = mag;
      }
    }
    bits[layer] = bitlen(largest);
  }
}

extern "C" void lm_model_spread(const uint32_t ginv[136][2], const int16_t h[64][16][2], int m, int k, int s,
                                uint32_t live_mask, uint32_t spread[16]) {
  // Unloaded diagonal in the normalized scale, and its square root
  uint32_t weight[16] = {};
  for (int j = 0; j < k; ++j) {
    if (!((live_mask >> j) & 1u)) continue;
    int64_t diag = 0;
    for (int ant = 0; ant < m; ++ant) {
      int64_t re = h[ant][j][0], im = h[ant][j][1];
      diag += re * re + im * im;
    }
    uint32_t normalized = fp_scale_exact(fp_from_wide(static_cast<uint64_t>(diag)), -s);
    weight[j] = fp_mul(normalized, lm_rsqrt(normalized));
  }

  for (int layer = 0; layer < 16; ++layer) {
    spread[layer] = 0;
    if (layer >= k || !((live_mask >> layer) & 1u)) continue;
    uint32_t sum = 0;
    for (int j = 0; j < k; ++j) {
      if (!((live_mask >> j) & 1u)) continue;
      int idx = j <= layer ? tri_index(j, layer) : tri_index(layer, j);
      sum = lm_fma(weight[j], ginv[idx][0] & ~kFpSign, sum);
      sum = lm_fma(weight[j], ginv[idx][1] & ~kFpSign, sum);
    }
    spread[layer] = sum;
  }
}

extern "C" void lm_model_column_tests(const int bits[16], const uint32_t spread[16], const uint32_t ginv[136][2],
                                      int k, uint32_t live_mask, uint32_t dead_mask, uint32_t factor[16],
                                      uint32_t value[16], uint32_t *weak_mask) {
  uint32_t weak = 0;
  for (int layer = 0; layer < k && layer < 16; ++layer) {
    if (!((live_mask >> layer) & 1u) || ((dead_mask >> layer) & 1u)) continue;
    uint32_t lhs = fp_mul(spread[layer], spread[layer]);
    uint32_t rhs = fp_mul(fp_mul(ginv[tri_index(layer, layer)][0], value[layer]), kDlSpreadMax);
    if (bits[layer] < kDlColBits || fp_value(lhs) > fp_value(rhs)) {
      weak |= 1u << layer;
      factor[layer] = 0;
      value[layer] = 0;
    }
  }
  *weak_mask |= weak;
}

// Store words

extern "C" void lm_model_store(const int16_t t[16][64][2], const uint32_t factor[16], int m, int k, int dir,
                               int16_t words[32][32][2], uint8_t shift[64], int8_t base_exp[16],
                               uint16_t gain[16]) {
  std::memset(words, 0, sizeof(int16_t) * 32 * 32 * 2);
  std::memset(shift, 0, 64);
  std::memset(base_exp, 0, 16);
  std::memset(gain, 0, sizeof(uint16_t) * 16);

  // f_k = m_k 2^(x_k - 23); a zero factor gives m_k = 0, x_k = 0
  int64_t mant[16];
  int expo[16];
  for (int layer = 0; layer < 16; ++layer) {
    uint32_t f = factor[layer];
    int biased = static_cast<int>((f >> 23) & 0xff);
    bool usable = layer < k && biased != 0 && biased != 0xff && !(f & kFpSign);
    mant[layer] = usable ? static_cast<int64_t>((1u << 23) | (f & 0x7fffff)) : 0;
    expo[layer] = usable ? biased - 127 : 0;
  }

  if (dir == LM_DIR_UL) {
    // Gain and exponent per layer; a carry out of the rounding moves into the exponent
    for (int layer = 0; layer < 16; ++layer) {
      int64_t g = mant[layer] ? rhu(mant[layer], 8) : 0;
      int expo_gain = expo[layer];
      if (g == (1 << 16)) {
        g = 1 << 15;
        ++expo_gain;
      }
      gain[layer] = static_cast<uint16_t>(g);
      base_exp[layer] = static_cast<int8_t>(g ? 15 - expo_gain : 15);
    }

    // Rows as measured, shift 0
    for (int layer = 0; layer < k; ++layer) {
      if (!gain[layer]) continue;
      for (int half = 0; half < 2; ++half) {
        if (32 * half >= m) continue;
        for (int lane = 0; lane < 32; ++lane)
          for (int part = 0; part < 2; ++part) words[2 * layer + half][lane][part] = t[layer][32 * half + lane][part];
      }
    }
    return;
  }

  // Downlink: each antenna's layers are brought to the largest factor exponent
  int xmax = 0;
  bool any = false;
  for (int layer = 0; layer < 16; ++layer) {
    if (!mant[layer]) continue;
    if (!any || expo[layer] > xmax) xmax = expo[layer];
    any = true;
  }
  base_exp[0] = static_cast<int8_t>(23 - xmax);

  for (int ant = 0; ant < 64; ++ant) {
    int64_t aligned[16][2];
    for (int layer = 0; layer < 16; ++layer)
      for (int part = 0; part < 2; ++part)
        aligned[layer][part] = rhu(t[layer][ant][part] * mant[layer], xmax - expo[layer]);
    int sh = fit(&aligned[0][0], 32);
    shift[ant] = static_cast<uint8_t>(sh);
    int word = ant / 2;
    int base_lane = 16 * (ant % 2);
    for (int layer = 0; layer < 16; ++layer)
      for (int part = 0; part < 2; ++part)
        words[word][base_lane + layer][part] = static_cast<int16_t>(sat16(rhu(aligned[layer][part], sh)));
  }
}

// Build, drain, measurement and store of one block

extern "C" void lm_model_block_acc(const int16_t hi[16][16][2], const int16_t lo[16][16][2],
                                   const int16_t h[64][16][2], int m, int k, int dir, int64_t acc[2][16][32][2]) {
  // Operands by step: row k takes output layer k, column lane takes antenna 32 half + lane
  int16_t lo_step[16][16][2] = {};
  int16_t hi_step[16][16][2] = {};
  for (int layer = 0; layer < 16; ++layer) {
    for (int j = 0; j < k; ++j) {
      for (int part = 0; part < 2; ++part) {
        lo_step[j][layer][part] = lo[layer][j][part];
        hi_step[j][layer][part] = hi[layer][j][part];
      }
    }
  }

  for (int half = 0; half < 2; ++half) {
    int16_t col[16][32][2] = {};
    for (int j = 0; j < k; ++j) {
      for (int lane = 0; lane < 32; ++lane) {
        int ant = 32 * half + lane;
        if (ant >= m) continue;
        col[j][lane][0] = h[ant][j][0];
        col[j][lane][1] = h[ant][j][1];
      }
    }
    lm_model_array_build(k, dir == LM_DIR_UL, lo_step, hi_step, col, acc[half]);
  }
}

extern "C" void lm_model_build(const uint32_t ginv[136][2], const int16_t hi[16][16][2],
                               const int16_t lo[16][16][2], const int16_t h[64][16][2], int m, int k, int dir,
                               const int e[16], int s, uint32_t noise_var, uint32_t live_mask,
                               int16_t words[32][32][2], uint8_t shift[64], int8_t base_exp[16], uint32_t value[16],
                               uint32_t *weak_mask, uint32_t *dead_mask, uint16_t gain[16]) {
  int64_t acc[2][16][32][2];
  lm_model_block_acc(hi, lo, h, m, k, dir, acc);

  int16_t t[16][64][2];
  int z[16];
  lm_model_rows(acc, m, k, live_mask, t, z);

  int64_t diag[16];
  uint64_t signal[16][2];
  uint64_t interference[16][2];
  uint64_t power[16];
  lm_model_sums(t, h, m, k, dir, live_mask, diag, signal, interference, power);

  uint32_t factor[16];
  lm_model_factors(diag, signal, interference, power, k, dir, noise_var, live_mask, z, e, s, factor, value,
                   weak_mask, dead_mask);
  if (dir == LM_DIR_DL) {
    int bits[16];
    uint32_t spread[16];
    lm_model_column_bits(acc, m, k, live_mask, bits);
    lm_model_spread(ginv, h, m, k, s, live_mask, spread);
    lm_model_column_tests(bits, spread, ginv, k, live_mask, *dead_mask, factor, value, weak_mask);
  }
  lm_model_store(t, factor, m, k, dir, words, shift, base_exp, gain);
}

// Filtering

extern "C" void lm_model_filter_ul(const int16_t w[32][32][2], const int f_exp[32], int m,
                                   const int16_t x[64][2], int64_t y[16][2], int f_r[16]) {
  for (int layer = 0; layer < 16; ++layer) {
    int64_t sum[2][2] = {};
    for (int half = 0; half < 2; ++half) {
      const int16_t(*word)[2] = w[2 * layer + half];
      for (int lane = 0; lane < 32; ++lane) {
        int ant = 32 * half + lane;
        if (ant >= m) continue;
        int64_t wr = word[lane][0], wi = word[lane][1];
        int64_t xr = x[ant][0], xi = x[ant][1];
        sum[half][0] += wr * xr - wi * xi;
        sum[half][1] += wr * xi + wi * xr;
      }
    }
    int f0 = f_exp[2 * layer];
    int f1 = f_exp[2 * layer + 1];
    if (m <= 32) {
      f_r[layer] = f0;
      y[layer][0] = sum[0][0];
      y[layer][1] = sum[0][1];
    } else {
      int fr = f0 < f1 ? f0 : f1;
      f_r[layer] = fr;
      for (int part = 0; part < 2; ++part) y[layer][part] = rhu(sum[0][part], f0 - fr) + rhu(sum[1][part], f1 - fr);
    }
  }
}

extern "C" void lm_model_filter_dl(const int16_t w[32][32][2], const int f_exp[64], int m,
                                   const int16_t x[16][2], int64_t y[64][2], int f_r[64]) {
  for (int ant = 0; ant < 64; ++ant) {
    f_r[ant] = f_exp[ant];
    y[ant][0] = 0;
    y[ant][1] = 0;
    if (ant >= m) continue;
    const int16_t(*word)[2] = w[ant / 2];
    int base_lane = 16 * (ant % 2);
    for (int layer = 0; layer < 16; ++layer) {
      int64_t wr = word[base_lane + layer][0], wi = word[base_lane + layer][1];
      int64_t xr = x[layer][0], xi = x[layer][1];
      y[ant][0] += wr * xr - wi * xi;
      y[ant][1] += wr * xi + wi * xr;
    }
  }
}

// Egress

extern "C" int16_t lm_model_egress(int64_t y, int f_r, int out_shift, int *saturated) {
  int d = f_r - out_shift;
  __int128 v;
  if (d > 0) {
    v = rhu(y, d);
  } else if (y == 0) {
    v = 0;
  } else if (-d >= 40) {
    v = y > 0 ? 32768 : -32769;
  } else {
    v = static_cast<__int128>(y) * (static_cast<__int128>(1) << -d);
  }
  int64_t narrow = v > 32767 ? 32767 : v < -32768 ? -32768 : static_cast<int64_t>(v);
  if (saturated) *saturated = narrow != v;
  return static_cast<int16_t>(narrow);
}
