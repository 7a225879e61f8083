// Delay-line model
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "random.h"
#include "sim_options.h"

namespace mrt::sim {

using bench::Random;


constexpr int kTaps = 16;
constexpr int kTrimCodes = 64;
constexpr int kTrimMid = 32;
constexpr double kNominalTapPs = 156.25;
constexpr double kTrimStep = 1.015;
constexpr double kReferenceTempC = 25.0;
constexpr double kNonmonoFactor = 0.83;
constexpr double kRunawayTogglePs = 250.0;
constexpr double kGlitchWidthPs = 40.0;
constexpr int kGlitchEdges = 30;
constexpr double kGlitchBurstPs = 10e6;

// Without a time, a burst lands in the first SAR windows of a phase line and
// in the tracking windows of the replica, which calibrates in about 100 us
constexpr double kGlitchPhaseDelayPs = 20e6;
constexpr double kGlitchReplicaDelayPs = 150e6;
constexpr int kReplicaIndex = 8;
constexpr uint64_t kNever = UINT64_MAX;
constexpr double kRingWindowPs = 4096.0 * 2500.0;

struct DelayLineParams {
  double spread = 0.35;
  double mismatch = 0.03;
  double tc = 0.001;
  double insertion_ps = kNominalInsertionPs;

  // Insertion drawn per line in [ins_min_ps, ins_max_ps], the same at every
  // corner and temperature
  bool insertion_drawn = false;
  double ins_min_ps = 300.0;
  double ins_max_ps = 800.0;
};

DelayLineParams delay_line_params(const SimOptions& options);

// Insertion delay that the configuration takes as known for every line
double characterized_insertion_ps(const DelayLineParams& params);

// Static characteristics of one line: process, mismatch, trim law
class DelayLine {
 public:
  DelayLine(int index, uint64_t seed, const DelayLineParams& params);

  int index() const { return index_; }
  double process_factor() const { return process_factor_; }
  double insertion_ps(double temp_c = kReferenceTempC) const;
  double insertion_mismatch() const { return insertion_mismatch_; }
  double tap_factor(int tap) const { return tap_factor_[tap]; }

  // Make one code short (non-monotonic trim law)
  void set_nonmono(int code, double factor);

  // Replace the drawn process factor
  void set_process_factor(double factor);

  // Scale the process factor so that a code gives a chosen ring count
  void place(int code, double count, double temp_c);
  double ring_count(int trim, double temp_c) const { return kRingWindowPs / (2.0 * pass_ps(trim, temp_c)); }

  double temp_factor(double temp_c) const { return 1.0 + tc_ * (temp_c - kReferenceTempC); }
  double tap_delay_ps(int tap, int trim, double temp_c) const;
  double taps_ps(int taps, int trim, double temp_c) const;
  double eop_delay_ps(int taps, int trim, double temp_c) const;
  double pass_ps(int trim, double temp_c) const;

  // Trim that brings the pass nearest 16 nominal taps (the ideal answer)
  int ideal_trim(double temp_c) const;

 private:
  int index_;
  double process_factor_;
  double nominal_insertion_ps_;
  double insertion_mismatch_ = 1.0;
  double drawn_insertion_ps_ = 0.0;
  bool insertion_drawn_;
  double tc_;
  std::array<double, kTaps> tap_factor_{};
  std::array<double, kTrimCodes> code_factor_{};
  std::array<std::array<double, kTaps + 1>, kTrimCodes> prefix_{};

  void build_prefix();
};

// Ring oscillator, end-of-pulse path and faults of one line in time
class LineDriver {
 public:
  LineDriver(const DelayLine* line, uint64_t seed);

  void add_fault(const FaultSpec& fault);

  // Inputs from the design
  void set_ring_enable(bool enable, uint64_t now_ps, int trim, double temp_c);
  void launch_edge(bool rising, uint64_t now_ps, int tap, int trim, double temp_c);

  uint64_t next_event_ps() const;
  void fire(uint64_t now_ps, int trim, double temp_c);

  bool ring_level() const;
  bool eop_level() const;
  bool ring_running() const { return running_; }
  bool stuck() const { return stuck_active_; }
  uint64_t stop_end_ps() const { return stop_end_ps_; }
  uint64_t ring_edges() const { return rising_edges_; }
  uint64_t glitch_edges() const { return glitch_edges_applied_; }
  uint64_t first_enable_ps() const { return first_enable_ps_; }
  uint64_t glitch_start_ps() const { return first_glitch_ps_; }

  // End-of-pulse delay of a launch at launch_ps with a stuck fault. A line
  // stuck high ends the pulse at the stop, one stuck low never does.
  double fault_delay_ps(uint64_t launch_ps, double delay_ps) const;

 private:
  struct Transition {
    uint64_t time_ps;
    bool level;
  };

  const DelayLine* line_;

  bool enable_ = false;
  bool running_ = false;
  bool ring_level_ = false;
  uint64_t next_toggle_ps_ = kNever;
  double next_toggle_exact_ps_ = 0.0;
  uint64_t rising_edges_ = 0;
  uint64_t first_enable_ps_ = kNever;

  bool pulse_level_ = false;
  double pulse_delay_ps_ = 0.0;
  std::deque<Transition> pulse_events_;

  bool stop_fault_ = false;
  bool stop_high_ = false;
  uint64_t stop_at_ps_ = kNever;
  uint64_t stop_end_ps_ = kNever;
  bool stuck_active_ = false;
  bool stop_clear_at_ring_ = false;

  // The model asks for the delay of a launch after the stop may have ended
  bool stop_over_ = false;

  bool runaway_fault_ = false;
  uint64_t runaway_at_ps_ = kNever;

  bool glitch_fault_ = false;
  bool glitch_persistent_ = false;
  bool glitch_timed_ = false;
  uint64_t glitch_start_ps_ = kNever;
  uint64_t first_glitch_ps_ = kNever;
  std::vector<uint64_t> glitch_times_;
  size_t glitch_next_ = 0;
  uint64_t glitch_restore_ps_ = kNever;
  uint64_t glitch_edges_applied_ = 0;
  uint64_t glitch_seed_;
  uint64_t glitch_burst_ = 0;

  void plan_burst(uint64_t start_ps);
  uint64_t next_glitch_ps() const;
};

}  // namespace mrt::sim
