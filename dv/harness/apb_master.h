// APB4 master
#ifndef LM_APB_MASTER_H
#define LM_APB_MASTER_H

#include <cstdint>
#include <deque>
#include <memory>

#include "bench.h"

struct ApbAccess {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint8_t strobe = 0xf;
  bool done = false;
  uint32_t read_data = 0;
  bool slave_error = false;
  uint64_t start_cycle = 0;
  uint64_t done_cycle = 0;
  bool cut = false;  // ended by reset before its access phase completed
};

class ApbMaster : public Component {
 public:
  explicit ApbMaster(Bench &bench) : bench_(bench) {}

  // Queue an access; it starts in the first cycle out of reset
  std::shared_ptr<ApbAccess> post(bool write, uint32_t address, uint32_t data = 0, uint8_t strobe = 0xf);

  // An access that reset meets is dropped and marked cut, as by a master in the same reset domain.
  // Off, it fails the test.
  bool reset_cuts = false;

  void sample(Vlm_top &top) override;
  void drive(Vlm_top &top) override;

 private:
  enum class Phase { Idle, Setup, Access };
  Bench &bench_;
  std::deque<std::shared_ptr<ApbAccess>> queue_;
  Phase phase_ = Phase::Idle;
  bool completed_ = false;
  bool first_out_of_reset_ = false;
};

#endif
