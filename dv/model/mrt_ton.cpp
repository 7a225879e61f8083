// On-time arithmetic and pulse timing

#include "mrt_ton.h"

#include <algorithm>
#include <cmath>
#include <iterator>

namespace mrt {

int base_ton(uint32_t ref_code, uint32_t tsw, uint32_t vin_avg, uint32_t min_on) {
  const uint64_t divisor = uint64_t{16} * std::max(vin_avg, kVinFloor);
  const uint64_t rounded = (uint64_t{ref_code} * uint64_t{tsw} + divisor / 2) / divisor;
  const int64_t floor = int64_t{min_on} * kFinePerCycle;
  return static_cast<int>(std::clamp<int64_t>(static_cast<int64_t>(rounded), floor, kTonMax));
}

double base_ton_ideal(uint32_t ref_code, uint32_t tsw, uint32_t vin_avg) {
  return static_cast<double>(ref_code) * static_cast<double>(tsw) / (16.0 * std::max(vin_avg, kVinFloor));
}

bool base_ton_meets_formula(int base, uint32_t ref_code, uint32_t tsw, uint32_t vin_avg, uint32_t min_on,
                            double* error_lsb) {
  const double ideal = base_ton_ideal(ref_code, tsw, vin_avg);
  const double floor = static_cast<double>(min_on) * kFinePerCycle;
  const double error = base - ideal;
  if (error_lsb != nullptr) *error_lsb = error;

  // Clamped results stand only where the formula is past the clamp
  if (base == kTonMax && ideal >= kTonMax - kFormulaToleranceLsb) return true;
  if (base == static_cast<int>(floor) && ideal <= floor + kFormulaToleranceLsb) return true;
  return std::fabs(error) <= kFormulaToleranceLsb;
}

PhaseOnTime phase_on_time(int base, int balance, int offset, uint32_t min_on, bool fine) {
  PhaseOnTime result;
  result.fine = fine;
  const int floor = static_cast<int>(min_on) * kFinePerCycle;
  if (fine) {
    result.fine_lsb = std::clamp(base + balance - offset, std::min(floor, kTonMax), kTonMax);
    result.count = result.fine_lsb >> kFineBits;
    result.tap = result.fine_lsb & (kFinePerCycle - 1);
  } else {
    result.fine_lsb = std::clamp(base + balance, std::min(floor, kTonMax), kTonMax);
    result.count = std::min((result.fine_lsb + kFinePerCycle / 2) >> kFineBits, kCoarseMax);
    result.tap = 0;
  }
  return result;
}

int balance_value(uint32_t raw, int width) {
  const uint32_t mask = (1u << width) - 1u;
  const uint32_t value = raw & mask;
  const uint32_t sign = 1u << (width - 1);
  return (value & sign) ? static_cast<int>(value) - static_cast<int>(1u << width) : static_cast<int>(value);
}

PulseEdges pulse_edges(uint64_t start, int count, bool fine, uint32_t min_off) {
  PulseEdges edges;
  edges.start = start;
  edges.count_edge = start + static_cast<uint64_t>(count);
  edges.clear = edges.count_edge + (fine ? kLaunchHoldEdges : 0);
  edges.done = edges.count_edge + kVerdictEdges;
  edges.earliest_next = edges.done + std::max<uint32_t>(min_off, kMinOffFloor);
  return edges;
}

void ValueHistory::record(uint64_t cycle, uint32_t value) {
  if (!changes_.empty() && changes_.back().value == value) return;
  if (!changes_.empty() && changes_.back().cycle == cycle) {
    changes_.back().value = value;
    if (changes_.size() > 1 && changes_[changes_.size() - 2].value == value) changes_.pop_back();
    return;
  }
  changes_.push_back({cycle, value});
}

uint32_t ValueHistory::at(uint64_t cycle) const {
  if (changes_.empty()) return 0;
  const auto after = std::upper_bound(changes_.begin(), changes_.end(), cycle,
                                      [](uint64_t when, const Change& change) { return when < change.cycle; });
  return after == changes_.begin() ? changes_.front().value : std::prev(after)->value;
}

std::set<uint32_t> ValueHistory::in_window(uint64_t from, uint64_t to) const {
  std::set<uint32_t> values;
  if (changes_.empty()) return values;
  values.insert(at(from));
  auto change = std::upper_bound(changes_.begin(), changes_.end(), from,
                                 [](uint64_t when, const Change& item) { return when < item.cycle; });
  for (; change != changes_.end() && change->cycle <= to; ++change) values.insert(change->value);
  return values;
}

void ValueHistory::forget_before(uint64_t cycle) {
  // Keep the last change at or before the cycle, which still holds there
  size_t keep = 0;
  while (keep + 1 < changes_.size() && changes_[keep + 1].cycle <= cycle) ++keep;
  if (keep > 0) changes_.erase(changes_.begin(), changes_.begin() + static_cast<long>(keep));
}

std::set<int> base_ton_candidates(const ValueHistory& ref_code, const ValueHistory& tsw, const ValueHistory& vin_avg,
                                  const ValueHistory& min_on, uint64_t from, uint64_t to) {
  std::set<int> result;
  for (uint32_t code : ref_code.in_window(from, to)) {
    for (uint32_t period : tsw.in_window(from, to)) {
      for (uint32_t vin : vin_avg.in_window(from, to)) {
        for (uint32_t floor : min_on.in_window(from, to)) {
          result.insert(base_ton(code, period, vin, std::max(floor, kMinOnFloor)));
        }
      }
    }
  }
  return result;
}

}  // namespace mrt
