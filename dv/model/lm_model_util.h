// Reference model of Lalitpur-MIMO, shared C++ helpers
#ifndef LM_MODEL_UTIL_H
#define LM_MODEL_UTIL_H

#include <stdint.h>

namespace lm {

constexpr int kMaxAntennas = 64;
constexpr int kMaxLayers = 16;
constexpr int kTri = 136;
constexpr int kLanes = 32;
constexpr int kWords = 32;

constexpr uint32_t kFpSign = 0x80000000u;
constexpr uint32_t kFpOne = 0x3f800000u;
constexpr uint32_t kFpTwo = 0x40000000u;
constexpr uint32_t kFpNegZero = 0x80000000u;
constexpr uint32_t kFpInf = 0x7f800000u;
constexpr uint32_t kFpQnan = 0x7fc00000u;
constexpr uint32_t kRetryLoading[3] = {0x00000000u, 0x38000000u, 0x39800000u};
// Pivot threshold: 2^-20 on the first attempt, 2^-9 of the loaded diagonal on a retry
constexpr int kPivotFloorExp = -20;
constexpr int kRetryPivotRelExp = -9;
// Downlink column tests: fewest bits of a built column, and the largest squared spread 2^36
constexpr int kDlColBits = 7;
constexpr uint32_t kDlSpreadMax = 0x51800000u;

// Upper-triangle position of (row, column), row <= column
inline int tri_index(int row, int col) {
  return row * kMaxLayers - ((row * (row - 1)) >> 1) + (col - row);
}

int64_t rhu(int64_t x, int d);
int64_t sat16(int64_t x);
int bitlen(uint64_t x);
int fit(const int64_t *values, int count);

// FP32 bit patterns
uint32_t fp_flush(uint32_t x);
bool fp_is_nan(uint32_t x);
double fp_value(uint32_t x);
uint32_t fp_mul(uint32_t a, uint32_t b);
uint32_t fp_add(uint32_t a, uint32_t b);
uint32_t fp_from_int(int64_t v);
uint32_t fp_scale(uint32_t x, int exp);
uint32_t fp_from_wide(unsigned __int128 mag);
uint32_t fp_scale_exact(uint32_t x, int exp);

// Seed tables, exposed for the self-tests
float recip_seed(int index);
float rsqrt_seed(int parity, int index);

}  // namespace lm

#endif
