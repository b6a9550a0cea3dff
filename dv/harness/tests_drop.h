// Top-level test of the dropped-beat records of the two inputs
#ifndef LM_TESTS_DROP_H
#define LM_TESTS_DROP_H

#include "env.h"

void test_drop_abort(Env &env);

#endif
