// Reference model of Lalitpur-MIMO, job level
#include "lm_job_model.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <deque>

#include "lm_model.h"

namespace lm {

// Memory image

void Memory::write(uint64_t addr, const uint8_t *data, size_t count) {
  for (size_t i = 0; i < count; ++i) bytes_[addr + i] = data[i];
}

void Memory::write32(uint64_t addr, uint32_t value) {
  for (int i = 0; i < 4; ++i) bytes_[addr + i] = static_cast<uint8_t>(value >> (8 * i));
}

void Memory::write16(uint64_t addr, uint16_t value) {
  bytes_[addr] = static_cast<uint8_t>(value);
  bytes_[addr + 1] = static_cast<uint8_t>(value >> 8);
}

uint8_t Memory::read(uint64_t addr) const {
  auto it = bytes_.find(addr);
  return it == bytes_.end() ? 0 : it->second;
}

uint32_t Memory::read32(uint64_t addr) const {
  uint32_t value = 0;
  for (int i = 0; i < 4; ++i) value |= static_cast<uint32_t>(read(addr + i)) << (8 * i);
  return value;
}

int16_t Memory::read_s16(uint64_t addr) const {
  return static_cast<int16_t>(read(addr) | (read(addr + 1) << 8));
}

namespace {

uint32_t get32(const uint8_t *raw, int word) {
  const uint8_t *p = raw + 4 * word;
  return p[0] | (p[1] << 8) | (p[2] << 16) | (static_cast<uint32_t>(p[3]) << 24);
}

template <size_t N>
void put16(std::array<uint8_t, N> &bytes, size_t offset, uint32_t value) {
  bytes[offset] = static_cast<uint8_t>(value);
  bytes[offset + 1] = static_cast<uint8_t>(value >> 8);
}

template <size_t N>
void put32(std::array<uint8_t, N> &bytes, size_t offset, uint32_t value) {
  for (int i = 0; i < 4; ++i) bytes[offset + i] = static_cast<uint8_t>(value >> (8 * i));
}

int16_t lane_part(const std::vector<uint8_t> &data, int lane, int part) {
  size_t offset = 4 * lane + 2 * part;
  if (offset + 1 >= data.size()) return 0;
  return static_cast<int16_t>(data[offset] | (data[offset + 1] << 8));
}

void set_lane(std::vector<uint8_t> &data, int lane, int16_t re, int16_t im) {
  uint16_t ure = static_cast<uint16_t>(re);
  uint16_t uim = static_cast<uint16_t>(im);
  data[4 * lane] = static_cast<uint8_t>(ure);
  data[4 * lane + 1] = static_cast<uint8_t>(ure >> 8);
  data[4 * lane + 2] = static_cast<uint8_t>(uim);
  data[4 * lane + 3] = static_cast<uint8_t>(uim >> 8);
}

bool clipped(int16_t v) { return v == 32767 || v == -32768; }

void add_counters(Counters &to, const Counters &from) {
  for (int k = 0; k < 16; ++k) to.sat[k] += from.sat[k];
  to.clip += from.clip;
  to.drop += from.drop;
  to.retry += from.retry;
  to.fail += from.fail;
  to.dl_sat += from.dl_sat;
}

// One RE as ingress framed it
struct Re {
  int sym = 0;
  int n = 0;
  int t = 0;
  int f = 0;
  bool first = false;
  bool excess = false;
  bool clip = false;
  bool last = false;
  int16_t lanes[64][2] = {};
};

enum class StreamEnd { kNone, kComplete, kShort, kMissing };

struct JobRun {
  uint32_t index = 0;
  uint8_t jobnum = 0;
  Descriptor desc;
  JobState state = JobState::kPending;
  bool takes_stream = false;
  bool overridden = false;
  bool ignore = false;
  StatusCode forced = kStatusOk;
  bool aborted = false;    // ended by its abort, so the later part of its stream is discarded
  bool end_known = false;  // the test says where an overridden job's stream ended
  int64_t taken = 0;       // beats its stream took before the abort or timeout, or JobModel::kWholeStream
  int64_t end_least = -1;  // beats of its input when an abort ended it before its stream, at least
  int64_t end_most = -1;   // and at most, if known
  uint64_t loose_drops = 0;     // beats of its input dropped while it waited
  uint64_t discarded_clip = 0;  // discarded beats of its cut stream with a clipped lane

  // Stream
  StreamEnd end = StreamEnd::kNone;
  bool started = false;
  int sym = 0;
  int n = 0;
  int beat_in_re = 0;
  Re open;
  std::vector<Re> res;
  uint64_t beats = 0;
  uint16_t stream_flags = 0;
  bool dropped_unsure = false;
};

}  // namespace

// Descriptor

bool decode_descriptor(const uint8_t raw[64], Descriptor *desc) {
  uint32_t w0 = get32(raw, 0);
  uint32_t w1 = get32(raw, 1);
  desc->dir = w0 & 1;
  desc->alg = (w0 >> 1) & 3;
  desc->m = (w0 >> 8) & 0x7f;
  desc->k = (w0 >> 16) & 0x1f;
  desc->nb = (w0 >> 24) & 0x1f;
  desc->nsc = w1 & 0xfff;
  desc->nsym = (w1 >> 16) & 0xf;
  desc->nt = (w1 >> 24) & 0xf;
  desc->noise_var = get32(raw, 2);
  desc->reg_term = get32(raw, 3);
  desc->out_shift = static_cast<int8_t>(get32(raw, 4) & 0xff);
  desc->h_base = get32(raw, 6) | (static_cast<uint64_t>(get32(raw, 7) & 0xff) << 32);
  desc->h_stride = get32(raw, 8) & 0xffffff;
  desc->rec_base = get32(raw, 10) | (static_cast<uint64_t>(get32(raw, 11) & 0xff) << 32);
  desc->cookie = get32(raw, 12);
  desc->nfb = desc->nb ? (desc->nsc + desc->nb - 1) / desc->nb : 0;
  desc->ntb = desc->nt ? (desc->nsym + desc->nt - 1) / desc->nt : 0;

  const Descriptor &d = *desc;
  bool malformed = d.alg == 3 || d.m % 8 != 0 || d.m < 8 || d.m > 64 || d.k < 1 || d.k > 16 || d.k > d.m ||
                   d.nb < 1 || d.nb > 16 || d.nt < 1 || d.nt > 14 || d.nsym < 1 || d.nsym > 14 || d.nsc == 0 ||
                   d.nfb > 207 || d.h_base % 32 != 0 || d.h_stride % 32 != 0 ||
                   d.h_stride < 4u * d.k * d.m || d.rec_base % 128 != 0;
  return !malformed;
}

// Weights of one block

void compute_block(const int16_t h[64][16][2], const Descriptor &desc, int poison, BlockWeights *out) {
  uint32_t a[136][2];
  uint32_t ginv[136][2];
  int16_t hi[16][16][2];
  int16_t lo[16][16][2];
  int e[16];
  lm_model_gram(h, desc.m, desc.k, desc.alg, desc.noise_var, desc.reg_term, poison, a, &out->s, &out->dead_mask);
  lm_model_chol(a, desc.k, out->dead_mask, poison, ginv, &out->retries, &out->failed);
  lm_model_post(ginv, desc.k, desc.dir, out->s, out->failed, poison, out->dead_mask, hi, lo, e);
  uint32_t live = lm_model_live_mask(desc.k, out->dead_mask, out->failed, poison);
  uint32_t unpowered = 0;
  lm_model_build(ginv, hi, lo, h, desc.m, desc.k, desc.dir, e, out->s, desc.noise_var, live, out->words,
                 out->shift, out->base_exp, out->value, &out->weak_mask, &unpowered, out->gain);
  out->dead_mask |= unpowered;
  out->poison = poison;
  if (desc.dir == LM_DIR_UL) {
    for (int w = 0; w < 32; ++w) out->f_exp[w] = out->base_exp[w / 2] - out->shift[w];
  } else {
    for (int a = 0; a < 64; ++a) out->f_exp[a] = out->base_exp[0] - out->shift[a];
  }
}

// Job model

void JobModel::set_outcome(uint32_t job_index, StatusCode code) { outcome_[job_index] = code; }

void JobModel::ignore_outputs(uint32_t job_index) { ignore_.insert(job_index); }

void JobModel::set_stream_end(uint32_t job_index, int64_t taken) { stream_end_[job_index] = taken; }

void JobModel::set_end_input(uint32_t job_index, uint64_t least, uint64_t most) {
  end_input_[job_index] = {static_cast<int64_t>(least), static_cast<int64_t>(std::max(least, most))};
}

void JobModel::set_timeout_stream(uint32_t job_index) { timeout_stream_.insert(job_index); }

Expected JobModel::run() const {
  Expected result;
  std::vector<JobRun> jobs(ring.desc_count);
  const uint32_t desc_entries = 1u << ring.desc_size_log2;

  // Descriptors
  for (uint32_t i = 0; i < ring.desc_count; ++i) {
    JobRun &job = jobs[i];
    job.index = (ring.desc_head + i) & 0xffff;
    job.jobnum = static_cast<uint8_t>(job.index);
    auto forced = outcome_.find(job.index);
    job.overridden = forced != outcome_.end();
    if (job.overridden) job.forced = forced->second;
    job.aborted = job.overridden && job.forced == kStatusAborted && !timeout_stream_.count(job.index);
    auto input = end_input_.find(job.index);
    if (input != end_input_.end()) {
      job.end_least = input->second.first;
      job.end_most = input->second.second;
    }
    auto end = stream_end_.find(job.index);
    job.end_known = job.overridden && end != stream_end_.end();
    if (job.end_known) job.taken = end->second;
    job.ignore = job.overridden || ignore_.count(job.index);

    std::array<uint8_t, 64> raw{};
    auto over = descriptor_override.find(job.index);
    if (over != descriptor_override.end()) {
      raw = over->second;
    } else {
      uint64_t addr = ring.desc_base + 64ull * (job.index % desc_entries);
      for (int b = 0; b < 64; ++b) raw[b] = memory.read(addr + b);
    }
    if (faults.desc_error.count(job.index)) {
      job.state = JobState::kDescErr;
      continue;
    }
    if (!decode_descriptor(raw.data(), &job.desc)) {
      job.state = JobState::kMalformed;
      continue;
    }
    job.takes_stream = true;
  }

  // Ingress: one job at a time in ring order, on the stream of its direction. Each input keeps
  // its own record of dropped beats, which the next job of its direction takes when it meets a
  // start of job there, its own or a newer one, or when ingress ends it because of its abort.
  Counters global;
  Counters global_unsure;
  std::deque<int> waiting;
  for (uint32_t i = 0; i < jobs.size(); ++i)
    if (jobs[i].takes_stream) waiting.push_back(static_cast<int>(i));
  int current = -1;
  int front = -1;
  bool pending_drop[2] = {false, false};
  bool drop_unsure[2] = {false, false};
  size_t cursor[2] = {0, 0};
  const std::vector<Beat> *streams[2] = {&sant, &slyr};

  // The later part of an aborted job's stream is discarded without a count: the rest of a cut
  // stream up to the next start of job, and a late start of job naming the job with the beats
  // behind it. After an aborted job whose cut the test does not know, beats behind its whole
  // stream may have been discarded or dropped, so they only widen the count.
  bool discard[2] = {false, false};
  int discard_job[2] = {-1, -1};
  bool discard_unsure[2] = {false, false};
  std::map<uint8_t, int> known;        // job number to position of the jobs that an abort ended
  std::map<uint8_t, int> maybe_known;  // aborted jobs whose cut the test does not know
  int reached = -1;                    // latest position ingress has taken up

  auto finish_re = [&](JobRun &job, bool last) {
    Re &re = job.open;
    re.sym = job.sym;
    re.n = job.n;
    re.first = job.res.empty();
    re.last = last;
    re.excess = job.n >= job.desc.nsc;
    if (!re.excess) {
      re.t = job.sym / job.desc.nt;
      re.f = job.n / job.desc.nb;
    }
    if (re.excess) job.stream_flags |= kFlagExcess;
    if (re.clip) job.stream_flags |= kFlagClipped;
    job.res.push_back(re);
    job.open = Re();
    job.beat_in_re = 0;
    if (last) {
      if (job.n + 1 < job.desc.nsc) job.stream_flags |= kFlagShort;
      ++job.sym;
      job.n = 0;
      if (job.sym == job.desc.nsym) job.end = StreamEnd::kComplete;
    } else {
      ++job.n;
    }
  };

  // Ingress knows a job that its abort ended by its number until it takes up the job 32 numbers
  // later, which uses the same queue entry
  auto lookup = [&](std::map<uint8_t, int> &jobs_by_number, uint8_t named) {
    auto it = jobs_by_number.find(named);
    if (it == jobs_by_number.end()) return false;
    if (reached >= it->second + 32) {
      jobs_by_number.erase(it);
      return false;
    }
    return true;
  };

  // A job that leaves without its stream, or an aborted one whose cut the test did not place,
  // may take the record with more or fewer of the beats dropped around its end, so a record left
  // open stays open for the next job of its input
  auto take_record = [&](JobRun &job) {
    int stream = job.desc.dir;
    if (pending_drop[stream]) job.stream_flags |= kFlagDropped;
    job.dropped_unsure = job.dropped_unsure || drop_unsure[stream];
    pending_drop[stream] = false;
    drop_unsure[stream] = job.overridden && !job.end_known && !job.aborted;
  };

  // Ingress ends a job because of its abort
  auto end_by_abort = [&](int position) {
    take_record(jobs[position]);
    known[jobs[position].jobnum] = position;
  };

  auto end_short = [&](int position) {
    JobRun &job = jobs[position];
    if (job.beat_in_re > 0) {
      result.notes.push_back("job " + std::to_string(job.index) +
                             ": start of job inside an RE, the open RE is completed with zero lanes");
      finish_re(job, false);
    }
    job.stream_flags |= kFlagShort;
    job.end = StreamEnd::kShort;
    if (job.aborted && !job.end_known) maybe_known[job.jobnum] = position;
  };

  auto start_job = [&](int position) {
    JobRun &job = jobs[position];
    job.started = true;
    take_record(job);
    current = position;
  };

  auto feed = [&](int position, const Beat &beat) {
    JobRun &job = jobs[position];
    const Descriptor &d = job.desc;
    int stream = d.dir;
    int per_re = d.dir == LM_DIR_UL ? (d.m + 31) / 32 : 1;
    ++job.beats;
    for (int lane = 0; lane < 32; ++lane) {
      int slot = d.dir == LM_DIR_UL ? 32 * job.beat_in_re + lane : lane;
      int limit = d.dir == LM_DIR_UL ? d.m : d.k;
      if (slot >= limit) continue;
      int16_t re = lane_part(beat.data, lane, 0);
      int16_t im = lane_part(beat.data, lane, 1);
      job.open.lanes[slot][0] = re;
      job.open.lanes[slot][1] = im;
      if (clipped(re) || clipped(im)) job.open.clip = true;
    }
    ++job.beat_in_re;
    if (beat.last && job.beat_in_re < per_re)
      result.notes.push_back("job " + std::to_string(job.index) +
                             ": tlast inside an RE, the RE is completed with zero lanes");
    if (beat.last || job.beat_in_re == per_re) finish_re(job, beat.last);
    if (job.end == StreamEnd::kComplete) {
      current = -1;
      if (job.aborted && !job.end_known) {
        discard_unsure[stream] = true;
        maybe_known[job.jobnum] = position;
      }
    }

    // An abort or a timeout that the test placed after this beat ends the stream once the open
    // RE is completed. The rest of an aborted job's stream is discarded, that of a timed-out job
    // dropped.
    if (job.end == StreamEnd::kNone && job.end_known && job.taken > 0 && static_cast<int64_t>(job.beats) == job.taken) {
      if (job.beat_in_re > 0) finish_re(job, false);
      job.end = StreamEnd::kShort;
      current = -1;
      if (job.aborted) {
        end_by_abort(position);
        discard[stream] = true;
        discard_job[stream] = position;
      }
    }
  };

  auto drop_beat = [&](int stream) {
    ++global.drop;
    pending_drop[stream] = true;
    if (front >= 0 && jobs[front].desc.dir == stream) ++jobs[front].loose_drops;
  };

  // A beat that no job takes
  auto loose_beat = [&](int stream, const Beat &beat) {
    if (beat.user & kTuserSoj) {
      uint8_t named = static_cast<uint8_t>(beat.user >> 8);
      discard[stream] = false;
      discard_unsure[stream] = false;
      discard_job[stream] = -1;
      if (lookup(known, named)) {
        discard[stream] = true;
        return;
      }
      if (lookup(maybe_known, named)) {
        ++global_unsure.drop;
        drop_unsure[stream] = true;
        discard_unsure[stream] = true;
        return;
      }
      drop_beat(stream);
      return;
    }
    if (discard[stream]) {
      int owner = discard_job[stream];
      if (owner >= 0) {
        const Descriptor &d = jobs[owner].desc;
        int limit = d.dir == LM_DIR_UL ? d.m : d.k;
        bool clip = false;
        for (int lane = 0; lane < 32 && lane < limit; ++lane)
          clip = clip || clipped(lane_part(beat.data, lane, 0)) || clipped(lane_part(beat.data, lane, 1));
        if (clip) ++jobs[owner].discarded_clip;
      }
      return;
    }
    if (discard_unsure[stream]) {
      ++global_unsure.drop;
      drop_unsure[stream] = true;
      return;
    }
    drop_beat(stream);
  };

  // Whether a beat ahead on the input of job `position`, which ingress is about to end because of
  // its abort, would be dropped before a start of job that a waiting job takes, looking no further
  // than `limit` beats of the input
  auto drop_ahead = [&](int position, size_t limit) {
    const JobRun &job = jobs[position];
    int stream = job.desc.dir;
    bool discarding = discard[stream];
    for (size_t at = cursor[stream]; at < streams[stream]->size() && at < limit; ++at) {
      const Beat &beat = (*streams[stream])[at];
      if (!(beat.user & kTuserSoj)) {
        if (!discarding) return true;
        continue;
      }
      uint8_t named = static_cast<uint8_t>(beat.user >> 8);
      if (named == job.jobnum || known.count(named)) {
        discarding = true;
        continue;
      }
      if (static_cast<uint8_t>(named - job.jobnum) >= 128) return true;
      return false;
    }
    return false;
  };

  // Ends an aborted job that never met its start of job. Beats of its input up to where the test
  // placed its end are dropped ahead of it. Beats dropped where the test cannot place the end may
  // fall on either side.
  auto end_before_stream = [&](int position) {
    JobRun &job = jobs[position];
    int stream = job.desc.dir;
    bool open = false;
    if (job.end_least >= 0) {
      while (cursor[stream] < static_cast<size_t>(job.end_least) && cursor[stream] < streams[stream]->size()) {
        const Beat &beat = (*streams[stream])[cursor[stream]];
        uint8_t named = static_cast<uint8_t>(beat.user >> 8);
        if ((beat.user & kTuserSoj) && !known.count(named) && static_cast<uint8_t>(named - job.jobnum) < 128) {
          result.notes.push_back("job " + std::to_string(job.index) + ": a start of job for job number " +
                                 std::to_string(named) + " lies before the place of its abort; taken as after it");
          break;
        }
        ++cursor[stream];
        loose_beat(stream, beat);
      }
      open = drop_ahead(position, static_cast<size_t>(job.end_most));
    } else {
      open = drop_ahead(position, SIZE_MAX) || (!job.end_known && job.loose_drops > 0);
    }
    if (open && !pending_drop[stream]) job.dropped_unsure = true;
    end_by_abort(position);
    if (open) drop_unsure[stream] = true;
  };

  bool stalled = false;
  while (!stalled) {
    int position = current >= 0 ? current : (waiting.empty() ? -1 : waiting.front());
    if (position < 0) break;
    front = position;
    reached = std::max(reached, position);
    JobRun &job = jobs[position];
    int stream = job.desc.dir;

    // A timeout or an abort before its start of job: the job leaves without meeting one. A
    // timed-out job leaves the record, an aborted one takes it.
    if (current < 0 && job.end_known && job.taken == 0) {
      waiting.pop_front();
      job.started = true;
      job.end = StreamEnd::kMissing;
      if (job.aborted) end_before_stream(position);
      continue;
    }

    if (cursor[stream] == streams[stream]->size()) {
      // A job reported aborted or timed out need not wait for the rest of its stream
      if (job.overridden) {
        if (current == position) current = -1;
        else waiting.pop_front();
        if (job.aborted && job.started) end_by_abort(position);
        else if (job.aborted) end_before_stream(position);
        job.end = job.started ? StreamEnd::kShort : StreamEnd::kMissing;
        if (!job.started) job.started = true;
        if (!job.end_known && !job.aborted) drop_unsure[stream] = true;
        continue;
      }
      break;
    }
    const Beat &beat = (*streams[stream])[cursor[stream]++];

    if (!(beat.user & kTuserSoj)) {
      if (current >= 0) {
        feed(current, beat);
      } else {
        loose_beat(stream, beat);
      }
      continue;
    }

    if (current >= 0) {
      end_short(current);
      current = -1;
    }
    uint8_t named = static_cast<uint8_t>(beat.user >> 8);
    if (waiting.empty() || known.count(named) || maybe_known.count(named)) {
      loose_beat(stream, beat);
      continue;
    }
    discard[stream] = false;
    discard_unsure[stream] = false;
    discard_job[stream] = -1;
    uint8_t diff = static_cast<uint8_t>(named - jobs[waiting.front()].jobnum);
    if (diff >= 128) {
      drop_beat(stream);
      continue;
    }
    size_t found = waiting.size();
    for (size_t w = 0; w < waiting.size(); ++w) {
      if (jobs[waiting[w]].jobnum == named) {
        found = w;
        break;
      }
    }
    if (found == waiting.size()) {
      result.notes.push_back("start of job names job number " + std::to_string(named) +
                             ", which is not among the waiting jobs; ingress would wait, the model stops");
      stalled = true;
      break;
    }
    if (jobs[waiting[found]].desc.dir != stream) {
      result.notes.push_back("start of job for job number " + std::to_string(named) +
                             " arrived on the stream of the other direction; the model stops");
      stalled = true;
      break;
    }
    // Jobs of this input up to the named one end as missing, and the first takes the record. A
    // job of the other direction in between is never ended here, so the start of job waits for it.
    // An aborted job in between is ended by its abort or as missing, and takes the record either way.
    bool other_first = false;
    for (size_t w = 0; w < found; ++w) {
      int skipped_position = waiting.front();
      JobRun &skipped = jobs[skipped_position];
      if (skipped.desc.dir != stream) {
        other_first = true;
        break;
      }
      reached = std::max(reached, skipped_position);
      skipped.started = true;
      skipped.end = StreamEnd::kMissing;
      skipped.stream_flags |= kFlagMissing;
      waiting.pop_front();
      if (skipped.aborted) end_by_abort(skipped_position);
      else take_record(skipped);
    }
    if (other_first) {
      --cursor[stream];
      continue;
    }
    int named_position = waiting.front();
    waiting.pop_front();
    reached = std::max(reached, named_position);
    JobRun &named_job = jobs[named_position];
    if (named_job.aborted && named_job.end_known && named_job.taken == 0) {
      named_job.started = true;
      named_job.end = StreamEnd::kMissing;
      end_by_abort(named_position);
      loose_beat(stream, beat);
      continue;
    }
    start_job(named_position);
    feed(named_position, beat);
  }
  front = -1;

  // Beats left once no job waits for a stream are dropped, or discarded as those of an aborted job
  if (!stalled && current < 0 && waiting.empty()) {
    for (int stream = 0; stream < 2; ++stream)
      while (cursor[stream] < streams[stream]->size()) loose_beat(stream, (*streams[stream])[cursor[stream]++]);
  }

  // Completion state in ring order; everything after a pending job stays pending
  bool blocked = false;
  for (JobRun &job : jobs) {
    if (blocked) {
      job.state = JobState::kPending;
      continue;
    }
    if (job.takes_stream) {
      bool ended = job.end != StreamEnd::kNone;
      job.state = ended || job.overridden ? JobState::kDone : JobState::kPending;
    } else if (job.overridden) {
      job.state = JobState::kDone;
    }
    if (job.state == JobState::kPending) blocked = true;
  }

  // Weight path and outputs
  Counters sure;
  Counters unsure;
  const uint32_t cpl_entries = 1u << ring.cpl_size_log2;
  uint32_t completions = 0;
  for (JobRun &job : jobs) {
    JobSummary summary;
    summary.index = job.index;
    summary.jobnum = job.jobnum;
    summary.state = job.state;
    summary.desc = job.desc;
    summary.ignore = job.ignore;
    summary.res_in = job.res.size();

    uint16_t flags = 0;
    uint16_t care = 0xffff;
    Counters job_counters;
    Counters job_unsure;

    if (job.takes_stream) {
      const Descriptor &d = job.desc;
      int blocks = d.ntb * d.nfb;
      std::vector<BlockWeights> weights(blocks);
      std::vector<bool> computed(blocks, false);

      // Blocks that the received REs need are built for certain; the rest may be cancelled
      int t_last = -1;
      for (const Re &re : job.res)
        if (!re.excess && re.t > t_last) t_last = re.t;
      bool all_needed = job.end == StreamEnd::kComplete && !job.overridden && job.state == JobState::kDone;

      auto block_weights = [&](int t, int f) -> const BlockWeights & {
        int idx = t * d.nfb + f;
        if (!computed[idx]) {
          uint64_t h_addr = d.h_base + static_cast<uint64_t>(idx) * d.h_stride;
          int beats = d.k * d.m / 8;
          int poison = 0;
          for (int b = 0; b < beats; ++b)
            if (faults.h_error_beat.count(h_addr + 32ull * b)) poison = 1;
          int16_t h[64][16][2] = {};
          for (int j = 0; j < d.k; ++j) {
            for (int a = 0; a < d.m; ++a) {
              uint64_t addr = h_addr + 4ull * (j * d.m + a);
              h[a][j][0] = memory.read_s16(addr);
              h[a][j][1] = memory.read_s16(addr + 2);
            }
          }
          compute_block(h, d, poison, &weights[idx]);
          computed[idx] = true;
        }
        return weights[idx];
      };

      // Records and weight-path flags
      uint16_t sure_flags = 0;
      uint16_t maybe_flags = 0;
      for (int t = 0; t < d.ntb; ++t) {
        for (int f = 0; f < d.nfb; ++f) {
          bool definite = !job.overridden && (all_needed || t <= t_last);
          const BlockWeights &bw = block_weights(t, f);
          BlockRecord record;
          record.addr = d.rec_base + 128ull * (t * d.nfb + f);
          record.job_index = job.index;
          record.t = t;
          record.f = f;
          record.optional = !definite;
          if (bw.poison) {
            record.bytes[69] = 0x02;
          } else {
            for (int k = 0; k < 16; ++k) put32(record.bytes, 4 * k, bw.value[k]);
            put16(record.bytes, 64, bw.dead_mask);
            put16(record.bytes, 66, bw.weak_mask);
            record.bytes[68] = static_cast<uint8_t>(bw.retries);
            record.bytes[69] = static_cast<uint8_t>((bw.failed ? 1 : 0) | (d.dir == LM_DIR_DL ? 4 : 0));
            record.bytes[70] = static_cast<uint8_t>(bw.s);
          }
          record.bytes[71] = job.jobnum;
          put16(record.bytes, 72, t);
          put16(record.bytes, 74, f);
          result.records.push_back(record);

          uint16_t block_flags = 0;
          if (bw.poison) {
            block_flags |= kFlagHErr;
          } else {
            if (bw.dead_mask) block_flags |= kFlagDead;
            if (bw.weak_mask) block_flags |= kFlagWeak;
            if (bw.retries) block_flags |= kFlagRetried;
            if (bw.failed) block_flags |= kFlagPivotFail;
          }
          if (faults.record_error.count(record.addr)) block_flags |= kFlagRecErr;
          Counters &target = definite ? job_counters : job_unsure;
          if (!bw.poison) {
            target.retry += bw.retries;
            target.fail += bw.failed;
          }
          if (definite) sure_flags |= block_flags;
          else maybe_flags |= block_flags;
        }
      }
      flags |= sure_flags;
      care &= static_cast<uint16_t>(~(maybe_flags & ~sure_flags));

      // Outputs
      std::vector<OutBeat> &out = d.dir == LM_DIR_UL ? result.mlyr : result.mant;
      for (const Re &re : job.res) {
        Counters &target = job.ignore ? job_unsure : job_counters;
        if (re.clip) ++target.clip;

        uint16_t user = static_cast<uint16_t>(job.jobnum) << 8;
        if (re.first) user |= kTuserSoj;
        if (re.excess) user |= kTuserExcess;
        if (re.clip) user |= kTuserClip;
        const BlockWeights *bw = re.excess ? nullptr : &block_weights(re.t, re.f);
        bool zero = re.excess || bw->zero();
        if (!re.excess && bw->zero()) user |= kTuserZeroBlock;

        if (d.dir == LM_DIR_UL) {
          OutBeat beat;
          beat.beat.data.assign(64, 0);
          if (!zero) {
            int64_t y[16][2];
            int f_r[16];
            lm_model_filter_ul(bw->words, bw->f_exp, d.m, re.lanes, y, f_r);
            for (int k = 0; k < d.k; ++k) {
              int64_t gain = bw->gain[k];
              int sat_re = 0, sat_im = 0;
              int16_t vr = lm_model_egress(y[k][0] * gain, f_r[k], d.out_shift, &sat_re);
              int16_t vi = lm_model_egress(y[k][1] * gain, f_r[k], d.out_shift, &sat_im);
              set_lane(beat.beat.data, k, vr, vi);
              if (sat_re || sat_im) {
                ++target.sat[k];
                if (!job.ignore) flags |= kFlagOutSat;
              }
            }
          }
          beat.beat.user = user;
          beat.beat.last = re.last;
          beat.job_index = job.index;
          beat.ignore = job.ignore;
          out.push_back(beat);
        } else {
          int16_t x[16][2] = {};
          for (int k = 0; k < d.k; ++k) {
            x[k][0] = re.lanes[k][0];
            x[k][1] = re.lanes[k][1];
          }
          int64_t y[64][2] = {};
          int f_r[64] = {};
          if (!zero) lm_model_filter_dl(bw->words, bw->f_exp, d.m, x, y, f_r);
          int per_re = (d.m + 31) / 32;
          for (int b = 0; b < per_re; ++b) {
            OutBeat beat;
            beat.beat.data.assign(128, 0);
            for (int lane = 0; lane < 32 && !zero; ++lane) {
              int a = 32 * b + lane;
              if (a >= d.m) continue;
              int sat_re = 0, sat_im = 0;
              int16_t vr = lm_model_egress(y[a][0], f_r[a], d.out_shift, &sat_re);
              int16_t vi = lm_model_egress(y[a][1], f_r[a], d.out_shift, &sat_im);
              set_lane(beat.beat.data, lane, vr, vi);
              if (sat_re || sat_im) {
                ++target.dl_sat;
                if (!job.ignore) flags |= kFlagOutSat;
              }
            }
            beat.beat.user = b == 0 ? user : static_cast<uint16_t>(user & ~kTuserSoj);
            beat.beat.last = re.last && b == per_re - 1;
            beat.job_index = job.index;
            beat.ignore = job.ignore;
            out.push_back(beat);
          }
        }
      }

      flags |= job.stream_flags;
      if (job.ignore) care &= static_cast<uint16_t>(~kFlagOutSat);
      if (job.dropped_unsure) care &= static_cast<uint16_t>(~kFlagDropped);
      // A timeout the test did not place may have dropped the job's beats, and a cut it did place
      // may have let more of an aborted job's stream in than the harness saw before the abort
      if (job.overridden && !job.end_known && !job.aborted) job_unsure.drop += job.beats;
      job_unsure.clip += job.discarded_clip;
    }

    if (job.overridden) {
      add_counters(job_unsure, job_counters);
      job_counters = Counters();
    }
    add_counters(sure, job_counters);
    add_counters(unsure, job_unsure);

    // Completion record
    summary.status = job.overridden                       ? job.forced
                     : job.state == JobState::kMalformed ? kStatusMalformed
                     : job.state == JobState::kDescErr   ? kStatusDescErr
                                                         : kStatusOk;
    // A job whose stream end is known keeps DROPPED, which the record decides alone
    if (job.overridden) care = job.end_known && job.takes_stream ? static_cast<uint16_t>(care & kFlagDropped) : 0;
    summary.flags = flags & care;
    summary.flags_care = care;
    if (job.state != JobState::kPending) {
      Completion cpl;
      cpl.addr = ring.cpl_base + 32ull * ((ring.cpl_head + completions) % cpl_entries);
      cpl.job_index = job.index;
      put32(cpl.bytes, 0, job.jobnum | (summary.status << 8) | (static_cast<uint32_t>(summary.flags) << 16));
      put32(cpl.bytes, 4, job.index & 0xffff);
      put32(cpl.bytes, 8, job.state == JobState::kDescErr ? 0 : job.desc.cookie);
      cpl.care.fill(0xff);
      put32(cpl.care, 0, 0x0000ffffu | (static_cast<uint32_t>(care) << 16));
      if (job.state == JobState::kDescErr) put32(cpl.care, 8, 0);
      result.completions.push_back(cpl);
      ++completions;
    }
    result.jobs.push_back(summary);
  }

  add_counters(sure, global);
  add_counters(unsure, global_unsure);
  result.counters_min = sure;
  result.counters_max = sure;
  add_counters(result.counters_max, unsure);
  return result;
}

// Comparison helpers

static std::string describe(const Beat &beat) {
  char text[64];
  std::snprintf(text, sizeof text, "tuser %04x tlast %d", beat.user, beat.last ? 1 : 0);
  return text;
}

bool compare_stream(const std::vector<OutBeat> &expected, const std::vector<Beat> &actual, std::string *message) {
  std::set<uint8_t> ignored;
  for (const OutBeat &e : expected)
    if (e.ignore) ignored.insert(static_cast<uint8_t>(e.job_index));

  size_t j = 0;
  size_t compared = 0;
  auto skip_ignored = [&](int keep) {
    while (j < actual.size()) {
      uint8_t num = static_cast<uint8_t>(actual[j].user >> 8);
      if (!ignored.count(num) || num == keep) break;
      ++j;
    }
  };
  for (size_t i = 0; i < expected.size(); ++i) {
    const OutBeat &e = expected[i];
    if (e.ignore) continue;
    skip_ignored(static_cast<uint8_t>(e.job_index));
    if (j == actual.size()) {
      if (message) *message = "beat " + std::to_string(compared) + " of job " + std::to_string(e.job_index) +
                              " is missing (" + describe(e.beat) + ")";
      return false;
    }
    const Beat &a = actual[j];
    if (a.user != e.beat.user || a.last != e.beat.last) {
      if (message) *message = "beat " + std::to_string(compared) + " of job " + std::to_string(e.job_index) +
                              ": expected " + describe(e.beat) + ", got " + describe(a);
      return false;
    }
    for (size_t lane = 0; lane * 4 < e.beat.data.size(); ++lane) {
      int16_t er = lane_part(e.beat.data, static_cast<int>(lane), 0), ei = lane_part(e.beat.data, static_cast<int>(lane), 1);
      int16_t ar = lane_part(a.data, static_cast<int>(lane), 0), ai = lane_part(a.data, static_cast<int>(lane), 1);
      if (er != ar || ei != ai) {
        if (message) {
          char text[160];
          std::snprintf(text, sizeof text, "beat %zu of job %u lane %zu: expected (%d, %d), got (%d, %d)", compared,
                        e.job_index, lane, er, ei, ar, ai);
          *message = text;
        }
        return false;
      }
    }
    ++j;
    ++compared;
  }
  skip_ignored(-1);
  if (j != actual.size()) {
    if (message) *message = "unexpected beat after " + std::to_string(compared) + " beats: " + describe(actual[j]);
    return false;
  }
  return true;
}

bool compare_completion(const Completion &expected, const uint8_t actual[32], std::string *message) {
  for (int b = 0; b < 32; ++b) {
    if ((expected.bytes[b] ^ actual[b]) & expected.care[b]) {
      if (message) {
        char text[160];
        std::snprintf(text, sizeof text, "completion of job %u byte %d: expected %02x (care %02x), got %02x",
                      expected.job_index, b, expected.bytes[b], expected.care[b], actual[b]);
        *message = text;
      }
      return false;
    }
  }
  return true;
}

}  // namespace lm
