// Rail stops inside a run
#pragma once

#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "monitors.h"

namespace mrt::sim {

// Power good low from its fall to its next rise, or to the end of the run
struct RailStop {
  uint64_t from_ps = 0;
  uint64_t to_ps = 0;
  bool restarted = false;
};

// Find every fall of power good in [after, end) and the rise that ends it
std::vector<RailStop> find_rail_stops(const RailMonitor& rail, uint64_t after_ps, uint64_t end_ps);

// Tell whether a time lies within a stop widened by lead before it and tail after it
bool in_rail_stop(const std::vector<RailStop>& stops, uint64_t time_ps, uint64_t lead_ps, uint64_t tail_ps);

// Cut every widened stop out of [from, to) and return the spans left
std::vector<std::pair<uint64_t, uint64_t>> outside_rail_stops(const std::vector<RailStop>& stops, uint64_t from_ps,
                                                               uint64_t to_ps, uint64_t lead_ps, uint64_t tail_ps);

// Describe the stops for a report line
std::string describe_rail_stops(const std::vector<RailStop>& stops);

}  // namespace mrt::sim
