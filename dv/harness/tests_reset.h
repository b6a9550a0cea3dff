// Top-level test of short resets in mid-traffic
#ifndef LM_TESTS_RESET_H
#define LM_TESTS_RESET_H

#include "env.h"

void test_reset_short(Env &env);

#endif
