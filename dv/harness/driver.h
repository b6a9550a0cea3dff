// Software driver: rings, descriptors, doorbell, completions and the interrupt
#ifndef LM_DRIVER_H
#define LM_DRIVER_H

#include <array>
#include <cstdint>
#include <vector>

#include "apb_master.h"
#include "axi_memory.h"
#include "bench.h"
#include "jobs.h"
#include "lm_regs.h"


struct Completion {
  std::array<uint32_t, 8> words;
  uint64_t cycle;
};

class Driver {
 public:
  Driver(Bench &bench, ApbMaster &apb, AxiMemory &memory) : bench_(bench), apb_(apb), memory_(memory) {}

  uint32_t read(uint32_t address);
  void write(uint32_t address, uint32_t value, uint8_t strobe = 0xf);
  bool last_error() const { return last_error_; }

  // Rings, then CTRL.ENABLE
  void start(uint64_t descriptor_base, int descriptor_log2, uint64_t completion_base, int completion_log2,
             uint32_t irq_enable = LM_IRQ_COMPLETE | LM_IRQ_ERROR);
  void forget_state();  // after a reset of the block
  void poll(bool on) { use_irq_ = !on; }  // collect completions without the interrupt

  // Places the descriptor in the next ring slot and returns its ring index
  int post(Job &job);
  uint64_t slot_address(int ring_index) const;
  void doorbell();
  uint64_t doorbell_cycle() const { return doorbell_cycle_; }
  void wait_fetched(uint64_t limit = 200000);

  // Completions, collected on the interrupt or by polling
  void service();
  void wait_completions(size_t count, uint64_t limit);
  std::vector<Completion> completions;
  uint32_t irq_seen = 0;  // IRQ_STATUS bits read by service()

 private:
  Bench &bench_;
  ApbMaster &apb_;
  AxiMemory &memory_;
  bool last_error_ = false;
  uint64_t descriptor_base_ = 0;
  uint64_t completion_base_ = 0;
  int descriptor_size_ = 1;
  int completion_size_ = 1;
  uint32_t tail_ = 0;
  uint32_t completion_tail_ = 0;
  uint64_t doorbell_cycle_ = 0;
  bool use_irq_ = true;
};

#endif
