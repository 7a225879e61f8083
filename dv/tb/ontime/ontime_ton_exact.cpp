// Exact base on-time

#include "ontime_ton_exact.h"

#include <algorithm>

namespace mrt::tb {

uint64_t exact_rounded_ton(uint32_t ref_code, uint32_t tsw, uint32_t vin_avg) {
  const uint64_t divisor = uint64_t{16} * std::max(vin_avg, kVinFloor);
  const uint64_t product = uint64_t{ref_code} * uint64_t{tsw};
  return (2 * product + divisor) / (2 * divisor);
}

int exact_base_ton(uint32_t ref_code, uint32_t tsw, uint32_t vin_avg, uint32_t min_on) {
  const uint64_t floor = uint64_t{std::max(min_on, kMinOnFloor)} * kFinePerCycle;
  const uint64_t rounded = exact_rounded_ton(ref_code, tsw, vin_avg);
  return static_cast<int>(std::clamp<uint64_t>(rounded, std::min<uint64_t>(floor, kTonMax), kTonMax));
}

std::set<int> exact_base_ton_candidates(const ValueHistory& ref_code, const ValueHistory& tsw,
                                        const ValueHistory& vin_avg, const ValueHistory& min_on, uint64_t from,
                                        uint64_t to) {
  std::set<int> result;
  for (uint32_t code : ref_code.in_window(from, to)) {
    for (uint32_t period : tsw.in_window(from, to)) {
      for (uint32_t vin : vin_avg.in_window(from, to)) {
        for (uint32_t floor : min_on.in_window(from, to)) result.insert(exact_base_ton(code, period, vin, floor));
      }
    }
  }
  return result;
}

}  // namespace mrt::tb
