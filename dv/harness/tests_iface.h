// Top-level tests of the interface chapter's timing and arbitration rules
#ifndef LM_TESTS_IFACE_H
#define LM_TESTS_IFACE_H

#include "env.h"

void test_apb_error_phase(Env &env);
void test_irq_enable(Env &env);
void test_same_cycle(Env &env);
void test_cancel_h_read(Env &env);
void test_other_direction(Env &env);
void test_other_input_drop(Env &env);

#endif
