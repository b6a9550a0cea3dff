// Software driver
#include "driver.h"

uint32_t Driver::read(uint32_t address) {
  auto access = apb_.post(false, address);
  while (!access->done) bench_.tick();
  last_error_ = access->slave_error;
  return access->read_data;
}

void Driver::write(uint32_t address, uint32_t value, uint8_t strobe) {
  auto access = apb_.post(true, address, value, strobe);
  while (!access->done) bench_.tick();
  last_error_ = access->slave_error;
}

void Driver::start(uint64_t descriptor_base, int descriptor_log2, uint64_t completion_base, int completion_log2,
                   uint32_t irq_enable) {
  descriptor_base_ = descriptor_base;
  completion_base_ = completion_base;
  descriptor_size_ = 1 << descriptor_log2;
  completion_size_ = 1 << completion_log2;
  tail_ = 0;
  completion_tail_ = 0;
  use_irq_ = irq_enable != 0;

  write(LM_REG_DESC_BASE_LO, static_cast<uint32_t>(descriptor_base));
  write(LM_REG_DESC_BASE_HI, static_cast<uint32_t>(descriptor_base >> 32));
  write(LM_REG_DESC_SIZE, static_cast<uint32_t>(descriptor_log2));
  write(LM_REG_CPL_BASE_LO, static_cast<uint32_t>(completion_base));
  write(LM_REG_CPL_BASE_HI, static_cast<uint32_t>(completion_base >> 32));
  write(LM_REG_CPL_SIZE, static_cast<uint32_t>(completion_log2));
  write(LM_REG_IRQ_ENABLE, irq_enable);
  write(LM_REG_CTRL, 1);
}

void Driver::forget_state() {
  tail_ = 0;
  completion_tail_ = 0;
  completions.clear();
}

uint64_t Driver::slot_address(int ring_index) const {
  return descriptor_base_ + 64u * static_cast<uint64_t>(ring_index % descriptor_size_);
}

int Driver::post(Job &job) {
  int index = static_cast<int>(tail_ & 0xffff);
  if (static_cast<int>((tail_ - completion_tail_) & 0xffff) >= descriptor_size_)
    bench_.fail("driver: descriptor ring full");
  job.ring_index = index;
  memory_.write(slot_address(index), job.descriptor.data(), 64);
  ++tail_;
  return index;
}

void Driver::doorbell() {
  write(LM_REG_DESC_TAIL, tail_ & 0xffff);
  doorbell_cycle_ = bench_.cycle();
}

void Driver::wait_fetched(uint64_t limit) {
  uint64_t end = bench_.cycle() + limit;
  while (read(LM_REG_DESC_HEAD) != (tail_ & 0xffff)) {
    if (bench_.cycle() > end) bench_.fail("driver: descriptors not taken within " + std::to_string(limit) + " cycles");
  }
}

// Reads every new completion record, then hands the slots back
void Driver::service() {
  if (use_irq_) {
    if (!bench_.top().o_irq) return;
    uint32_t status = read(LM_REG_IRQ_STATUS);
    irq_seen |= status;
    write(LM_REG_IRQ_STATUS, status);
  }
  uint32_t head = read(LM_REG_CPL_HEAD) & 0xffff;
  if (head == (completion_tail_ & 0xffff)) return;
  while ((completion_tail_ & 0xffff) != head) {
    Completion completion;
    uint64_t address = completion_base_ + 32u * static_cast<uint64_t>(completion_tail_ % static_cast<uint32_t>(completion_size_));
    memory_.read(address, completion.words.data(), 32);
    completion.cycle = bench_.cycle();
    completions.push_back(completion);
    ++completion_tail_;
  }
  write(LM_REG_CPL_TAIL, completion_tail_ & 0xffff);
}

void Driver::wait_completions(size_t count, uint64_t limit) {
  uint64_t end = bench_.cycle() + limit;
  while (completions.size() < count) {
    if (bench_.cycle() > end)
      bench_.fail("driver: " + std::to_string(completions.size()) + " of " + std::to_string(count) +
                  " completions after " + std::to_string(limit) + " cycles");
    if (use_irq_) {
      bench_.tick();
      service();
    } else {
      service();
      bench_.ticks(16);
    }
  }
}
