// Downlink spread test of one block in the reference model, with the diagonal of any block
#ifndef LM_SPREAD_OUTCOME_H
#define LM_SPREAD_OUTCOME_H

#include <cstdint>

struct SpreadOutcome {
  uint32_t weak = 0;
  int retries = 0;
  int s = 0;
};

// The weak mask of a downlink block whose spread test takes its diagonal from the H of another
// block, scaled by 2^-diagonal_s, or by the block's own s when diagonal_s < 0
SpreadOutcome spread_outcome(const int16_t h[64][16][2], int m, int k, int algorithm, uint32_t noise_var,
                             uint32_t reg_term, const int16_t diagonal[64][16][2], int diagonal_s);

#endif
