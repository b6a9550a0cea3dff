// Testbench environment: the models around lm_top, the reference and the checks
#ifndef LM_ENV_H
#define LM_ENV_H

#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "apb_master.h"
#include "axi_memory.h"
#include "bench.h"
#include "driver.h"
#include "jobs.h"
#include "lm_job_model.h"
#include "streams.h"

std::string flag_text(uint32_t flags);

// Where an output beat belongs, found while comparing
struct BeatLabel {
  int job = -1;  // index into Env::jobs
  int symbol = 0;
  int re = 0;
  int part = 0;
};

class Env {
 public:
  Env(const std::string &test, uint64_t seed);

  Bench bench;
  ApbMaster apb;
  AxiMemory memory;
  StreamSource source;
  StreamSink antenna_sink;
  StreamSink layer_sink;
  Driver driver;
  std::deque<Job> jobs;

  // Memory map
  static constexpr uint64_t kDescriptorBase = 0x31'0000'1000ull;
  static constexpr uint64_t kCompletionBase = 0x31'0002'0000ull;
  static constexpr uint8_t kRecordFill = 0xee;
  uint64_t allocate(uint64_t bytes, uint64_t align);
  uint64_t allocation_mark() const { return next_address_; }
  void rewind(uint64_t mark) { next_address_ = mark; }

  // Reset for the given cycles, then release. An access posted before it
  // starts in the first cycle out of reset. A new epoch starts: the reference
  // sees only jobs and beats from here on.
  void reset(int cycles);
  void new_epoch();
  // A new epoch without a reset: the rings go on where they stand, and the
  // finished jobs' channels, streams and outputs are released
  void next_batch();
  void start(int descriptor_log2 = 6, int completion_log2 = 6);

  // A job: channel in memory, descriptor in the ring
  Job &make_job(const JobConfig &shape, const ChannelOptions &channel = {}, const StreamOptions &stream = {});
  Job &make_job_raw(const Descriptor &descriptor);
  void place(JobConfig &config, int stride_slack = -1);
  void submit(Job &job);
  void stream(const Job &job, double re_period = 0.0, double idle = 0.0, bool hold = false);

  // Runs until every job of the epoch has completed and the outputs are drained
  void finish(uint64_t limit);

  // Reference of the current epoch
  lm::Expected expected();
  std::map<uint32_t, lm::StatusCode> outcomes;
  // Where the stream of a job in outcomes ended, when the test knows it (see lm::JobModel::set_stream_end)
  std::map<uint32_t, int64_t> stream_ends;
  // Beats of its input when an abort ended a job before its stream, and aborted jobs whose stream
  // ended as after a timeout (see lm::JobModel::set_end_input and set_timeout_stream)
  std::map<uint32_t, std::pair<uint64_t, uint64_t>> end_inputs;
  std::set<uint32_t> timeout_streams;
  // Beats the input of a direction has taken in this epoch, in all or up to a cycle
  uint64_t input_beats(int direction) const { return accepted_[direction == DIR_UPLINK ? 0 : 1].size(); }
  uint64_t input_beats_by(int direction, uint64_t cycle) const;

  // Completion writes as the memory took them, error responses included
  std::vector<AxiWrite> completion_writes;

  // Checks against the reference
  void check_outputs(const lm::Expected &expected, bool prefix_only = false);
  void check_records(const lm::Expected &expected);
  void check_completions(const lm::Expected &expected);
  void check_counters(const lm::Expected &expected);
  void check_zf_residual();
  lm::Expected check_all();

  // Output beats of one job, as labelled by the last check_outputs()
  std::vector<Beat> job_outputs(size_t job) const;

  size_t first_job = 0;  // first job of the epoch
  int job_count = 0;     // --jobs, 0 for the test's own count
  int zf_blocks_checked = 0;
  int zf_probes_checked = 0;

 private:
  void on_write(const AxiWrite &write);
  bool runs(const Job &job) const;

  uint64_t next_address_ = 0x40'0000'0000ull;
  int descriptor_log2_ = 6;
  int completion_log2_ = 6;
  std::vector<lm::Beat> accepted_[2];
  std::vector<uint64_t> accepted_cycles_[2];
  size_t first_output_[2] = {0, 0};
  std::vector<BeatLabel> labels_[2];
  std::map<uint64_t, int> record_writes_;
};

void print_cycles(Env &env);

#endif
