// DPI glue between tb_lm_array and the reference model
#include <stdint.h>

#include "lm_model.h"

// The model's entry points are weak references, so a build without the model source still links
// and the testbench can stop with a clear message.
#pragma weak lm_model_array_build
#pragma weak lm_model_filter_ul
#pragma weak lm_model_filter_dl

extern "C" {

int tb_array_model_linked(void) {
  return lm_model_array_build != nullptr && lm_model_filter_ul != nullptr &&
         lm_model_filter_dl != nullptr;
}

void tb_array_model_build(int steps, int conj, const short *lo, const short *hi, const short *col,
                          long long *acc) {
  lm_model_array_build(steps, conj, reinterpret_cast<const int16_t(*)[16][2]>(lo),
                       reinterpret_cast<const int16_t(*)[16][2]>(hi),
                       reinterpret_cast<const int16_t(*)[32][2]>(col),
                       reinterpret_cast<int64_t(*)[32][2]>(acc));
}

void tb_array_model_filter_ul(const short *w, const int *f_exp, int m, const short *x, long long *y,
                              int *f_r) {
  lm_model_filter_ul(reinterpret_cast<const int16_t(*)[32][2]>(w), f_exp, m,
                     reinterpret_cast<const int16_t(*)[2]>(x), reinterpret_cast<int64_t(*)[2]>(y),
                     f_r);
}

void tb_array_model_filter_dl(const short *w, const int *f_exp, int m, const short *x, long long *y,
                              int *f_r) {
  lm_model_filter_dl(reinterpret_cast<const int16_t(*)[32][2]>(w), f_exp, m,
                     reinterpret_cast<const int16_t(*)[2]>(x), reinterpret_cast<int64_t(*)[2]>(y),
                     f_r);
}
}
