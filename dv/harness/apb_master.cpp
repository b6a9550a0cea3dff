// APB4 master
#include "apb_master.h"

std::shared_ptr<ApbAccess> ApbMaster::post(bool write, uint32_t address, uint32_t data, uint8_t strobe) {
  auto access = std::make_shared<ApbAccess>();
  access->write = write;
  access->address = address;
  access->data = data;
  access->strobe = strobe;
  queue_.push_back(access);
  return access;
}

void ApbMaster::sample(Vlm_top &top) {
  completed_ = false;
  if (!top.i_rst_n) {
    if (top.o_pready) bench_.fail("o_pready is high while reset is asserted");
    first_out_of_reset_ = true;
    return;
  }
  // PREADY comes from a register that leaves reset one cycle after the port, before any access
  // can reach its access phase
  if (!top.o_pready && !first_out_of_reset_) bench_.fail("o_pready is low out of reset");
  first_out_of_reset_ = false;
  if (phase_ != Phase::Access || !top.o_pready) return;

  ApbAccess &access = *queue_.front();
  access.read_data = top.o_prdata;
  access.slave_error = top.o_pslverr;
  access.done = true;
  access.done_cycle = bench_.cycle() + 1;
  completed_ = true;
}

void ApbMaster::drive(Vlm_top &top) {
  if (completed_) {
    queue_.pop_front();
    phase_ = Phase::Idle;
  }

  if (bench_.in_reset()) {
    if (phase_ != Phase::Idle && !reset_cuts) bench_.fail("APB access cut by reset");
    if (phase_ != Phase::Idle) {
      queue_.front()->cut = true;
      queue_.pop_front();
      phase_ = Phase::Idle;
    }
    top.i_psel = 0;
    top.i_penable = 0;
    return;
  }

  if (phase_ == Phase::Setup) {
    phase_ = Phase::Access;
    top.i_penable = 1;
    return;
  }
  if (phase_ == Phase::Access) return;

  if (queue_.empty()) {
    top.i_psel = 0;
    top.i_penable = 0;
    top.i_pwrite = 0;
    return;
  }
  ApbAccess &access = *queue_.front();
  access.start_cycle = bench_.cycle() + 1;
  phase_ = Phase::Setup;
  top.i_psel = 1;
  top.i_penable = 0;
  top.i_pwrite = access.write;
  top.i_paddr = access.address & 0xfff;
  top.i_pwdata = access.write ? access.data : 0;
  top.i_pstrb = access.write ? access.strobe : 0;
  top.i_pprot = 0;
}
