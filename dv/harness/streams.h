// AXI4-Stream sources and sinks for antenna and layer beats
#ifndef LM_STREAMS_H
#define LM_STREAMS_H

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"

enum StreamPort { PORT_ANTENNA = 0, PORT_LAYER = 1 };

constexpr int kAntennaLanes = 32;
constexpr int kLayerLanes = 16;

// tuser bits
constexpr uint16_t kUserStart = 1u << 0;
constexpr uint16_t kUserExcess = 1u << 1;
constexpr uint16_t kUserZeroBlock = 1u << 2;
constexpr uint16_t kUserAborted = 1u << 3;
constexpr uint16_t kUserClip = 1u << 4;

inline uint16_t user_word(uint16_t flags, int job_number) {
  return static_cast<uint16_t>(flags | ((job_number & 0xff) << 8));
}

// One lane is a complex int16 sample, I low
inline uint32_t lane(int re, int im) {
  return static_cast<uint32_t>(static_cast<uint16_t>(re)) | (static_cast<uint32_t>(static_cast<uint16_t>(im)) << 16);
}
inline int16_t lane_re(uint32_t value) { return static_cast<int16_t>(value & 0xffff); }
inline int16_t lane_im(uint32_t value) { return static_cast<int16_t>(value >> 16); }

struct Beat {
  std::vector<uint32_t> lanes;
  bool last = false;
  uint16_t user = 0;
};

struct StreamSegment {
  StreamPort port = PORT_ANTENNA;
  std::vector<Beat> beats;
  int beats_per_re = 1;
  double re_period = 0.0;  // cycles per RE, 0 for back to back
  double idle = 0.0;       // chance of an idle cycle before each RE
  bool hold = false;       // waits for release()
  std::string label;
};

// Both input ports, fed from one ordered list of segments
// Data, tlast and tuser of one input, lanes a beat does not carry driven zero
void put_beat(Vlm_top &top, StreamPort port, const Beat &beat);

class StreamSource : public Component {
 public:
  explicit StreamSource(Bench &bench) : bench_(bench) {}

  std::function<void(const Beat &)> on_accept;

  void push(StreamSegment segment) { segments_.push_back(std::move(segment)); }
  void release() { released_ = true; }
  void pause_after(uint64_t beats) { pause_after_ = beats; }  // offers nothing once this many are accepted
  void clear();  // drops every segment and the beat on offer, which leaves the port at the next drive
  bool idle() const { return segments_.empty(); }
  size_t segments_left() const { return segments_.size(); }
  uint64_t accepted() const { return accepted_; }

  // Cycles with tvalid high and tready low, counted while counting is on
  void count_stalls(bool on) { counting_ = on; }
  uint64_t stalls(StreamPort port) const { return stalls_[port]; }

  void sample(Vlm_top &top) override;
  void drive(Vlm_top &top) override;

 private:
  Bench &bench_;
  std::deque<StreamSegment> segments_;
  size_t position_ = 0;
  bool released_ = false;
  bool valid_ = false;
  bool fired_ = false;
  uint64_t segment_start_ = 0;
  bool started_ = false;
  uint64_t accepted_ = 0;
  uint64_t pause_after_ = UINT64_MAX;
  bool counting_ = false;
  uint64_t stalls_[2] = {0, 0};
};

// A second source for one input, beside the harness's own, so that both inputs can be offered at
// once. It must be added after the harness's source, whose valid it overrides while it holds a
// beat, and it reports every beat taken to that source's on_accept.
class SideSource : public Component {
 public:
  SideSource(Bench &bench, StreamSource &source, StreamPort port);

  void push(const std::vector<Beat> &beats) { queue_.insert(queue_.end(), beats.begin(), beats.end()); }
  bool idle() const { return queue_.empty(); }
  uint64_t accepted() const { return accepted_; }
  std::vector<uint64_t> cycles;  // of the accepted beats

  void sample(Vlm_top &top) override;
  void drive(Vlm_top &top) override;

 private:
  Bench &bench_;
  StreamSource &source_;
  StreamPort port_;
  std::deque<Beat> queue_;
  bool valid_ = false;
  bool fired_ = false;
  uint64_t accepted_ = 0;
};

class StreamSink : public Component {
 public:
  StreamSink(Bench &bench, StreamPort port) : bench_(bench), port_(port) {}

  double ready = 1.0;  // chance of tready in a cycle
  std::vector<Beat> beats;
  std::vector<uint64_t> cycles;

  void sample(Vlm_top &top) override;
  void drive(Vlm_top &top) override;

 private:
  Bench &bench_;
  StreamPort port_;
  bool held_ = false;
  Beat held_beat_;
};

#endif
