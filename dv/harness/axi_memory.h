// AXI4 slave memory with latency, back-pressure, error injection and rule checks
#ifndef LM_AXI_MEMORY_H
#define LM_AXI_MEMORY_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <unordered_map>
#include <vector>

#include "bench.h"

enum AxiResponse : uint8_t { AXI_OKAY = 0, AXI_SLVERR = 2, AXI_DECERR = 3 };

// An error response on every beat whose address falls in [low, high)
struct AxiFault {
  uint64_t low = 0;
  uint64_t high = 0;
  bool on_read = true;
  bool on_write = false;
  uint8_t response = AXI_SLVERR;
  uint64_t hits = 0;
};

struct AxiWrite {
  uint64_t address = 0;
  int beats = 0;
  std::vector<uint8_t> data;
  uint8_t response = AXI_OKAY;
  uint64_t cycle = 0;
};

struct AxiTiming {
  int read_latency_min = 4;
  int read_latency_max = 4;
  int write_latency = 2;
  double ar_ready = 1.0;
  double r_valid = 1.0;
  double aw_ready = 1.0;
  double w_ready = 1.0;
  double b_valid = 1.0;
};

class AxiMemory : public Component {
 public:
  static constexpr int kBeatBytes = 32;

  explicit AxiMemory(Bench &bench) : bench_(bench) {}

  AxiTiming timing;
  std::vector<AxiFault> faults;
  std::function<void(const AxiWrite &)> on_write;

  // Backdoor, as software or another master sees memory
  void write(uint64_t address, const void *data, size_t bytes);
  void read(uint64_t address, void *data, size_t bytes) const;
  uint32_t read32(uint64_t address) const;
  void write32(uint64_t address, uint32_t value);
  void fill(uint64_t address, size_t bytes, uint8_t value);

  // The memory's own channel logic shares the block's reset
  void sample(Vlm_top &top) override;
  void drive(Vlm_top &top) override;

  uint64_t read_bursts() const { return read_bursts_; }
  uint64_t write_bursts() const { return write_bursts_; }
  int max_outstanding_reads() const { return max_outstanding_; }

 private:
  struct Burst {
    uint64_t address = 0;
    int length = 0;
    int beat = 0;
    uint64_t ready_cycle = 0;
  };
  struct WriteBeat {
    std::array<uint32_t, 8> data;
    uint32_t strobe;
    bool last;
  };
  struct Response {
    uint8_t response;
    uint64_t ready_cycle;
  };

  uint8_t fault_response(uint64_t address, bool read);
  void check_address(const char *channel, uint8_t id, uint64_t address, int length, int size, int burst, int lock,
                     int cache, int prot, int qos);
  void commit_writes();

  Bench &bench_;
  std::unordered_map<uint64_t, std::array<uint8_t, 4096>> pages_;

  std::deque<Burst> reads_;
  std::deque<Burst> write_addresses_;
  std::deque<WriteBeat> write_beats_;
  std::deque<Response> responses_;

  // Handshakes seen at the edge
  bool ar_fire_ = false, r_fire_ = false, aw_fire_ = false, w_fire_ = false, b_fire_ = false;
  Burst ar_new_, aw_new_;
  WriteBeat w_new_{};

  // Stability of held requests
  bool ar_held_ = false, aw_held_ = false, w_held_ = false;
  uint64_t ar_held_address_ = 0, aw_held_address_ = 0;
  int ar_held_length_ = 0, aw_held_length_ = 0;
  uint32_t w_held_first_ = 0;
  bool w_held_last_ = false;

  bool r_valid_ = false;
  bool b_valid_ = false;
  uint64_t read_bursts_ = 0;
  uint64_t write_bursts_ = 0;
  int max_outstanding_ = 0;
};

#endif
