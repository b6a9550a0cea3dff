// Jobs from a file written by a check script, with outputs and records written back
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "lm_regs.h"
#include "tests.h"

namespace {

const char kJobMagic[8] = {'L', 'M', 'J', 'O', 'B', 'S', '1', '\0'};
const char kResultMagic[8] = {'L', 'M', 'R', 'E', 'S', '1', '\0', '\0'};

// Jobs of one batch share the descriptor ring, which holds 64
constexpr int kBatchJobs = 24;

class Reader {
 public:
  Reader(Bench &bench, const std::string &path) : bench_(bench), path_(path), file_(std::fopen(path.c_str(), "rb")) {
    if (!file_) bench_.fail("cannot open job file " + path);
  }
  ~Reader() {
    if (file_) std::fclose(file_);
  }

  void bytes(void *data, size_t count) {
    if (std::fread(data, 1, count, file_) != count) bench_.fail("job file " + path_ + " ends early");
  }
  int32_t word() {
    int32_t value;
    bytes(&value, sizeof value);
    return value;
  }
  bool at_end() { return std::fgetc(file_) == EOF; }

 private:
  Bench &bench_;
  std::string path_;
  std::FILE *file_;
};

class Writer {
 public:
  Writer(Bench &bench, const std::string &path) : bench_(bench), path_(path), file_(std::fopen(path.c_str(), "wb")) {
    if (!file_) bench_.fail("cannot create result file " + path);
  }
  ~Writer() {
    if (file_) std::fclose(file_);
  }

  void bytes(const void *data, size_t count) {
    if (std::fwrite(data, 1, count, file_) != count) bench_.fail("cannot write result file " + path_);
  }
  void word(int32_t value) { bytes(&value, sizeof value); }
  void close() {
    if (std::fclose(file_) != 0) bench_.fail("cannot write result file " + path_);
    file_ = nullptr;
  }

 private:
  Bench &bench_;
  std::string path_;
  std::FILE *file_;
};

std::string file_name(const char *variable, const char *fallback) {
  if (const char *path = std::getenv(variable)) return path;
  const char *dir = std::getenv("LM_TEST_DIR");
  return std::string(dir ? dir : ".") + "/" + fallback;
}

Job read_job(Bench &bench, Reader &in) {
  Job job;
  JobConfig &config = job.config;
  config.direction = in.word();
  config.algorithm = in.word();
  config.m = in.word();
  config.k = in.word();
  config.nb = in.word();
  config.nsc = in.word();
  config.nsym = in.word();
  config.nt = in.word();
  config.noise_var = static_cast<uint32_t>(in.word());
  config.reg_term = static_cast<uint32_t>(in.word());
  config.out_shift = in.word();
  if (config.m < 8 || config.m > 64 || config.k < 1 || config.k > 16 || config.nsc < 1 || config.nsc > 4095 ||
      config.nsym < 1 || config.nsym > 14 || config.nb < 1 || config.nt < 1)
    bench.fail("job file holds a shape the test cannot run: " + config.text());

  job.channel.resize(static_cast<size_t>(config.blocks()));
  for (ChannelBlock &block : job.channel) in.bytes(block.h, sizeof block.h);

  size_t lanes = config.direction == DIR_UPLINK ? static_cast<size_t>(kAntennaLanes * config.beats_per_re())
                                                : static_cast<size_t>(kLayerLanes);
  job.symbols.assign(static_cast<size_t>(config.nsym), Symbol(static_cast<size_t>(config.nsc), ReLanes(lanes)));
  for (Symbol &symbol : job.symbols)
    for (ReLanes &re : symbol) in.bytes(re.data(), lanes * sizeof(uint32_t));
  job.label = config.text();
  return job;
}

// Per job: completion word 0, the output REs with the tuser of their first
// beat, then the block records
void write_results(Env &env, Writer &out, size_t index) {
  const Job &job = env.jobs[index];
  const JobConfig &config = job.config;
  uint32_t status = 0xffffffffu;
  for (const Completion &completion : env.driver.completions)
    if ((completion.words[1] & 0xffff) == static_cast<uint32_t>(job.ring_index)) status = completion.words[0];
  if (status == 0xffffffffu) env.bench.fail("no completion for job " + std::to_string(job.ring_index));
  out.word(static_cast<int32_t>(status));

  std::vector<Beat> beats = env.job_outputs(index);
  int per_re = config.out_beats_per_re();
  if (beats.size() % static_cast<size_t>(per_re))
    env.bench.fail("job " + std::to_string(index) + " gave a partial output RE");
  out.word(static_cast<int32_t>(beats.size() / static_cast<size_t>(per_re)));
  for (const Beat &beat : beats) out.bytes(beat.lanes.data(), beat.lanes.size() * sizeof(uint32_t));
  for (size_t i = 0; i < beats.size(); i += static_cast<size_t>(per_re)) {
    int32_t user = beats[i].user;
    out.word(user);
  }

  for (int block = 0; block < config.blocks(); ++block) {
    uint8_t record[128];
    env.memory.read(config.record_base + 128u * static_cast<uint64_t>(block), record, sizeof record);
    out.bytes(record, sizeof record);
  }
}

}  // namespace

// Every job is compared bit for bit with the reference; the script that wrote
// the file judges the numbers.
void test_jobs_from_file(Env &env) {
  std::string input = file_name("LM_JOB_FILE", "jobs.bin");
  std::string output = file_name("LM_RESULT_FILE", "results.bin");
  Reader in(env.bench, input);
  char magic[8];
  in.bytes(magic, sizeof magic);
  if (std::memcmp(magic, kJobMagic, sizeof magic)) env.bench.fail(input + " is not a job file");
  int count = in.word();
  if (count < 1) env.bench.fail(input + " holds no job");

  env.memory.timing.read_latency_min = 6;
  env.memory.timing.read_latency_max = 30;
  env.memory.timing.r_valid = 0.9;
  env.memory.timing.ar_ready = 0.8;
  env.layer_sink.ready = 0.9;
  env.antenna_sink.ready = 0.9;
  env.reset(10);
  env.start();

  Writer out(env.bench, output);
  out.bytes(kResultMagic, sizeof kResultMagic);
  out.word(count);
  uint64_t mark = env.allocation_mark();
  int done = 0;
  while (done < count) {
    int size = std::min(kBatchJobs, count - done);
    std::vector<size_t> batch;
    for (int i = 0; i < size; ++i) {
      env.jobs.push_back(read_job(env.bench, in));
      Job &job = env.jobs.back();
      env.place(job.config);
      job.config.cookie = static_cast<uint32_t>(done + i) | 0x5a000000u;
      job.descriptor = encode_descriptor(job.config);
      batch.push_back(env.jobs.size() - 1);
    }
    for (size_t index : batch) env.submit(env.jobs[index]);
    env.driver.doorbell();
    env.driver.wait_fetched();
    for (size_t index : batch) env.stream(env.jobs[index], 0.0, 0.05);
    env.finish(4000000);
    if (!env.source.idle()) env.bench.fail("input beats left over after a batch");
    env.check_all();
    for (size_t index : batch) write_results(env, out, index);
    done += size;
    std::printf("%d of %d jobs compared, cycle %llu\n", done, count, static_cast<unsigned long long>(env.bench.cycle()));
    std::fflush(stdout);

    if (done < count) {
      env.next_batch();
      env.driver.write(LM_REG_COUNTER_CLEAR, 1);
      env.rewind(mark);
    }
  }
  if (!in.at_end()) env.bench.fail(input + " holds more than " + std::to_string(count) + " jobs");
  out.close();
}
