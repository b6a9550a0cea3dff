// Top-level test cases
#ifndef LM_TESTS_H
#define LM_TESTS_H

#include <cstdint>

#include "env.h"

struct TestCase {
  const char *name;
  void (*run)(Env &env);
  uint64_t cycle_limit;
};

// Job shape with the harness's usual loading and output shift, and its stream options
JobConfig shape(int direction, int algorithm, int m, int k, int nb, int nsc, int nsym, int nt);
StreamOptions stream_options(const JobConfig &config);

// Runs the jobs of a file that a check script wrote
void test_jobs_from_file(Env &env);

extern const TestCase kTests[];
extern const int kTestCount;

#endif
