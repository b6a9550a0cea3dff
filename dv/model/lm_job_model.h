// Reference model of Lalitpur-MIMO, job level
#ifndef LM_JOB_MODEL_H
#define LM_JOB_MODEL_H

#include <stdint.h>

#include <array>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <utility>
#include <vector>

namespace lm {

enum StatusCode : uint8_t {
  kStatusOk = 0,
  kStatusMalformed = 1,
  kStatusDescErr = 2,
  kStatusAborted = 3,
  kStatusTimeout = 4,
};

enum StatusFlag : uint16_t {
  kFlagDead = 1u << 0,
  kFlagWeak = 1u << 1,
  kFlagRetried = 1u << 2,
  kFlagPivotFail = 1u << 3,
  kFlagHErr = 1u << 4,
  kFlagRecErr = 1u << 5,
  kFlagDropped = 1u << 6,
  kFlagShort = 1u << 7,
  kFlagExcess = 1u << 8,
  kFlagClipped = 1u << 9,
  kFlagOutSat = 1u << 10,
  kFlagMissing = 1u << 11,
};

enum TuserBit : uint16_t {
  kTuserSoj = 1u << 0,
  kTuserExcess = 1u << 1,
  kTuserZeroBlock = 1u << 2,
  kTuserAborted = 1u << 3,
  kTuserClip = 1u << 4,
};

// Sparse byte image of the memory behind the AXI master; unwritten bytes read 0
class Memory {
 public:
  void write(uint64_t addr, const uint8_t *data, size_t count);
  void write32(uint64_t addr, uint32_t value);
  void write16(uint64_t addr, uint16_t value);
  uint8_t read(uint64_t addr) const;
  uint32_t read32(uint64_t addr) const;
  int16_t read_s16(uint64_t addr) const;

 private:
  std::unordered_map<uint64_t, uint8_t> bytes_;
};

// One stream beat. Lane n is bytes 4n to 4n+3, I in the low half.
struct Beat {
  std::vector<uint8_t> data;
  bool last = false;
  uint16_t user = 0;
};

struct OutBeat {
  Beat beat;
  uint32_t job_index = 0;  // ring index of the job it belongs to
  bool ignore = false;     // job outputs are not compared
};

struct BlockRecord {
  uint64_t addr = 0;
  std::array<uint8_t, 128> bytes{};
  uint32_t job_index = 0;
  int t = 0;
  int f = 0;
  bool optional = false;  // may or may not be written (cancelled part of a job)
};

struct Completion {
  uint64_t addr = 0;
  std::array<uint8_t, 32> bytes{};
  std::array<uint8_t, 32> care{};  // bits that must match
  uint32_t job_index = 0;
};

struct Counters {
  uint64_t sat[16] = {};
  uint64_t clip = 0;
  uint64_t drop = 0;
  uint64_t retry = 0;
  uint64_t fail = 0;
  uint64_t dl_sat = 0;
};

struct RingSetup {
  uint64_t desc_base = 0;
  int desc_size_log2 = 0;
  uint32_t desc_head = 0;   // ring index of the first descriptor taken
  uint32_t desc_count = 0;  // descriptors rung, DESC_TAIL - DESC_HEAD
  uint64_t cpl_base = 0;
  int cpl_size_log2 = 0;
  uint32_t cpl_head = 0;
};

struct Faults {
  std::set<uint32_t> desc_error;    // ring indices whose descriptor read returns an error
  std::set<uint64_t> h_error_beat;  // 32-byte H beat addresses that return an error
  std::set<uint64_t> record_error;  // block record addresses whose write returns an error
};

// Decoded descriptor
struct Descriptor {
  int dir = 0;
  int alg = 0;
  int m = 0;
  int k = 0;
  int nb = 0;
  int nsc = 0;
  int nsym = 0;
  int nt = 0;
  uint32_t noise_var = 0;
  uint32_t reg_term = 0;
  int out_shift = 0;
  uint64_t h_base = 0;
  uint32_t h_stride = 0;
  uint64_t rec_base = 0;
  uint32_t cookie = 0;
  int nfb = 0;
  int ntb = 0;
};

bool decode_descriptor(const uint8_t raw[64], Descriptor *desc);  // false when malformed

// Weights of one coherence block, with its sideband and record values
struct BlockWeights {
  int16_t words[32][32][2] = {};
  uint8_t shift[64] = {};
  int8_t base_exp[16] = {};
  uint16_t gain[16] = {};  // g_k per layer (uplink), 0 on the downlink
  int f_exp[64] = {};      // per word (uplink) or per antenna (downlink)
  uint32_t value[16] = {};
  uint32_t dead_mask = 0;  // zero H column, or zero power of a downlink column
  uint32_t weak_mask = 0;
  int retries = 0;
  int failed = 0;
  int poison = 0;
  int s = 0;
  bool zero() const { return failed || poison; }
};

void compute_block(const int16_t h[64][16][2], const Descriptor &desc, int poison, BlockWeights *out);

enum class JobState { kMalformed, kDescErr, kDone, kPending };

struct JobSummary {
  uint32_t index = 0;
  uint8_t jobnum = 0;
  JobState state = JobState::kPending;
  Descriptor desc;
  uint8_t status = 0;
  uint16_t flags = 0;
  uint16_t flags_care = 0xffff;
  bool ignore = false;
  uint64_t res_in = 0;  // REs taken from the stream
};

struct Expected {
  std::vector<OutBeat> mant;
  std::vector<OutBeat> mlyr;
  std::vector<BlockRecord> records;
  std::vector<Completion> completions;
  Counters counters_min;
  Counters counters_max;
  std::vector<JobSummary> jobs;
  std::vector<std::string> notes;  // inputs outside the specification and how they were read
};

class JobModel {
 public:
  Memory memory;
  RingSetup ring;
  Faults faults;
  std::vector<Beat> sant;  // antenna samples in, 128-byte beats
  std::vector<Beat> slyr;  // layer symbols in, 64-byte beats

  // Descriptor bytes by ring index, read in place of the memory image when given
  std::map<uint32_t, std::array<uint8_t, 64>> descriptor_override;

  // Timing-dependent outcomes reported after the fact. The job's status code is
  // forced, its flags, outputs and records are not compared, and counters get a range.
  void set_outcome(uint32_t job_index, StatusCode code);
  // Leave a job's outputs uncompared without changing its status
  void ignore_outputs(uint32_t job_index);
  // Where the stream of a job given an outcome ended, when the test knows it: after `taken` beats
  // of its own stream, 0 when the abort or timeout came before its start of job, or kWholeStream
  // for an abort once the whole stream was in. The open RE is completed. The rest of a timed-out
  // stream is dropped and counted. An aborted job that ingress ends takes the dropped-beat record
  // of its input, and the rest of its stream, and a late start of job naming it with the beats
  // behind it, are discarded without a count or a record. DROPPED and DROP_COUNT are then exact
  // around the job instead of left open. Without it an aborted job takes what comes of its
  // stream, and the beats behind that stream widen the count.
  static constexpr int64_t kWholeStream = -1;
  void set_stream_end(uint32_t job_index, int64_t taken);
  // For a job aborted before its start of job: the least and most beats its input had taken,
  // counted from the first beat of the model's stream, when ingress ended it (the later of the
  // abort and ingress reaching it). Beats dropped on that input where the end cannot be placed
  // leave the DROPPED of the job and of the next job of its input open.
  void set_end_input(uint32_t job_index, uint64_t least, uint64_t most);
  // An aborted job whose abort met its watchdog timeout, so its stream ended as after a timeout
  void set_timeout_stream(uint32_t job_index);

  Expected run() const;

 private:
  std::map<uint32_t, StatusCode> outcome_;
  std::set<uint32_t> ignore_;
  std::map<uint32_t, int64_t> stream_end_;
  std::map<uint32_t, std::pair<int64_t, int64_t>> end_input_;
  std::set<uint32_t> timeout_stream_;
};

// Compare one output stream. Beats of ignored jobs are skipped on both sides by
// their tuser job number. Returns false and a description of the first mismatch.
bool compare_stream(const std::vector<OutBeat> &expected, const std::vector<Beat> &actual, std::string *message);

// Compare an actual completion record with the expected one under its care mask
bool compare_completion(const Completion &expected, const uint8_t actual[32], std::string *message);

}  // namespace lm

#endif
