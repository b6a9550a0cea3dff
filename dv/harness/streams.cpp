// AXI4-Stream sources and sinks
#include "streams.h"

#include <cmath>

namespace {

template <typename Wide>
void put_lanes(Wide &wide, const std::vector<uint32_t> &lanes, int count) {
  for (int i = 0; i < count; ++i) wide[i] = i < static_cast<int>(lanes.size()) ? lanes[static_cast<size_t>(i)] : 0;
}

template <typename Wide>
std::vector<uint32_t> get_lanes(const Wide &wide, int count) {
  std::vector<uint32_t> lanes(static_cast<size_t>(count));
  for (int i = 0; i < count; ++i) lanes[static_cast<size_t>(i)] = wide[i];
  return lanes;
}

}  // namespace

// Data, tlast and tuser of one input, lanes a beat does not carry driven zero
void put_beat(Vlm_top &top, StreamPort port, const Beat &beat) {
  if (port == PORT_ANTENNA) {
    put_lanes(top.i_sant_tdata, beat.lanes, kAntennaLanes);
    top.i_sant_tlast = beat.last;
    top.i_sant_tuser = beat.user;
  } else {
    put_lanes(top.i_slyr_tdata, beat.lanes, kLayerLanes);
    top.i_slyr_tlast = beat.last;
    top.i_slyr_tuser = beat.user;
  }
}

// Source

void StreamSource::sample(Vlm_top &top) {
  fired_ = false;
  bool antenna_ready = top.o_sant_tready;
  bool layer_ready = top.o_slyr_tready;
  if (!top.i_rst_n && (antenna_ready || layer_ready)) bench_.fail("stream tready high while reset is asserted");
  if (!valid_) return;

  StreamPort port = segments_.front().port;
  bool ready = port == PORT_ANTENNA ? antenna_ready : layer_ready;
  if (ready) {
    fired_ = true;
    bench_.note_activity();
  } else if (counting_) {
    ++stalls_[port];
  }
}

void StreamSource::clear() {
  segments_.clear();
  position_ = 0;
  released_ = false;
  valid_ = false;
  fired_ = false;
  started_ = false;
}

void StreamSource::drive(Vlm_top &top) {
  if (fired_) {
    ++accepted_;
    if (on_accept) on_accept(segments_.front().beats[position_]);
    valid_ = false;
    if (++position_ >= segments_.front().beats.size()) {
      segments_.pop_front();
      position_ = 0;
      started_ = false;
      released_ = false;
    }
  }

  if (!valid_ && !segments_.empty() && accepted_ < pause_after_) {
    StreamSegment &segment = segments_.front();
    bool go = !segment.hold || released_;
    if (go && !started_) {
      started_ = true;
      segment_start_ = bench_.cycle();
    }
    if (go && position_ % static_cast<size_t>(segment.beats_per_re) == 0) {
      size_t re = position_ / static_cast<size_t>(segment.beats_per_re);
      uint64_t due = segment_start_ + static_cast<uint64_t>(std::floor(static_cast<double>(re) * segment.re_period));
      if (bench_.cycle() < due || bench_.chance(segment.idle)) go = false;
    }
    if (go) {
      put_beat(top, segment.port, segment.beats[position_]);
      valid_ = true;
    }
  }

  StreamPort port = segments_.empty() ? PORT_ANTENNA : segments_.front().port;
  top.i_sant_tvalid = valid_ && port == PORT_ANTENNA;
  top.i_slyr_tvalid = valid_ && port == PORT_LAYER;
}

// Side source

SideSource::SideSource(Bench &bench, StreamSource &source, StreamPort port)
    : bench_(bench), source_(source), port_(port) {
  bench.add(this);
}

void SideSource::sample(Vlm_top &top) {
  fired_ = valid_ && (port_ == PORT_ANTENNA ? top.o_sant_tready : top.o_slyr_tready);
  if (fired_) {
    cycles.push_back(bench_.cycle());
    bench_.note_activity();
  }
}

void SideSource::drive(Vlm_top &top) {
  if (fired_) {
    if (source_.on_accept) source_.on_accept(queue_.front());
    queue_.pop_front();
    ++accepted_;
    valid_ = false;
  }
  if (!valid_ && !queue_.empty() && !bench_.in_reset()) {
    put_beat(top, port_, queue_.front());
    valid_ = true;
  }

  // Idle, it leaves the port to the harness's source
  if (!valid_) return;
  if (port_ == PORT_ANTENNA)
    top.i_sant_tvalid = 1;
  else
    top.i_slyr_tvalid = 1;
}

// Sink

void StreamSink::sample(Vlm_top &top) {
  bool valid = port_ == PORT_ANTENNA ? top.o_mant_tvalid : top.o_mlyr_tvalid;
  bool ready = port_ == PORT_ANTENNA ? top.i_mant_tready : top.i_mlyr_tready;
  const char *name = port_ == PORT_ANTENNA ? "mant" : "mlyr";
  if (!top.i_rst_n) {
    held_ = false;
    return;
  }

  Beat beat;
  if (valid) {
    if (port_ == PORT_ANTENNA) {
      beat.lanes = get_lanes(top.o_mant_tdata, kAntennaLanes);
      beat.last = top.o_mant_tlast;
      beat.user = top.o_mant_tuser;
    } else {
      beat.lanes = get_lanes(top.o_mlyr_tdata, kLayerLanes);
      beat.last = top.o_mlyr_tlast;
      beat.user = top.o_mlyr_tuser;
    }
  }
  if (held_ && (!valid || beat.lanes != held_beat_.lanes || beat.last != held_beat_.last ||
                beat.user != held_beat_.user))
    bench_.fail(std::string("output beat on ") + name + " changed or withdrawn before it was accepted");

  held_ = valid && !ready;
  if (held_) held_beat_ = beat;
  if (valid && ready) {
    beats.push_back(std::move(beat));
    cycles.push_back(bench_.cycle());
    bench_.note_activity();
  }
}

void StreamSink::drive(Vlm_top &top) {
  bool value = bench_.chance(ready);
  if (port_ == PORT_ANTENNA)
    top.i_mant_tready = value;
  else
    top.i_mlyr_tready = value;
}
