// Protection conditions, responses and the fault states
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "mrt_ports.h"
#include "mrt_ton.h"

namespace mrt {

class RegisterFile;

enum class Response { kLatch = 0, kShutdown = 1, kHiccup = 2, kLog = 3 };

// Conditions in cause code order, from cause 9
enum Condition { kOvervoltage = 0, kUndervoltage, kPhaseOvercurrent, kTotalOvercurrent, kOverTemperature };
constexpr int kConditionCount = 5;
constexpr int kFirstProtectCause = 9;
constexpr int kRestartLimitCause = 14;

// Log actions and sources as LOG_ENTRY shows them
constexpr int kActionLogged = 0;
constexpr int kActionLatch = 4;
constexpr int kActionShutdown = 5;
constexpr int kActionHiccup = 6;
constexpr int kSourceRail = 2;

struct ProtectConfig {
  int ov_threshold = 200;
  int ov_count = 4;
  Response ov_response = Response::kLatch;
  int uv_threshold = 200;
  int uv_count = 4;
  Response uv_response = Response::kHiccup;
  int oc_phase_limit = 400;
  int oc_phase_count = 8;
  Response oc_phase_response = Response::kHiccup;
  int oc_total_limit = 3000;
  int oc_total_count = 8;
  Response oc_total_response = Response::kHiccup;
  int ot_limit = 960;
  int ot_hysteresis = 80;
  Response ot_response = Response::kShutdown;
  uint32_t wait_us = 200;
  int restart_max = 3;

  Response response(int condition) const;
};

ProtectConfig protect_config(const RegisterFile& registers);

// An entry raised at cycle 0 has no known cycle, and index -1 matches any phase
struct RailLogEntry {
  uint64_t raised = 0;
  int index = 0;
  int cause = 0;
  int action = 0;
  int repeats = 1;
};

// Rail states the protection logic drives
enum class FaultState { kNone, kFaultOff, kHiccupWait, kLatched };

// What the rail does in cycle t
struct ProtectCycle {
  uint64_t cycle = 0;
  bool softstart = false;
  bool regulate = false;
  bool hold = false;  // the soft-start hold masks overvoltage

  // First cycle of a soft-start whose entry was seen late: a condition that
  // counts now rose at an unknown cycle, so it is logged untimed and the rail
  // is left to the ports
  bool untimed = false;
  bool tick_known = false;
  bool tick = false;
};

// A change of state that applies from edge t+1
struct ProtectEvent {
  enum Kind { kNone, kResponse, kRestart } kind = kNone;
  FaultState state = FaultState::kNone;
  int condition = -1;
  bool at_bound = false;
  std::vector<RailLogEntry> entries;
};

class ProtectionModel {
 public:
  // Restart counter width (HICCUP_COUNT, 11:8)
  static constexpr int kCountSaturation = 15;

  ProtectionModel() { reset(); }
  void reset();

  // Samples whose flags register at the given edge
  void error_sample(uint64_t edge, int error, const ProtectConfig& config);
  void temperature_sample(uint64_t edge, int temperature, const ProtectConfig& config);

  // A current-sense set accepted in cycle v with its corrected samples. Each
  // comparison waits for the edge that registers its flag, and takes the
  // limit in force then, so that a limit committed while the set is worked
  // counts from the flags still to come.
  void sense_set(uint64_t cycle, const std::array<int, kNumPhases>& current);
  void settle(uint64_t edge, const ProtectConfig& config);

  // Condition flags, and the per-phase overcurrent flags, as they stand in a cycle
  uint32_t flags(uint64_t cycle) const;
  uint32_t phase_flags(uint64_t cycle) const;

  ProtectEvent step(const ProtectCycle& now, const ProtectConfig& config);

  // Rail changes that the protection logic does not drive
  void leave_fault_states();
  void clear_restarts(uint64_t edge);

  FaultState state() const { return state_; }
  bool wait_known() const { return wait_known_; }
  int restarts() const { return restarts_; }
  const ValueHistory& restart_history() const { return restart_history_; }

  // Edge of the last clear after WAIT_US in REGULATE, which the text gives to no exact tick
  uint64_t regulate_clear_edge() const { return restart_cleared_at_; }

 private:
  int ov_count_ = 0;
  int uv_count_ = 0;
  std::array<int, kNumPhases> phase_count_{};
  int total_count_ = 0;
  bool over_temperature_ = false;
  std::array<ValueHistory, kConditionCount> flag_history_{};
  std::array<ValueHistory, kNumPhases> phase_flag_history_{};
  std::array<ValueHistory, kNumPhases> phase_reached_history_{};

  struct PendingSet {
    uint64_t cycle = 0;
    std::array<int, kNumPhases> current{};
    int next_phase = 0;
  };
  std::deque<PendingSet> pending_sets_;

  uint32_t counting_before_ = 0;
  FaultState state_ = FaultState::kNone;
  uint32_t wait_ticks_ = 0;
  bool wait_known_ = false;
  uint32_t must_clear_ = 0;
  uint32_t seen_clear_ = 0;

  int restarts_ = 0;
  uint32_t regulate_ticks_ = 0;
  uint64_t restart_cleared_at_ = 0;
  ValueHistory restart_history_;
  void set_restarts(uint64_t edge, int value);
};

}  // namespace mrt
