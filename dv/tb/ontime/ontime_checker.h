// On-time testbench expectations
#pragma once

#include <array>
#include <cstdint>
#include <optional>
#include <string>
#include <vector>

#include "mrt_check.h"
#include "mrt_ton.h"
#include "ontime_bench.h"

namespace mrt::tb {

struct PulseSummary {
  int phase = 0;
  uint64_t start = 0;
  int count = 0;
  int tap = 0;
  int fine_lsb = 0;
  int offset = 0;
  bool fine = false;
  bool cut = false;
  bool refused = false;
  uint64_t width_ps = 0;
  bool missing = false;
  bool early = false;
};

struct Checks {
  Check pulse_count{"pulse_count"};
  Check pulse_tap{"pulse_tap"};
  Check pulse_signals{"pulse_signals"};
  Check verdict{"verdict"};
  Check pwm_edges{"pwm_edges"};
  Check pwm_width{"pwm_width"};
  Check pwm_command{"pwm_command"};
  Check offset_residual{"offset_residual"};
  Check pwm_bound{"pwm_bound"};
  Check stage_cut{"stage_cut"};
  Check idle_quiet{"idle_quiet"};
  Check base_ton_window{"base_ton_window"};
  Check base_ton_formula{"base_ton_formula"};
  Check vin_avg{"vin_avg"};
  Check eop_level{"eop_level"};
  Check reset_values{"reset_values"};
  Check reset_cut{"reset_cut"};
  Check stimulus{"stimulus"};

  std::vector<Check*> all() {
    return {&pulse_count, &pulse_tap,   &pulse_signals, &verdict,         &pwm_edges,        &pwm_width,
            &pwm_command, &offset_residual, &pwm_bound, &stage_cut,       &idle_quiet,       &base_ton_window,
            &base_ton_formula, &vin_avg, &eop_level,    &reset_values,    &reset_cut,        &stimulus};
  }
  Check* find(const std::string& name);
};

class OntimeChecker {
 public:
  explicit OntimeChecker(OntimeBench& bench);

  // Checks the cycle that the bench has just entered
  void after_cycle();

  // Adds notes on what was let through
  void finish();

  // True when a start driven in the coming cycle is legal for the phase
  bool phase_free(int phase) const;
  bool all_idle() const;

  // The insertion offset is programmed to the line's delay
  void set_offset_matched(bool matched) { offset_matched_ = matched; }

  Checks& checks() { return checks_; }
  std::vector<PulseSummary> take_closed();
  uint64_t pulses_scored() const { return pulses_scored_; }

 private:
  struct Option {
    PhaseOnTime on_time;
    int balance = 0;
  };

  struct Pulse {
    uint64_t start = 0;
    bool fine = false;
    int base = 0;
    int offset = 0;
    std::vector<Option> options;
    LineSetup line;
    uint32_t tap_at_start = 0;
    bool rose = false;
    bool fell = false;
    uint64_t fall_ps = 0;

    bool resolved = false;
    Option chosen;
    PulseEdges edges;
    uint64_t expected_fall_ps = 0;
    bool expect_missing = false;
    bool expect_early = false;

    bool cut = false;
    bool refused = false;
    uint64_t cut_edge = 0;
    bool cut_verdict = false;
    std::string signal_error;
  };

  OntimeBench& bench_;
  Checks checks_;
  std::array<std::optional<Pulse>, kPhases> open_{};
  std::array<uint64_t, kPhases> earliest_next_{};
  std::array<int, kPhases> held_tap_{};
  std::array<bool, kPhases> tap_known_{};
  std::vector<PulseSummary> closed_;
  uint64_t pulses_scored_ = 0;
  uint64_t starts_refused_ = 0;
  uint64_t settling_values_ = 0;
  bool offset_matched_ = false;

  // Reset tracking
  bool in_reset_ = true;
  uint64_t release_cycle_ = 0;
  uint64_t last_reset_ps_ = 0;

  // Expected VIN_AVG and input histories for BASE_TON
  uint32_t vin_sum_ = 0;
  int vin_count_ = 0;
  ValueHistory vin_avg_expected_;
  ValueHistory ref_history_;
  ValueHistory tsw_history_;
  ValueHistory min_on_history_;
  std::array<uint32_t, 4> last_formula_inputs_{};

  void handle_reset(uint64_t cycle);
  void open_pulses(uint64_t cycle);
  void take_edges(uint64_t cycle);
  void step_pulse(int phase, uint64_t cycle);
  void refuse_start(int phase, Pulse& pulse, uint64_t cycle);
  void resolve(int phase, Pulse& pulse, int count, uint64_t cycle);
  void close(int phase, Pulse& pulse);
  void check_idle(uint64_t cycle);
  void check_base_ton(uint64_t cycle);
  void check_vin_avg(uint64_t cycle);
  void check_eop_level(uint64_t cycle);
  void track_inputs(uint64_t cycle);
};

std::string describe_pulse(const PulseSummary& pulse);

}  // namespace mrt::tb
