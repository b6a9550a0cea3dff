// Top-level tests of the registered paths between units
#ifndef LM_TESTS_STRUCTURE_H
#define LM_TESTS_STRUCTURE_H

#include "env.h"

void test_pack_shapes(Env &env);
void test_backpressure_ul(Env &env);
void test_backpressure_dl(Env &env);
void test_grant_spacing(Env &env);
void test_grant_spacing_dl(Env &env);
void test_issue_tags(Env &env);
void test_swap_reset(Env &env);

#endif
