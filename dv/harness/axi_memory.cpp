// AXI4 slave memory
#include "axi_memory.h"

#include <cstring>

namespace {
constexpr uint64_t kPage = 4096;
constexpr int kMaxOutstandingReads = 32;
}  // namespace

// Backdoor

void AxiMemory::write(uint64_t address, const void *data, size_t bytes) {
  const uint8_t *source = static_cast<const uint8_t *>(data);
  while (bytes) {
    uint64_t offset = address % kPage;
    size_t chunk = std::min<size_t>(bytes, kPage - offset);
    auto found = pages_.find(address / kPage);
    if (found == pages_.end()) found = pages_.emplace(address / kPage, std::array<uint8_t, 4096>{}).first;
    std::memcpy(found->second.data() + offset, source, chunk);
    address += chunk;
    source += chunk;
    bytes -= chunk;
  }
}

void AxiMemory::read(uint64_t address, void *data, size_t bytes) const {
  uint8_t *target = static_cast<uint8_t *>(data);
  while (bytes) {
    uint64_t offset = address % kPage;
    size_t chunk = std::min<size_t>(bytes, kPage - offset);
    auto found = pages_.find(address / kPage);
    if (found == pages_.end())
      std::memset(target, 0, chunk);
    else
      std::memcpy(target, found->second.data() + offset, chunk);
    address += chunk;
    target += chunk;
    bytes -= chunk;
  }
}

uint32_t AxiMemory::read32(uint64_t address) const {
  uint32_t value;
  read(address, &value, 4);
  return value;
}

void AxiMemory::write32(uint64_t address, uint32_t value) { write(address, &value, 4); }

void AxiMemory::fill(uint64_t address, size_t bytes, uint8_t value) {
  std::vector<uint8_t> pattern(bytes, value);
  write(address, pattern.data(), bytes);
}

// Rules

uint8_t AxiMemory::fault_response(uint64_t address, bool read) {
  for (AxiFault &fault : faults) {
    if (address < fault.low || address >= fault.high) continue;
    if (read ? !fault.on_read : !fault.on_write) continue;
    ++fault.hits;
    return fault.response;
  }
  return AXI_OKAY;
}

void AxiMemory::check_address(const char *channel, uint8_t id, uint64_t address, int length, int size, int burst,
                              int lock, int cache, int prot, int qos) {
  std::string where = std::string(channel) + " " + hex(address) + " len " + std::to_string(length) + ": ";
  if (id != 0) bench_.fail(where + "ID " + std::to_string(id) + ", expected the fixed ID 0");
  if (size != 5) bench_.fail(where + "size " + std::to_string(size) + ", expected 5 (32 bytes)");
  if (burst != 1) bench_.fail(where + "burst type " + std::to_string(burst) + ", expected INCR");
  if (length > 15) bench_.fail(where + "burst longer than 16 beats");
  if (address % kBeatBytes) bench_.fail(where + "address not aligned to 32 bytes");
  if (address % kPage + static_cast<uint64_t>(length + 1) * kBeatBytes > kPage)
    bench_.fail(where + "burst crosses a 4 KiB boundary");
  if (lock != 0 || cache != 3 || prot != 0 || qos != 0)
    bench_.fail(where + "lock " + std::to_string(lock) + " cache " + std::to_string(cache) + " prot " +
                std::to_string(prot) + " qos " + std::to_string(qos) + ", expected 0, 3, 0, 0");
}

// Handshakes at the edge

void AxiMemory::sample(Vlm_top &top) {
  ar_fire_ = r_fire_ = aw_fire_ = w_fire_ = b_fire_ = false;
  if (!top.i_rst_n) {
    if (top.o_axi_arvalid || top.o_axi_awvalid || top.o_axi_wvalid)
      bench_.fail("AXI valid high while reset is asserted");
    ar_held_ = aw_held_ = w_held_ = false;
    return;
  }

  // Address and data must hold until accepted
  if (ar_held_ && (!top.o_axi_arvalid || top.o_axi_araddr != ar_held_address_ || top.o_axi_arlen != ar_held_length_))
    bench_.fail("AR request changed or withdrawn before it was accepted");
  if (aw_held_ && (!top.o_axi_awvalid || top.o_axi_awaddr != aw_held_address_ || top.o_axi_awlen != aw_held_length_))
    bench_.fail("AW request changed or withdrawn before it was accepted");
  if (w_held_ && (!top.o_axi_wvalid || top.o_axi_wdata[0] != w_held_first_ || top.o_axi_wlast != w_held_last_))
    bench_.fail("W beat changed or withdrawn before it was accepted");

  if (top.o_axi_arvalid && top.i_axi_arready) {
    ar_fire_ = true;
    check_address("AR", top.o_axi_arid, top.o_axi_araddr, top.o_axi_arlen, top.o_axi_arsize, top.o_axi_arburst,
                  top.o_axi_arlock, top.o_axi_arcache, top.o_axi_arprot, top.o_axi_arqos);
    ar_new_ = Burst{top.o_axi_araddr, top.o_axi_arlen, 0, 0};
  }
  if (top.o_axi_awvalid && top.i_axi_awready) {
    aw_fire_ = true;
    check_address("AW", top.o_axi_awid, top.o_axi_awaddr, top.o_axi_awlen, top.o_axi_awsize, top.o_axi_awburst,
                  top.o_axi_awlock, top.o_axi_awcache, top.o_axi_awprot, top.o_axi_awqos);
    aw_new_ = Burst{top.o_axi_awaddr, top.o_axi_awlen, 0, 0};
  }
  if (top.o_axi_wvalid && top.i_axi_wready) {
    w_fire_ = true;
    for (int i = 0; i < 8; ++i) w_new_.data[i] = top.o_axi_wdata[i];
    w_new_.strobe = top.o_axi_wstrb;
    w_new_.last = top.o_axi_wlast;
  }
  r_fire_ = r_valid_ && top.o_axi_rready;
  b_fire_ = b_valid_ && top.o_axi_bready;

  ar_held_ = top.o_axi_arvalid && !top.i_axi_arready;
  ar_held_address_ = top.o_axi_araddr;
  ar_held_length_ = top.o_axi_arlen;
  aw_held_ = top.o_axi_awvalid && !top.i_axi_awready;
  aw_held_address_ = top.o_axi_awaddr;
  aw_held_length_ = top.o_axi_awlen;
  w_held_ = top.o_axi_wvalid && !top.i_axi_wready;
  w_held_first_ = top.o_axi_wdata[0];
  w_held_last_ = top.o_axi_wlast;

  if (ar_fire_ || r_fire_ || aw_fire_ || w_fire_ || b_fire_) bench_.note_activity();
}

void AxiMemory::commit_writes() {
  while (!write_addresses_.empty()) {
    const Burst &burst = write_addresses_.front();
    size_t beats = static_cast<size_t>(burst.length) + 1;
    if (write_beats_.size() < beats) {
      for (size_t i = 0; i < write_beats_.size(); ++i)
        if (write_beats_[i].last && i + 1 != beats)
          bench_.fail("WLAST on beat " + std::to_string(i) + " of a " + std::to_string(beats) + "-beat burst to " +
                      hex(burst.address));
      return;
    }

    AxiWrite record;
    record.address = burst.address;
    record.beats = static_cast<int>(beats);
    record.cycle = bench_.cycle();
    for (size_t i = 0; i < beats; ++i) {
      const WriteBeat &beat = write_beats_[i];
      if (beat.last != (i + 1 == beats))
        bench_.fail("WLAST " + std::string(beat.last ? "on" : "missing from") + " beat " + std::to_string(i) +
                    " of a " + std::to_string(beats) + "-beat burst to " + hex(burst.address));
      if (beat.strobe != 0xffffffffu) bench_.fail("write strobes " + hex(beat.strobe, 8) + " to " + hex(burst.address));
      uint8_t response = fault_response(burst.address + kBeatBytes * i, false);
      if (response != AXI_OKAY && record.response == AXI_OKAY) record.response = response;
      const uint8_t *bytes = reinterpret_cast<const uint8_t *>(beat.data.data());
      record.data.insert(record.data.end(), bytes, bytes + kBeatBytes);
    }
    if (record.response == AXI_OKAY) write(record.address, record.data.data(), record.data.size());
    write_beats_.erase(write_beats_.begin(), write_beats_.begin() + static_cast<long>(beats));
    responses_.push_back(Response{record.response, bench_.cycle() + static_cast<uint64_t>(timing.write_latency)});
    ++write_bursts_;
    if (on_write) on_write(record);
    write_addresses_.pop_front();
  }
  if (!write_beats_.empty() && write_addresses_.empty()) {
    for (const WriteBeat &beat : write_beats_)
      if (beat.last) return;
    if (write_beats_.size() > 16) bench_.fail("more than 16 write beats without an address or WLAST");
  }
}

void AxiMemory::drive(Vlm_top &top) {
  if (bench_.in_reset()) {
    reads_.clear();
    write_addresses_.clear();
    write_beats_.clear();
    responses_.clear();
    r_valid_ = b_valid_ = false;
    top.i_axi_arready = 0;
    top.i_axi_awready = 0;
    top.i_axi_wready = 0;
    top.i_axi_rvalid = 0;
    top.i_axi_bvalid = 0;
    top.i_axi_rlast = 0;
    return;
  }

  // Reads
  if (ar_fire_) {
    int latency = bench_.uniform(timing.read_latency_min, timing.read_latency_max);
    ar_new_.ready_cycle = bench_.cycle() + static_cast<uint64_t>(latency);
    reads_.push_back(ar_new_);
    ++read_bursts_;
    int outstanding = static_cast<int>(reads_.size());
    if (outstanding > max_outstanding_) max_outstanding_ = outstanding;
    if (outstanding > kMaxOutstandingReads)
      bench_.fail("more than " + std::to_string(kMaxOutstandingReads) + " read bursts outstanding");
  }
  if (r_fire_) {
    Burst &burst = reads_.front();
    if (++burst.beat > burst.length) reads_.pop_front();
    r_valid_ = false;
  }
  if (!r_valid_ && !reads_.empty() && reads_.front().ready_cycle <= bench_.cycle() && bench_.chance(timing.r_valid)) {
    const Burst &burst = reads_.front();
    uint64_t address = burst.address + static_cast<uint64_t>(kBeatBytes) * static_cast<uint64_t>(burst.beat);
    uint8_t response = fault_response(address, true);
    uint32_t words[8];
    if (response == AXI_OKAY) {
      read(address, words, sizeof words);
    } else {
      for (uint32_t &word : words) word = static_cast<uint32_t>(bench_.rng()());
    }
    for (int i = 0; i < 8; ++i) top.i_axi_rdata[i] = words[i];
    top.i_axi_rresp = response;
    top.i_axi_rid = 0;
    top.i_axi_rlast = burst.beat == burst.length;
    r_valid_ = true;
  }
  top.i_axi_rvalid = r_valid_;
  top.i_axi_arready = bench_.chance(timing.ar_ready);

  // Writes
  if (aw_fire_) write_addresses_.push_back(aw_new_);
  if (w_fire_) write_beats_.push_back(w_new_);
  if (aw_fire_ || w_fire_) commit_writes();
  if (b_fire_) {
    responses_.pop_front();
    b_valid_ = false;
  }
  if (!b_valid_ && !responses_.empty() && responses_.front().ready_cycle <= bench_.cycle() &&
      bench_.chance(timing.b_valid)) {
    top.i_axi_bresp = responses_.front().response;
    top.i_axi_bid = 0;
    b_valid_ = true;
  }
  top.i_axi_bvalid = b_valid_;
  top.i_axi_awready = bench_.chance(timing.aw_ready);
  top.i_axi_wready = bench_.chance(timing.w_ready);
}
