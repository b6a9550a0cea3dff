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

// Post-processing and block floating point. hi/lo are the build operands
// of output layer k at step j: row k of R for W, column k of C for P.
// e[k] is E_k. value[] are the record values.
void lm_model_post(const uint32_t ginv[136][2], int k, int dir, int alg,
                   uint32_t noise_var, uint32_t reg_term, int s, int retries,
                   int failed, int poison, uint32_t dead_mask,
                   int16_t hi[16][16][2], int16_t lo[16][16][2], int e[16],
                   uint32_t value[16], uint32_t *weak_mask);

// Raw array build: low pass, RHU by 15, high pass. lo/hi are indexed
// [step][row], col [step][column]. conj selects x conj(y) (W) or x y (P).
void lm_model_array_build(int steps, int conj, const int16_t lo[16][16][2],
                          const int16_t hi[16][16][2],
                          const int16_t col[16][32][2],
                          int64_t acc[16][32][2]);

// Build and drain of one block into 32 store words and the exponent part
// of the sideband. words[w][lane][re/im]. shift[] per word (uplink) or
// per antenna (downlink), base_exp[] per layer (uplink) or in [0]
// (downlink).
void lm_model_build(const int16_t hi[16][16][2], const int16_t lo[16][16][2],
                    const int16_t h[64][16][2], int m, int k, int dir,
                    const int e[16], int s, int16_t words[32][32][2],
                    uint8_t shift[64], int8_t base_exp[16]);

// Filter one RE. Uplink: x holds M antennas, y[k] and f_r[k] per layer.
// Downlink: x holds 16 layers, y[a] and f_r[a] per antenna.
// f_exp[] is the word exponent F (uplink, per word) or per antenna.
void lm_model_filter_ul(const int16_t w[32][32][2], const int f_exp[32],
                        int m, const int16_t x[64][2], int64_t y[16][2],
                        int f_r[16]);
void lm_model_filter_dl(const int16_t w[32][32][2], const int f_exp[64],
                        int m, const int16_t x[16][2], int64_t y[64][2],
                        int f_r[64]);

// Egress rounding and saturation of one component
int16_t lm_model_egress(int64_t y, int f_r, int out_shift, int *saturated);

#ifdef __cplusplus
}
#endif

#endif
