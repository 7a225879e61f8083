// Reference model hook-up
#pragma once

#include <functional>
#include <iosfwd>
#include <memory>
#include <string>

#include "mrt_ports.h"
#include "sim_options.h"

namespace mrt::sim {

// Launch-to-end-of-pulse delay of a phase line now, in picoseconds
using LineDelay = std::function<double(int phase, int tap, int trim)>;

struct ModelLink {
  std::unique_ptr<PortObserver> observer;
  std::function<int(std::ostream&)> report;
  std::string reason;
};

// Empty observer and a reason when the model is not linked in this build
ModelLink link_reference_model(const SimOptions& options, const LineDelay& line_delay);

}  // namespace mrt::sim
