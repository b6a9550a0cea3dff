// Randomized top-level test of aborts, timeouts, cut streams and stale beats
#ifndef LM_TESTS_EVENTS_H
#define LM_TESTS_EVENTS_H

#include "env.h"

void test_robust_events(Env &env);
void test_abort_first_re(Env &env);

#endif
