// Clock, reset and watchdog
#include "bench.h"

#include <cstdio>
#include <cstdlib>

Bench::Bench(const std::string &test, uint64_t seed)
    : test_(test), seed_(seed), rng_(seed), context_(new VerilatedContext) {
  // Registers start from random values, fixed by the seed
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed & 0x7fffffff) + 1);
  context_->fatalOnError(false);
  top_.reset(new Vlm_top(context_.get(), "lm_top"));
  top_->i_clk = 0;
  top_->i_rst_n = 0;
  top_->eval();
}

Bench::~Bench() { top_->final(); }

void Bench::tick() {
  top_->i_clk = 0;
  top_->eval();
  for (Component *component : components_) component->sample(*top_);

  top_->i_clk = 1;
  top_->eval();
  ++cycle_;
  if (context_->gotError()) fail("an assertion in the design failed");
  if (context_->gotFinish()) fail("the design called $finish");

  top_->i_rst_n = reset_next_ ? 0 : 1;
  for (Component *component : components_) component->drive(*top_);

  if (cycle_ >= cycle_limit_) fail("watchdog: cycle limit " + std::to_string(cycle_limit_) + " reached");
  if (reset_next_) last_activity_ = cycle_;
  if (cycle_ - last_activity_ > idle_limit_)
    fail("watchdog: no transfer on AXI or the streams for " + std::to_string(idle_limit_) + " cycles");
}

void Bench::ticks(uint64_t count) {
  for (uint64_t i = 0; i < count; ++i) tick();
}

void Bench::fail(const std::string &message) {
  std::fflush(stdout);
  std::printf("FAIL %s seed %llu cycle %llu: %s\n", test_.c_str(), static_cast<unsigned long long>(seed_),
              static_cast<unsigned long long>(cycle_), message.c_str());
  std::fflush(stdout);
  top_->final();
  std::exit(1);
}

void Bench::note(const std::string &message) {
  std::printf("[%llu] %s\n", static_cast<unsigned long long>(cycle_), message.c_str());
  std::fflush(stdout);
}

bool Bench::chance(double probability) {
  if (probability >= 1.0) return true;
  if (probability <= 0.0) return false;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
}

int Bench::uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }

std::string hex(uint64_t value, int digits) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%0*llx", digits, static_cast<unsigned long long>(value));
  return text;
}
