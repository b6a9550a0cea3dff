// Top-level tests of the block as its user sees it
#ifndef LM_TESTS_VERIFY_H
#define LM_TESTS_VERIFY_H

#include "env.h"

void test_narrow_blocks(Env &env);
void test_apb_strobes(Env &env);
void test_idle_drop(Env &env);
void test_ring_control(Env &env);
void test_descriptor_garbage(Env &env);

#endif
