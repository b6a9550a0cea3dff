// Top-level test of the array column under its tightest traffic
#ifndef LM_TESTS_COLUMN_H
#define LM_TESTS_COLUMN_H

#include "env.h"

void test_column_stress(Env &env);

#endif
