// Exact base on-time
#pragma once

#include <cstdint>
#include <set>

#include "mrt_ton.h"

namespace mrt::tb {

// R x TSW / (16 x V) rounded to the nearest integer, an exact half upwards,
// with V = max(VIN_AVG, 1024), in integers only
uint64_t exact_rounded_ton(uint32_t ref_code, uint32_t tsw, uint32_t vin_avg);

// The rounded value clamped to MIN_ON x 16 and 8191, a MIN_ON of 0 acting as 1
int exact_base_ton(uint32_t ref_code, uint32_t tsw, uint32_t vin_avg, uint32_t min_on);

// Every exact BASE_TON that inputs present in [from, to] can give
std::set<int> exact_base_ton_candidates(const ValueHistory& ref_code, const ValueHistory& tsw,
                                        const ValueHistory& vin_avg, const ValueHistory& min_on, uint64_t from,
                                        uint64_t to);

}  // namespace mrt::tb
