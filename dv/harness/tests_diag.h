// Downlink spread tests that need each block's own Gram diagonal
#ifndef LM_TESTS_DIAG_H
#define LM_TESTS_DIAG_H

#include "env.h"

void test_dlcol_own_diag(Env &env);

#endif
