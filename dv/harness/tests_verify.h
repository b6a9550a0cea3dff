// Top-level tests of the block as its user sees it
#ifndef LM_TESTS_VERIFY_H
#define LM_TESTS_VERIFY_H

#include "env.h"

// Cycles from an RE at the port to its report at the watchdog: from the first cycle an RE is
// on the output port, and from the transfer of an RE at the input port
constexpr uint64_t kWatchdogRestartDelay = 3;
constexpr uint64_t kWatchdogInputDelay = 5;

void test_narrow_blocks(Env &env);
void test_apb_strobes(Env &env);
void test_idle_drop(Env &env);
void test_ring_control(Env &env);
void test_descriptor_garbage(Env &env);
void test_watchdog_cycle(Env &env);
void test_watchdog_late(Env &env);

#endif
