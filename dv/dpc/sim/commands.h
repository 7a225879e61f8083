// Commands of mrt_dpc_sim
#pragma once

#include "options.h"

namespace dpc::sim {

int run_droop(const Options& options);
int run_cap(const Options& options);
int run_fault(const Options& options);
int run_regs(const Options& options);
int run_random(const Options& options);
int run_selftest(const Options& options);

}  // namespace dpc::sim
