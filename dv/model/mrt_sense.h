// Current-sense model
#pragma once

#include <array>
#include <cstdint>

#include "mrt_ports.h"
#include "mrt_ton.h"

namespace mrt {

class RegisterFile;

// Live current-sense and limit settings that one set uses
struct SenseConfig {
  std::array<uint32_t, kNumPhases> offset{};
  std::array<uint32_t, kNumPhases> gain{};
  uint32_t share_gain = 16;
  int share_clamp = 8;
  int filter = 6;
  int oc_phase_limit = 400;
  int valley_limit = 250;
  bool valley_enable = true;
};

SenseConfig sense_config(const RegisterFile& registers);

class SenseModel {
 public:
  static constexpr int kIgnoreCycles = 27;
  static constexpr int kLimitEdge = 4;
  static constexpr int kTotalEdge = 13;
  static constexpr int kBalanceEdge = 21;
  static constexpr int kCurrentBits = 12;
  static constexpr int kFilterFraction = 15;
  static constexpr int kShareFraction = 12;
  static constexpr int kShareBits = 18;

  SenseModel() { reset(); }
  void reset();

  // A set whose valid was high in cycle v; returns false when the set is
  // ignored because it came too soon after the last accepted one
  bool offer(uint64_t cycle, const std::array<uint32_t, kNumPhases>& samples, uint32_t active,
             const SenseConfig& config);

  // Overcurrent and valley flags registered at this edge, against the limits of the cycle before
  void settle(uint64_t edge, const SenseConfig& config);

  // Cycle of the last accepted set, and whether one is still being worked
  bool any_accepted() const { return accepted_; }
  uint64_t last_accepted() const { return last_cycle_; }
  bool in_flight(uint64_t cycle) const;

  // Registered values as they stand in a cycle
  int balance_at(int phase, uint64_t cycle) const;
  uint32_t over_limit_before(uint64_t cycle) const;
  uint32_t valley_before(uint64_t cycle) const;

  // Phases whose overcurrent or valley flag stood in cycle n-1, which are not pickable in cycle n
  uint32_t held_before(uint64_t cycle) const { return over_limit_before(cycle) | valley_before(cycle); }
  int filtered(int phase) const { return static_cast<int>(filter_[phase] >> kFilterFraction); }
  int total() const { return total_; }
  const ValueHistory& filtered_history(int phase) const { return filtered_history_[phase]; }
  const ValueHistory& total_history() const { return total_history_; }
  uint64_t sets() const { return sets_; }
  const std::array<int, kNumPhases>& corrected() const { return corrected_; }

 private:
  bool accepted_ = false;
  uint64_t last_cycle_ = 0;
  uint64_t sets_ = 0;
  std::array<int64_t, kNumPhases> filter_{};
  std::array<int64_t, kNumPhases> share_{};
  int total_ = 0;
  std::array<int, kNumPhases> corrected_{};
  uint64_t flags_cycle_ = 0;
  int flags_next_ = kNumPhases;
  std::array<ValueHistory, kNumPhases> balance_history_{};
  std::array<ValueHistory, kNumPhases> limit_history_{};
  std::array<ValueHistory, kNumPhases> valley_history_{};
  std::array<ValueHistory, kNumPhases> filtered_history_{};
  ValueHistory total_history_;
};

}  // namespace mrt
