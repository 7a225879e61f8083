// Calibration testbench cases
#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "cal_bench.h"
#include "cal_model.h"
#include "mrt_check.h"

namespace mrt::tb {

struct Context {
  CalBench& bench;
  Model& model;
  Check& expect;
  uint64_t seed;
};

struct Case {
  std::string name;
  uint64_t cycle_budget;
  double spread;
  std::function<void(Context&)> body;
  double tc = 0.001;
};

const std::vector<Case>& cases();

}  // namespace mrt::tb
