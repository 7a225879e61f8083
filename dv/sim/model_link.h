// Reference model hook-up
#pragma once

#include <functional>
#include <iosfwd>
#include <memory>
#include <string>
#include <utility>

#include "mrt_ports.h"
#include "sim_options.h"

namespace mrt::sim {

// Launch-to-end-of-pulse delay of a phase line for a launch at launch_ps, in
// picoseconds, with any injected fault; infinite when no end of pulse comes
using LineDelay = std::function<double(int phase, int tap, int trim, uint64_t launch_ps)>;

struct ModelLink {
  std::unique_ptr<PortObserver> observer;
  std::function<int(std::ostream&)> report;

  // Largest error-sample-to-PWM latency in cycles, and how many triggers were scored
  std::function<std::pair<int, uint64_t>()> latency;

  // Whether the model saw a request in a cycle under boost
  std::function<bool(uint64_t)> boost_request;

  // Whether the model registered a trigger at an edge
  std::function<bool(uint64_t)> trigger;
  std::string reason;
};

// Empty observer and a reason when the model is not linked in this build
ModelLink link_reference_model(const SimOptions& options, const LineDelay& line_delay);

}  // namespace mrt::sim
