// Testbench environment and checks
#include "env.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>


namespace {

std::string pair_text(int re, int im) { return "(" + std::to_string(re) + "," + std::to_string(im) + ")"; }

int16_t byte_lane(const std::vector<uint8_t> &data, size_t lane, int part) {
  size_t offset = 4 * lane + 2 * static_cast<size_t>(part);
  return static_cast<int16_t>(data[offset] | (data[offset + 1] << 8));
}

std::string user_text(uint16_t user) {
  char text[96];
  std::snprintf(text, sizeof text, "0x%04x (job %d%s%s%s%s%s)", user, user >> 8, user & kUserStart ? " start" : "",
                user & kUserExcess ? " excess" : "", user & kUserZeroBlock ? " zero-block" : "",
                user & kUserAborted ? " aborted" : "", user & kUserClip ? " clip" : "");
  return text;
}

lm::Beat to_model(const Beat &beat) {
  lm::Beat out;
  out.data.resize(beat.lanes.size() * 4);
  std::memcpy(out.data.data(), beat.lanes.data(), out.data.size());
  out.last = beat.last;
  out.user = beat.user;
  return out;
}

bool overlaps(const AxiFault &fault, uint64_t low, uint64_t high) { return fault.low < high && fault.high > low; }

}  // namespace

std::string flag_text(uint32_t flags) {
  static const char *names[] = {"DEAD",    "WEAK",  "RETRIED", "PIVOT_FAIL", "H_ERR",   "REC_ERR",
                                "DROPPED", "SHORT", "EXCESS",  "CLIPPED",    "OUT_SAT", "MISSING"};
  std::string text;
  for (int bit = 0; bit < 16; ++bit) {
    if (!((flags >> bit) & 1u)) continue;
    if (!text.empty()) text += "|";
    text += bit < 12 ? names[bit] : "bit" + std::to_string(bit);
  }
  return text.empty() ? "none" : text;
}

Env::Env(const std::string &test, uint64_t seed)
    : bench(test, seed),
      apb(bench),
      memory(bench),
      source(bench),
      antenna_sink(bench, PORT_ANTENNA),
      layer_sink(bench, PORT_LAYER),
      driver(bench, apb, memory) {
  bench.add(&apb);
  bench.add(&memory);
  bench.add(&source);
  bench.add(&antenna_sink);
  bench.add(&layer_sink);
  source.on_accept = [this](const Beat &beat) {
    bool antenna = beat.lanes.size() == static_cast<size_t>(kAntennaLanes);
    accepted_[antenna ? 0 : 1].push_back(to_model(beat));
    accepted_cycles_[antenna ? 0 : 1].push_back(bench.cycle());
  };
  memory.on_write = [this](const AxiWrite &write) { on_write(write); };
}

uint64_t Env::input_beats_by(int direction, uint64_t cycle) const {
  const std::vector<uint64_t> &cycles = accepted_cycles_[direction == DIR_UPLINK ? 0 : 1];
  return static_cast<uint64_t>(std::upper_bound(cycles.begin(), cycles.end(), cycle) - cycles.begin());
}

uint64_t Env::allocate(uint64_t bytes, uint64_t align) {
  next_address_ = (next_address_ + align - 1) / align * align;
  uint64_t address = next_address_;
  next_address_ += bytes;
  return address;
}

void Env::new_epoch() {
  first_job = jobs.size();
  accepted_[0].clear();
  accepted_[1].clear();
  accepted_cycles_[0].clear();
  accepted_cycles_[1].clear();
  first_output_[PORT_ANTENNA] = antenna_sink.beats.size();
  first_output_[PORT_LAYER] = layer_sink.beats.size();
  record_writes_.clear();
  outcomes.clear();
  stream_ends.clear();
  end_inputs.clear();
  timeout_streams.clear();
  completion_writes.clear();
  driver.forget_state();
}

void Env::next_batch() {
  for (size_t i = 0; i < jobs.size(); ++i) {
    std::vector<ChannelBlock>().swap(jobs[i].channel);
    std::vector<Symbol>().swap(jobs[i].symbols);
  }
  first_job = jobs.size();
  accepted_[0].clear();
  accepted_[1].clear();
  accepted_cycles_[0].clear();
  accepted_cycles_[1].clear();
  antenna_sink.beats.clear();
  antenna_sink.cycles.clear();
  layer_sink.beats.clear();
  layer_sink.cycles.clear();
  first_output_[PORT_ANTENNA] = 0;
  first_output_[PORT_LAYER] = 0;
  labels_[0].clear();
  labels_[1].clear();
  record_writes_.clear();
  outcomes.clear();
  stream_ends.clear();
  end_inputs.clear();
  timeout_streams.clear();
  completion_writes.clear();
  driver.completions.clear();
}

void Env::reset(int cycles) {
  bench.set_reset(true);
  bench.ticks(static_cast<uint64_t>(cycles));
  new_epoch();
  bench.set_reset(false);
  bench.tick();
}

void Env::start(int descriptor_log2, int completion_log2) {
  descriptor_log2_ = descriptor_log2;
  completion_log2_ = completion_log2;
  memory.fill(kCompletionBase, 32u << completion_log2, 0xcc);
  driver.start(kDescriptorBase, descriptor_log2, kCompletionBase, completion_log2);
}

// Jobs

void Env::place(JobConfig &config, int stride_slack) {
  if (stride_slack < 0) stride_slack = bench.uniform(0, 3);
  config.h_stride = config.block_bytes() + 32u * static_cast<uint32_t>(stride_slack);
  // An H base off the 4 KiB grid makes the block split bursts at page ends
  uint64_t bytes = static_cast<uint64_t>(config.h_stride) * static_cast<uint64_t>(std::max(config.blocks(), 1));
  config.h_base = allocate(bytes + 8192, 4096) + 32u * static_cast<uint64_t>(bench.uniform(0, 127));
  config.record_base = allocate(128u * static_cast<uint64_t>(std::max(config.blocks(), 1)), 128);
}

Job &Env::make_job(const JobConfig &shape, const ChannelOptions &channel, const StreamOptions &stream) {
  jobs.emplace_back();
  Job &job = jobs.back();
  job.config = shape;
  place(job.config);
  if (job.config.cookie == 0) job.config.cookie = static_cast<uint32_t>(bench.rng()()) | 1u;
  job.descriptor = encode_descriptor(job.config);
  job.channel = make_channel(bench, job.config, channel);
  job.symbols = make_symbols(bench, job.config, job.channel, stream);
  job.zf_probes = stream.zf_probes;
  job.label = job.config.text();
  return job;
}

Job &Env::make_job_raw(const Descriptor &descriptor) {
  jobs.emplace_back();
  Job &job = jobs.back();
  job.descriptor = descriptor;
  job.config = decode_descriptor(descriptor);
  job.label = "raw descriptor " + job.config.text();
  return job;
}

void Env::submit(Job &job) {
  if (!job.channel.empty()) {
    write_channel(memory, bench, job.config, job.channel);
    memory.fill(job.config.record_base, 128u * static_cast<size_t>(job.config.blocks()), kRecordFill);
  }
  driver.post(job);
}

void Env::stream(const Job &job, double re_period, double idle, bool hold) {
  StreamSegment segment = stream_segment(job);
  segment.re_period = re_period;
  segment.idle = idle;
  segment.hold = hold;
  source.push(std::move(segment));
}

void Env::finish(uint64_t limit) {
  driver.wait_completions(jobs.size() - first_job, limit);
  // Nothing may follow the last completion
  bench.ticks(64);
}

bool Env::runs(const Job &job) const {
  if (descriptor_malformed(job.descriptor)) return false;
  uint64_t slot = driver.slot_address(job.ring_index);
  for (const AxiFault &fault : memory.faults)
    if (fault.on_read && overlaps(fault, slot, slot + 64)) return false;
  return true;
}

// Writes land only in record slots of running jobs and in completion slots

void Env::on_write(const AxiWrite &write) {
  uint64_t end = write.address + 32u * static_cast<uint64_t>(write.beats);
  if (write.address >= kCompletionBase && end <= kCompletionBase + (32u << completion_log2_)) {
    if (write.beats != 1) bench.fail("completion write of " + std::to_string(write.beats) + " beats to " + hex(write.address));
    completion_writes.push_back(write);
    return;
  }
  for (size_t i = first_job; i < jobs.size(); ++i) {
    const Job &job = jobs[i];
    if (!runs(job)) continue;
    uint64_t low = job.config.record_base;
    uint64_t high = low + 128u * static_cast<uint64_t>(job.config.blocks());
    if (write.address < low || write.address >= high) continue;
    if (write.address % 128 || write.beats % 4 || end > high)
      bench.fail("record write of " + std::to_string(write.beats) + " beats to " + hex(write.address) +
                 " is not whole records of one job");
    for (uint64_t address = write.address; address < end; address += 128)
      if (++record_writes_[address] > 1) bench.fail("block record at " + hex(address) + " written twice");
    return;
  }
  bench.fail("write of " + std::to_string(write.beats) + " beats to " + hex(write.address) +
             ", outside every record and completion slot");
}

// Reference

lm::Expected Env::expected() {
  lm::JobModel model;
  model.ring.desc_base = kDescriptorBase;
  model.ring.desc_size_log2 = descriptor_log2_;
  model.ring.desc_head = first_job < jobs.size() ? static_cast<uint32_t>(jobs[first_job].ring_index) : 0;
  model.ring.desc_count = static_cast<uint32_t>(jobs.size() - first_job);
  model.ring.cpl_base = kCompletionBase;
  model.ring.cpl_size_log2 = completion_log2_;
  model.ring.cpl_head = model.ring.desc_head;

  for (size_t i = first_job; i < jobs.size(); ++i) {
    const Job &job = jobs[i];
    uint32_t index = static_cast<uint32_t>(job.ring_index);
    std::array<uint8_t, 64> raw;
    std::memcpy(raw.data(), job.descriptor.data(), 64);
    model.descriptor_override[index] = raw;

    uint64_t slot = driver.slot_address(job.ring_index);
    for (const AxiFault &fault : memory.faults)
      if (fault.on_read && overlaps(fault, slot, slot + 64)) model.faults.desc_error.insert(index);
    if (!runs(job)) continue;

    const JobConfig &config = job.config;
    std::vector<uint8_t> bytes(config.block_bytes());
    for (int block = 0; block < config.blocks(); ++block) {
      uint64_t address = config.h_base + static_cast<uint64_t>(block) * config.h_stride;
      memory.read(address, bytes.data(), bytes.size());
      model.memory.write(address, bytes.data(), bytes.size());
      for (uint64_t beat = address; beat < address + bytes.size(); beat += 32)
        for (const AxiFault &fault : memory.faults)
          if (fault.on_read && overlaps(fault, beat, beat + 32)) model.faults.h_error_beat.insert(beat);
      uint64_t record = config.record_base + 128u * static_cast<uint64_t>(block);
      for (const AxiFault &fault : memory.faults)
        if (fault.on_write && overlaps(fault, record, record + 128)) model.faults.record_error.insert(record);
    }
  }
  model.sant = accepted_[0];
  model.slyr = accepted_[1];
  for (const auto &outcome : outcomes) model.set_outcome(outcome.first, outcome.second);
  for (const auto &end : stream_ends) model.set_stream_end(end.first, end.second);
  for (const auto &end : end_inputs) model.set_end_input(end.first, end.second.first, end.second.second);
  for (uint32_t index : timeout_streams) model.set_timeout_stream(index);

  lm::Expected result = model.run();
  for (const std::string &note : result.notes) bench.note("reference: " + note);
  return result;
}

// Checks

void Env::check_outputs(const lm::Expected &expected, bool prefix_only) {
  std::map<uint32_t, int> job_of_index;
  for (size_t i = first_job; i < jobs.size(); ++i) job_of_index[static_cast<uint32_t>(jobs[i].ring_index)] = static_cast<int>(i);

  for (int port : {PORT_LAYER, PORT_ANTENNA}) {
    const std::vector<lm::OutBeat> &want = port == PORT_LAYER ? expected.mlyr : expected.mant;
    const std::vector<Beat> &all = port == PORT_LAYER ? layer_sink.beats : antenna_sink.beats;
    const char *name = port == PORT_LAYER ? "mlyr" : "mant";
    std::vector<BeatLabel> &labels = labels_[port];
    labels.assign(all.size(), BeatLabel{});

    std::map<int, uint8_t> ignored;
    for (const lm::OutBeat &beat : want)
      if (beat.ignore) ignored[static_cast<uint8_t>(beat.job_index)] = 1;
    auto skip = [&](size_t &j, int keep) {
      while (j < all.size() && ignored.count(all[j].user >> 8) && (all[j].user >> 8) != keep) ++j;
    };

    // Symbol and RE of each expected beat, by counting within its job
    std::map<uint32_t, BeatLabel> position;
    size_t j = first_output_[port];
    for (size_t i = 0; i < want.size(); ++i) {
      const lm::OutBeat &beat = want[i];
      BeatLabel &at = position[beat.job_index];
      int job_number = job_of_index.count(beat.job_index) ? job_of_index[beat.job_index] : -1;
      const Job *job = job_number >= 0 ? &jobs[static_cast<size_t>(job_number)] : nullptr;
      BeatLabel label = at;
      label.job = job_number;
      int per_re = job ? job->config.out_beats_per_re() : 1;
      if (++at.part == per_re) {
        at.part = 0;
        ++at.re;
      }
      if (beat.beat.last) {
        at.re = 0;
        at.part = 0;
        ++at.symbol;
      }
      if (beat.ignore) continue;

      skip(j, static_cast<uint8_t>(beat.job_index));
      char where[360];
      std::snprintf(where, sizeof where, "MISMATCH %s beat %zu, job %d (ring %u, %s) symbol %d RE %d beat %d of the RE: ",
                    name, j - first_output_[port], job_number, beat.job_index, job ? job->label.c_str() : "?",
                    label.symbol, label.re, label.part);
      if (j == all.size()) {
        if (prefix_only) break;
        bench.fail(std::string(where) + "missing, " + std::to_string(j - first_output_[port]) + " beats came");
      }
      const Beat &got = all[j];
      if (got.user != beat.beat.user)
        bench.fail(std::string(where) + "tuser expected " + user_text(beat.beat.user) + " got " + user_text(got.user));
      if (got.last != beat.beat.last)
        bench.fail(std::string(where) + "tlast expected " + std::to_string(beat.beat.last) + " got " +
                   std::to_string(got.last));
      for (size_t lane = 0; lane < got.lanes.size(); ++lane) {
        int want_re = byte_lane(beat.beat.data, lane, 0), want_im = byte_lane(beat.beat.data, lane, 1);
        if (lane_re(got.lanes[lane]) == want_re && lane_im(got.lanes[lane]) == want_im) continue;
        bench.fail(std::string(where) + "lane " + std::to_string(lane) + " expected " + pair_text(want_re, want_im) +
                   " got " + pair_text(lane_re(got.lanes[lane]), lane_im(got.lanes[lane])));
      }
      labels[j] = label;
      ++j;
    }
    skip(j, -1);
    if (j != all.size())
      bench.fail(std::string("MISMATCH ") + name + ": " + std::to_string(all.size() - j) +
                 " beats more than expected, the first " + user_text(all[j].user));
  }

  // One output RE per input RE, per job
  if (prefix_only) return;
  for (const lm::JobSummary &summary : expected.jobs) {
    if (summary.ignore || summary.state != lm::JobState::kDone) continue;
    if (!job_of_index.count(summary.index)) continue;
    const Job &job = jobs[static_cast<size_t>(job_of_index[summary.index])];
    int port = job.config.direction == DIR_UPLINK ? PORT_LAYER : PORT_ANTENNA;
    uint64_t beats = 0;
    for (size_t i = first_output_[port]; i < labels_[port].size(); ++i)
      if (labels_[port][i].job == job_of_index[summary.index]) ++beats;
    uint64_t res = beats / static_cast<uint64_t>(job.config.out_beats_per_re());
    if (res != summary.res_in)
      bench.fail("job " + std::to_string(summary.index) + " took " + std::to_string(summary.res_in) +
                 " REs in and gave " + std::to_string(res) + " out");
  }
}

void Env::check_records(const lm::Expected &expected) {
  static const char *fields[] = {"value", "dead mask", "weak mask", "retries", "flags", "s", "job number", "t", "f", "padding"};
  auto field_of = [](int byte) {
    if (byte < 64) return 0;
    if (byte < 66) return 1;
    if (byte < 68) return 2;
    if (byte < 72) return byte - 65;
    if (byte < 74) return 7;
    if (byte < 76) return 8;
    return 9;
  };
  for (const lm::BlockRecord &record : expected.records) {
    uint8_t got[128];
    memory.read(record.addr, got, sizeof got);
    // A write that drew an error response left memory as it was, so only its arrival is checked
    bool refused = false;
    for (const AxiFault &fault : memory.faults)
      if (fault.on_write && overlaps(fault, record.addr, record.addr + 128)) refused = true;
    if (refused) {
      if (!record.optional && !record_writes_.count(record.addr))
        bench.fail("MISMATCH block record of job " + std::to_string(record.job_index) + " t " + std::to_string(record.t) +
                   " f " + std::to_string(record.f) + " at " + hex(record.addr) + " was never written");
      continue;
    }
    if (record.optional) {
      bool untouched = true;
      for (uint8_t byte : got) untouched = untouched && byte == kRecordFill;
      if (untouched) continue;
    }
    for (int byte = 0; byte < 128; ++byte) {
      if (got[byte] == record.bytes[static_cast<size_t>(byte)]) continue;
      uint32_t want_word, got_word;
      std::memcpy(&want_word, record.bytes.data() + (byte & ~3), 4);
      std::memcpy(&got_word, got + (byte & ~3), 4);
      int field = field_of(byte);
      char text[400];
      std::snprintf(text, sizeof text,
                    "MISMATCH block record of job %u t %d f %d at %s: %s%s (byte %d), word expected 0x%08x got 0x%08x%s",
                    record.job_index, record.t, record.f, hex(record.addr).c_str(), fields[field],
                    field == 0 ? (" of layer " + std::to_string(byte / 4)).c_str() : "", byte, want_word, got_word,
                    record_writes_.count(record.addr) ? "" : ", never written");
      bench.fail(text);
    }
  }
}

void Env::check_completions(const lm::Expected &expected) {
  const std::vector<Completion> &got = driver.completions;
  if (got.size() != expected.completions.size())
    bench.fail("MISMATCH " + std::to_string(got.size()) + " completions, expected " +
               std::to_string(expected.completions.size()));
  for (size_t i = 0; i < got.size(); ++i) {
    const lm::Completion &want = expected.completions[i];
    uint8_t bytes[32];
    std::memcpy(bytes, got[i].words.data(), 32);
    std::string message;
    if (lm::compare_completion(want, bytes, &message)) continue;
    uint32_t want_word0, got_word0;
    std::memcpy(&want_word0, want.bytes.data(), 4);
    std::memcpy(&got_word0, bytes, 4);
    char detail[200];
    std::snprintf(detail, sizeof detail, "; expected code %u flags %s, got job %u code %u flags %s", (want_word0 >> 8) & 0xf,
                  flag_text(want_word0 >> 16).c_str(), got_word0 & 0xff, (got_word0 >> 8) & 0xf,
                  flag_text(got_word0 >> 16).c_str());
    bench.fail("MISMATCH completion " + std::to_string(i) + ": " + message + detail);
  }
}

void Env::check_counters(const lm::Expected &expected) {
  struct Item {
    std::string name;
    uint32_t address;
    uint64_t low;
    uint64_t high;
  };
  const lm::Counters &low = expected.counters_min;
  const lm::Counters &high = expected.counters_max;
  std::vector<Item> items;
  for (int k = 0; k < 16; ++k)
    items.push_back({"SAT_COUNT" + std::to_string(k), LM_REG_SAT_COUNT(k), low.sat[k], high.sat[k]});
  items.push_back({"CLIP_COUNT", LM_REG_CLIP_COUNT, low.clip, high.clip});
  items.push_back({"DROP_COUNT", LM_REG_DROP_COUNT, low.drop, high.drop});
  items.push_back({"RETRY_COUNT", LM_REG_RETRY_COUNT, low.retry, high.retry});
  items.push_back({"FAIL_COUNT", LM_REG_FAIL_COUNT, low.fail, high.fail});
  items.push_back({"DL_SAT_COUNT", LM_REG_DL_SAT_COUNT, low.dl_sat, high.dl_sat});
  for (const Item &item : items) {
    uint32_t got = driver.read(item.address);
    uint64_t least = std::min<uint64_t>(item.low, 0xffffffffu), most = std::min<uint64_t>(item.high, 0xffffffffu);
    if (got < least || got > most)
      bench.fail("MISMATCH counter " + item.name + " expected " + std::to_string(least) +
                 (most != least ? " to " + std::to_string(most) : "") + " got " + std::to_string(got));
  }
}

// ZF residual. For clean, well-conditioned uplink ZF blocks the stored weights
// satisfy |W H - I| <= 2^-8. We check the model's weights directly and the
// block's through probe REs, which carry column j of H. With an output shift
// of 14 such an RE comes out as 2^14 (W H)[k][j].
void Env::check_zf_residual() {
  const double bound = std::ldexp(1.0, -8);
  std::map<std::pair<int, int>, bool> clean;
  for (size_t i = first_job; i < jobs.size(); ++i) {
    const Job &job = jobs[i];
    const JobConfig &config = job.config;
    if (!runs(job) || config.direction != DIR_UPLINK || config.algorithm != ALG_ZF || job.channel.empty()) continue;
    lm::Descriptor descriptor;
    std::array<uint8_t, 64> raw;
    std::memcpy(raw.data(), job.descriptor.data(), 64);
    lm::decode_descriptor(raw.data(), &descriptor);
    for (int b = 0; b < config.blocks(); ++b) {
      uint64_t address = config.h_base + static_cast<uint64_t>(b) * config.h_stride;
      bool poisoned = false;
      for (const AxiFault &fault : memory.faults)
        if (fault.on_read && overlaps(fault, address, address + config.block_bytes())) poisoned = true;
      const ChannelBlock &h = job.channel[static_cast<size_t>(b)];
      if (poisoned || condition_number(h.h, config.m, config.k) > 1e3) continue;
      static lm::BlockWeights weights;
      lm::compute_block(h.h, descriptor, 0, &weights);
      if (weights.retries || weights.dead_mask || weights.weak_mask || weights.failed) continue;
      clean[{static_cast<int>(i), b}] = true;
      ++zf_blocks_checked;
      for (int k = 0; k < config.k; ++k) {
        for (int j = 0; j < config.k; ++j) {
          double re = 0.0, im = 0.0;
          for (int a = 0; a < config.m; ++a) {
            int word = 2 * k + a / 32;
            double scale = weights.gain[k] * std::ldexp(1.0, -weights.f_exp[word]);
            double wr = weights.words[word][a % 32][0] * scale, wi = weights.words[word][a % 32][1] * scale;
            re += wr * h.h[a][j][0] - wi * h.h[a][j][1];
            im += wr * h.h[a][j][1] + wi * h.h[a][j][0];
          }
          double error = std::hypot(re - (k == j ? 1.0 : 0.0), im);
          if (error > bound)
            bench.fail("ZF residual of the reference weights: job " + std::to_string(i) + " block " +
                       std::to_string(b) + " |(W H - I)[" + std::to_string(k) + "][" + std::to_string(j) +
                       "]| = " + std::to_string(error));
        }
      }
    }
  }

  const std::vector<Beat> &got = layer_sink.beats;
  for (size_t i = first_output_[PORT_LAYER]; i < got.size() && i < labels_[PORT_LAYER].size(); ++i) {
    const BeatLabel &label = labels_[PORT_LAYER][i];
    if (label.job < 0) continue;
    const Job &job = jobs[static_cast<size_t>(label.job)];
    const JobConfig &config = job.config;
    if (!job.zf_probes || config.out_shift != 14 || label.re >= config.nsc) continue;
    if (!clean.count({label.job, block_of(config, label.symbol, label.re)})) continue;
    int first_symbol = (label.symbol / config.nt) * config.nt;
    int first_sc = (label.re / config.nb) * config.nb;
    int width = std::min(config.nb, config.nsc - first_sc);
    int column = (label.symbol - first_symbol) * width + (label.re - first_sc);
    if (column >= config.k) continue;
    ++zf_probes_checked;
    for (int k = 0; k < config.k; ++k) {
      uint32_t value = got[i].lanes[static_cast<size_t>(k)];
      double error = std::hypot(lane_re(value) - (k == column ? 16384.0 : 0.0), static_cast<double>(lane_im(value)));
      if (error > 16384.0 * bound + 2.0)
        bench.fail("ZF residual on the outputs: job " + std::to_string(label.job) + " symbol " +
                   std::to_string(label.symbol) + " RE " + std::to_string(label.re) + " layer " + std::to_string(k) +
                   " for column " + std::to_string(column) + " gave " + pair_text(lane_re(value), lane_im(value)));
    }
  }
}

lm::Expected Env::check_all() {
  lm::Expected want = expected();
  check_completions(want);
  check_outputs(want);
  check_records(want);
  check_counters(want);
  check_zf_residual();
  return want;
}

std::vector<Beat> Env::job_outputs(size_t job) const {
  int port = jobs[job].config.direction == DIR_UPLINK ? PORT_LAYER : PORT_ANTENNA;
  const std::vector<Beat> &all = port == PORT_LAYER ? layer_sink.beats : antenna_sink.beats;
  std::vector<Beat> beats;
  for (size_t i = 0; i < labels_[port].size() && i < all.size(); ++i)
    if (labels_[port][i].job == static_cast<int>(job)) beats.push_back(all[i]);
  return beats;
}

void print_cycles(Env &env) {
  if (env.zf_blocks_checked)
    std::printf("ZF residual checked on %d blocks and %d probe REs\n", env.zf_blocks_checked, env.zf_probes_checked);
  std::printf("AXI: %llu read bursts, at most %d outstanding, %llu write bursts\n",
              static_cast<unsigned long long>(env.memory.read_bursts()), env.memory.max_outstanding_reads(),
              static_cast<unsigned long long>(env.memory.write_bursts()));
  std::printf("simulated cycles %llu\n", static_cast<unsigned long long>(env.bench.cycle()));
}
