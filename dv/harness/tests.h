// Top-level test cases
#ifndef LM_TESTS_H
#define LM_TESTS_H

#include <cstddef>
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "env.h"

struct TestCase {
  const char *name;
  void (*run)(Env &env);
  uint64_t cycle_limit;
};

// One register of the map, with its reset value
struct RegisterSpec {
  const char *name;
  uint32_t address;
  char access;  // R read-only, W read-write, C write-one-to-clear, O write-only
  uint32_t reset;
  uint32_t mask;  // writable bits of a read-write register
};

// Every register, the sixteen SAT_COUNT registers last
std::vector<RegisterSpec> register_map();

// Job shape with the harness's usual loading and output shift, and its stream options
JobConfig shape(int direction, int algorithm, int m, int k, int nb, int nsc, int nsym, int nt);
StreamOptions stream_options(const JobConfig &config);

// Output beats that carry the job's number, over the whole run
std::vector<Beat> beats_of(Env &env, const Job &job);

// A cancelled job gives the beats it would have given without the cancel up to some point, and
// from there zero beats with the aborted flag
struct CancelledOutputs {
  size_t normal = 0;
  size_t cancelled = 0;
  size_t expected = 0;
};

CancelledOutputs check_cancelled(Env &env, const Job &job, bool may_stop_early);

// The reference must give the job the status it was built for, with every flag of flags and none
// of forbidden, so a changed stimulus cannot lose its case
void expect_status(Env &env, const lm::Expected &want, const Job &job, int code, uint32_t flags,
                   uint32_t forbidden = 0);

// Slow memory responses and the given chance of tready on both outputs
void busy_traffic(Env &env, double sink_ready);

// Ticks until done() holds, and fails naming `what` after limit cycles
void wait_until(Env &env, uint64_t limit, const std::string &what, const std::function<bool()> &done);

// Submits the jobs, rings the doorbell and waits until the block has fetched them
void submit_and_fetch(Env &env, const std::vector<Job *> &jobs);

// The completion record of a job, nullptr while there is none
const Completion *find_completion(Env &env, const Job &job);

// The code and flags of a completion word
std::string status_text(uint32_t word);

// Runs the jobs of a file that a check script wrote
void test_jobs_from_file(Env &env);

extern const TestCase kTests[];
extern const int kTestCount;

#endif
