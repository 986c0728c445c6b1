// Small helpers shared by the top-level testbench
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace tb {

// SplitMix64, so that every stream is reproducible across compilers
class Random {
 public:
  explicit Random(uint64_t seed = 1) : state_(seed) {}
  void seed(uint64_t seed) { state_ = seed; }
  uint64_t next() {
    uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
  }
  // Uniform in [0, bound)
  uint64_t below(uint64_t bound) { return bound ? next() % bound : 0; }
  bool percent(int chance) { return static_cast<int>(below(100)) < chance; }

 private:
  uint64_t state_;
};

// Failure log of the running test
class Checks {
 public:
  void fail(const std::string& message);
  int failures() const { return failures_; }
  const std::string& first() const { return first_; }
  void clear() {
    failures_ = 0;
    first_.clear();
    expected_.clear();
  }
  bool verbose = false;

  // A failure whose message holds an expected text is counted apart, and the text must turn up
  void expect(const std::string& text) { expected_.push_back({text, 0}); }
  void check_expected();

 private:
  int failures_ = 0;
  std::string first_;
  struct Expected {
    std::string text;
    unsigned seen;
  };
  std::vector<Expected> expected_;
};

extern Checks checks;
extern uint64_t cycle_count;

std::string hex(uint64_t value);

}  // namespace tb
