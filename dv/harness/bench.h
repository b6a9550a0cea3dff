// Clock, reset, watchdog and failure reporting around the verilated lm_top
#ifndef LM_BENCH_H
#define LM_BENCH_H

#include <cstdint>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vlm_top.h"
#include "verilated.h"

class Bench;

// A bus-functional model. sample() sees the outputs just before the rising
// edge and records the transfers that happen on it, and drive() then sets
// the inputs for the next cycle.
class Component {
 public:
  virtual ~Component() = default;
  virtual void sample(Vlm_top &top) = 0;
  virtual void drive(Vlm_top &top) = 0;
};

class Bench {
 public:
  Bench(const std::string &test, uint64_t seed);
  ~Bench();

  Vlm_top &top() { return *top_; }
  uint64_t cycle() const { return cycle_; }
  const std::string &test() const { return test_; }
  uint64_t seed() const { return seed_; }
  std::mt19937_64 &rng() { return rng_; }

  void add(Component *component) { components_.push_back(component); }
  void tick();
  void ticks(uint64_t count);

  // Reset is driven from the next cycle on. in_reset() is the level that
  // drive() is about to apply.
  void set_reset(bool asserted) { reset_next_ = asserted; }
  bool in_reset() const { return reset_next_; }

  // Watchdog
  void set_cycle_limit(uint64_t limit) { cycle_limit_ = limit; }
  void set_idle_limit(uint64_t limit) { idle_limit_ = limit; }
  void note_activity() { last_activity_ = cycle_; }

  [[noreturn]] void fail(const std::string &message);
  void note(const std::string &message);

  // Uniform helpers
  bool chance(double probability);
  int uniform(int low, int high);

 private:
  std::string test_;
  uint64_t seed_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vlm_top> top_;
  std::vector<Component *> components_;
  uint64_t cycle_ = 0;
  bool reset_next_ = true;
  uint64_t cycle_limit_ = 20000000;
  uint64_t idle_limit_ = 200000;
  uint64_t last_activity_ = 0;
};

std::string hex(uint64_t value, int digits = 0);

#endif
