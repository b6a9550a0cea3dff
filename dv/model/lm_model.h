// Reference model of Lalitpur-MIMO, unit-level entry points
#ifndef LM_MODEL_H
#define LM_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// FP32 values travel as their bit patterns. Complex values are [re, im].
// H and weights are int16 [re, im]. Triangles are the 136 upper-triangle
// positions in row order.

enum { LM_DIR_UL = 0, LM_DIR_DL = 1 };
enum { LM_ALG_MMSE = 0, LM_ALG_ZF = 1, LM_ALG_RZF = 2 };

// FP32 primitives
uint32_t lm_fma(uint32_t a, uint32_t b, uint32_t c);
uint32_t lm_recip(uint32_t x);
uint32_t lm_rsqrt(uint32_t x);

// Gram, loading, normalization and conversion
void lm_model_gram(const int16_t h[64][16][2], int m, int k, int alg,
                   uint32_t noise_var, uint32_t reg_term, int poison,
                   uint32_t a_out[136][2], int *s, uint32_t *dead_mask);

// Decomposition with pivot checks and retries
void lm_model_chol(const uint32_t a_in[136][2], int k, uint32_t dead_mask,
                   int poison, uint32_t ginv[136][2], int *retries,
                   int *failed);

// Layers that are below K, not dead, in a block that neither failed nor
// was poisoned, one bit per layer
uint32_t lm_model_live_mask(int k, uint32_t dead_mask, int failed, int poison);

// Post-processing and block floating point. hi/lo are the build operands
// of output layer k at step j: row k of R for W, column k of C for P.
// e[k] is E_k.
void lm_model_post(const uint32_t ginv[136][2], int k, int dir, int s,
                   int failed, int poison, uint32_t dead_mask,
                   int16_t hi[16][16][2], int16_t lo[16][16][2], int e[16]);

// Raw array build: low pass, RHU by 15, high pass. lo/hi are indexed
// [step][row], col [step][column]. conj selects x conj(y) (W) or x y (P).
void lm_model_array_build(int steps, int conj, const int16_t lo[16][16][2],
                          const int16_t hi[16][16][2],
                          const int16_t col[16][32][2],
                          int64_t acc[16][32][2]);

// Both array passes of one block, acc[half][layer][lane][re/im]
void lm_model_block_acc(const int16_t hi[16][16][2], const int16_t lo[16][16][2],
                        const int16_t h[64][16][2], int m, int k, int dir,
                        int64_t acc[2][16][32][2]);

// Filter rows t[layer][antenna] and their shifts z[] (Z_k) from the raw
// accumulators of both halves
void lm_model_rows(const int64_t acc[2][16][32][2], int m, int k,
                   uint32_t live_mask, int16_t t[16][64][2], int z[16]);

// Exact measurement sums per layer. diag is A_k. signal (S_k) and
// interference (I_k) are 128-bit, [low 64, high 64]. power is N_k on the
// uplink and Pw_k on the downlink. Uplink-only sums are 0 on the downlink.
void lm_model_sums(const int16_t t[16][64][2], const int16_t h[64][16][2],
                   int m, int k, int dir, uint32_t live_mask, int64_t diag[16],
                   uint64_t signal[16][2], uint64_t interference[16][2],
                   uint64_t power[16]);

// Factors f_k (0 for an excluded layer), record values, weak mask (uplink)
// and the downlink layers found dead by their zero column power
void lm_model_factors(const int64_t diag[16], const uint64_t signal[16][2],
                      const uint64_t interference[16][2],
                      const uint64_t power[16], int k, int dir,
                      uint32_t noise_var, uint32_t live_mask, const int z[16],
                      const int e[16], int s, uint32_t factor[16],
                      uint32_t value[16], uint32_t *weak_mask,
                      uint32_t *dead_mask);

// Significant bits b_k of the largest raw accumulator component of each live layer, 0 elsewhere
void lm_model_column_bits(const int64_t acc[2][16][32][2], int m, int k, uint32_t live_mask,
                          int bits[16]);

// FP32 spread S_k of each live layer's column of G^-1, weighted by the unloaded Gram diagonal of
// the block's H, 0 elsewhere
void lm_model_spread(const uint32_t ginv[136][2], const int16_t h[64][16][2], int m, int k, int s,
                     uint32_t live_mask, uint32_t spread[16]);

// Downlink column tests on the live layers that are not in dead_mask. A layer that fails one has
// its bit set in weak_mask, which keeps its other bits, and its factor and value cleared.
void lm_model_column_tests(const int bits[16], const uint32_t spread[16], const uint32_t ginv[136][2],
                           int k, uint32_t live_mask, uint32_t dead_mask, uint32_t factor[16],
                           uint32_t value[16], uint32_t *weak_mask);

// Store words, exponents and gains of the sideband from the filter rows
// and factors. words[w][lane][re/im]. shift[] per word (uplink, always 0)
// or per antenna (downlink), base_exp[] per layer (uplink) or in [0]
// (downlink), gain[] per layer (uplink g_k, 0 on the downlink).
void lm_model_store(const int16_t t[16][64][2], const uint32_t factor[16],
                    int m, int k, int dir, int16_t words[32][32][2],
                    uint8_t shift[64], int8_t base_exp[16], uint16_t gain[16]);

// Build, drain, measurement and store of one block. ginv is the block's G^-1, which the downlink
// column tests read.
void lm_model_build(const uint32_t ginv[136][2], const int16_t hi[16][16][2], const int16_t lo[16][16][2],
                    const int16_t h[64][16][2], int m, int k, int dir,
                    const int e[16], int s, uint32_t noise_var,
                    uint32_t live_mask, int16_t words[32][32][2],
                    uint8_t shift[64], int8_t base_exp[16], uint32_t value[16],
                    uint32_t *weak_mask, uint32_t *dead_mask, uint16_t gain[16]);

// Filter one RE. Uplink: x holds M antennas, y[k] and f_r[k] per layer.
// Downlink: x holds 16 layers, y[a] and f_r[a] per antenna.
// f_exp[] is the word exponent F (uplink, per word) or per antenna.
void lm_model_filter_ul(const int16_t w[32][32][2], const int f_exp[32],
                        int m, const int16_t x[64][2], int64_t y[16][2],
                        int f_r[16]);
void lm_model_filter_dl(const int16_t w[32][32][2], const int f_exp[64],
                        int m, const int16_t x[16][2], int64_t y[64][2],
                        int f_r[64]);

// Egress rounding and saturation of one component. y is the filter sum
// times the layer's gain on the uplink (|y| < 2^53), the sum itself on the
// downlink.
int16_t lm_model_egress(int64_t y, int f_r, int out_shift, int *saturated);

#ifdef __cplusplus
}
#endif

#endif
