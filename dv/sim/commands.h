// Bench commands
#pragma once

#include <cstdint>

#include "sim_options.h"

namespace mrt::sim {

int run_startup(const SimOptions& options);
int run_step(const SimOptions& options);
int run_drift(const SimOptions& options);
int run_fault(const SimOptions& options);
int run_regs(const SimOptions& options);
int run_recover(const SimOptions& options);
int run_selftest(const SimOptions& options);
int run_corner(const SimOptions& options);
int run_boost(const SimOptions& options);
int run_protect(const SimOptions& options);
int run_calfault(const SimOptions& options);

class Session;

// Checks that every cause logged in a run without faults is followed by a pass on the line's retry
void retry_pass_check(Session& session, uint64_t end_ps);

// Checks that a run moving VID_TARGET saw a replica step during a slew
void ramp_tracking_check(Session& session);

}  // namespace mrt::sim
