// On-time testbench cases
#pragma once

#include <cstdint>
#include <functional>
#include <stdexcept>
#include <string>
#include <vector>

#include "ontime_bench.h"
#include "ontime_checker.h"

namespace mrt::tb {

struct WatchdogExpired : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// Drives the unit cycle by cycle under the checker's eye
class Driver {
 public:
  Driver(OntimeBench& bench, OntimeChecker& checker, uint64_t cycle_budget);

  void step();
  void run(uint64_t cycles);
  void reset(uint64_t cycles);
  void start(uint32_t mask);
  void start_now(uint32_t mask);
  void wait_idle();
  void settle();
  void set_vin(uint32_t code) { vin_code_ = code; }
  void print_pulses();

  OntimeBench& bench() { return bench_; }
  OntimeChecker& checker() { return checker_; }
  Inputs& next() { return bench_.next(); }

 private:
  static constexpr uint64_t kVinInterval = 64;

  OntimeBench& bench_;
  OntimeChecker& checker_;
  uint64_t limit_;
  uint32_t vin_code_ = 3000;
};

struct Case {
  std::string name;
  uint64_t cycle_budget;
  std::vector<std::string> required;
  std::function<void(Driver&, uint64_t seed)> body;
};

const std::vector<Case>& cases();

}  // namespace mrt::tb
