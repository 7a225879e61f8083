// Rail stops inside a run

#include "rail_stops.h"

#include <algorithm>

#include "session.h"

namespace mrt::sim {

std::vector<RailStop> find_rail_stops(const RailMonitor& rail, uint64_t after_ps, uint64_t end_ps) {
  std::vector<RailStop> stops;
  bool before = true;
  bool seen = false;
  for (const auto& point : rail.points()) {
    if (point.time_ps < after_ps || point.time_ps >= end_ps) continue;
    if (!seen) {
      before = point.pgood;
      seen = true;
      continue;
    }
    if (before && !point.pgood) stops.push_back({point.time_ps, end_ps, false});
    if (!before && point.pgood && !stops.empty()) {
      stops.back().to_ps = point.time_ps;
      stops.back().restarted = true;
    }
    before = point.pgood;
  }
  return stops;
}

bool in_rail_stop(const std::vector<RailStop>& stops, uint64_t time_ps, uint64_t lead_ps, uint64_t tail_ps) {
  for (const auto& stop : stops) {
    const uint64_t from = stop.from_ps > lead_ps ? stop.from_ps - lead_ps : 0;
    if (time_ps >= from && time_ps < stop.to_ps + tail_ps) return true;
  }
  return false;
}

std::vector<std::pair<uint64_t, uint64_t>> outside_rail_stops(const std::vector<RailStop>& stops, uint64_t from_ps,
                                                               uint64_t to_ps, uint64_t lead_ps, uint64_t tail_ps) {
  std::vector<std::pair<uint64_t, uint64_t>> spans;
  uint64_t start = from_ps;
  for (const auto& stop : stops) {
    const uint64_t cut_from = std::max(from_ps, stop.from_ps > lead_ps ? stop.from_ps - lead_ps : 0);
    const uint64_t cut_to = std::min(to_ps, stop.to_ps + tail_ps);
    if (cut_to <= start || cut_from >= to_ps) continue;
    if (cut_from > start) spans.push_back({start, cut_from});
    start = std::max(start, cut_to);
  }
  if (start < to_ps) spans.push_back({start, to_ps});
  return spans;
}

std::string describe_rail_stops(const std::vector<RailStop>& stops) {
  std::string text;
  for (const auto& stop : stops) {
    text += format("; power good low from %.1f us", ps_to_us(stop.from_ps));
    text += stop.restarted ? format(" to %.1f us", ps_to_us(stop.to_ps)) : std::string(" to the end");
  }
  return text;
}

}  // namespace mrt::sim
