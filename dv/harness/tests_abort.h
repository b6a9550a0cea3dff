// Top-level test of aborts that end a job's stream at once
#ifndef LM_TESTS_ABORT_H
#define LM_TESTS_ABORT_H

#include <cstddef>
#include <vector>

#include "env.h"
#include "tests.h"

void test_abort_stream(Env &env);

// The outputs of a job aborted after it had taken between `least` and `most` beats of its stream,
// against the model's outputs of the job without the abort
CancelledOutputs check_cut_outputs(Env &env, const Job &job, size_t least, size_t most);

// The status and DROPPED flag that a case is built to give a job
struct Outcome {
  const Job *job;
  int code;
  bool dropped;
};

// Checks each outcome against the reference first, so that a stimulus that no longer builds its
// case is reported as such, and then against the job's completion
void check_outcomes(Env &env, const lm::Expected &want, const std::vector<Outcome> &outcomes);

// Beats of no waiting job with random lanes, a start of job naming `named` on the first when
// `start` is set, and tlast on the last
std::vector<Beat> stray_beats(Env &env, int direction, int named, int count, bool start);

#endif
