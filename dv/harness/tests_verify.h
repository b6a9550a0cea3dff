// Top-level tests of the block as its user sees it
#ifndef LM_TESTS_VERIFY_H
#define LM_TESTS_VERIFY_H

#include <cstdint>
#include <string>
#include <vector>

#include "env.h"

// Cycles from an RE at the port to its report at the watchdog: from the first cycle an RE is
// on the output port, and from the transfer of an RE at the input port
constexpr uint64_t kWatchdogRestartDelay = 3;
constexpr uint64_t kWatchdogInputDelay = 4;

// A visit bound by its load runs from its swap decision to the next one, 41
// cycles (microarchitecture chapter, Loads and swaps and Array budget)
constexpr int kLoadBoundVisit = 41;

// Waits until PROGRESS shows count time blocks of the job ready
void wait_time_blocks(Env &env, const Job &job, uint32_t count);

// Visits of one job in stream order, block f of a symbol holding subcarriers f nb up to the band
// edge. Inside a visit the REs must leave per_re cycles apart. A visit is timed from its first RE
// to the next visit's first RE, and only where that RE waited for its weights, longer than the
// latency.
struct VisitTiming {
  int visits = 0;
  int shortest = INT32_MAX;
  int longest = 0;
  int crossings = 0;
  int wrong_visits = 0;
  int wrong_gaps = 0;
  int not_waiting = 0;
  std::string first_wrong;
};

VisitTiming time_visits(const JobConfig &config, const std::vector<uint64_t> &arrive,
                        const std::vector<uint64_t> &leave, uint64_t per_re, uint64_t latency);

void test_narrow_blocks(Env &env);
void test_apb_strobes(Env &env);
void test_idle_drop(Env &env);
void test_ring_control(Env &env);
void test_descriptor_garbage(Env &env);
void test_watchdog_cycle(Env &env);
void test_watchdog_late(Env &env);

#endif
