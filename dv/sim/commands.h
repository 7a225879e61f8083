// Bench commands
#pragma once

#include "sim_options.h"

namespace mrt::sim {

int run_startup(const SimOptions& options);
int run_step(const SimOptions& options);
int run_drift(const SimOptions& options);
int run_fault(const SimOptions& options);
int run_regs(const SimOptions& options);
int run_recover(const SimOptions& options);
int run_selftest(const SimOptions& options);

}  // namespace mrt::sim
