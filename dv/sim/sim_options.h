// Bench options
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace mrt::sim {

// One injected delay-line fault
struct FaultSpec {
  enum class Kind { kRingStop, kRunaway, kTrimNonmono, kMeasGlitch };
  Kind kind = Kind::kRingStop;
  int line = 0;
  bool has_time = false;
  double time_s = 0.0;
  bool stuck_high = false;
  double duration_s = 0.0;
  int code = 32;
  bool persistent = false;
  std::string text;

  // A stop that ends when the line's ring is next enabled
  bool clear_at_ring = false;
};

// A line's process factor replaced by a chosen one, from time zero or from T
struct LineDelayChange {
  int line = 0;
  double factor = 1.0;
  bool has_time = false;
  double time_s = 0.0;
};

// A value or an A:B pair (current or temperature)
struct Range {
  double from = 0.0;
  double to = 0.0;
  bool is_step = false;
};

// A register field given on the command line (--set REG.FIELD=VALUE)
struct FieldSetting {
  std::string reg;
  std::string field;
  uint32_t value = 0;
};

// A register field written at a set time of the run (--write T:REG.FIELD=VALUE)
struct TimedSetting {
  double time_s = 0.0;
  FieldSetting setting;
};

// Characterized insertion delay of a line at the typical corner and 25 C.
// At the fast corner of 35 % spread it still brings tap 15's end of pulse
// after the clock edge that follows the launch edge.
constexpr double kNominalInsertionPs = 625.0;

struct SimOptions {
  std::string command;
  std::vector<std::string> arguments;

  // Operating point
  int phases = 8;
  double vin = 12.0;
  double vout = 0.80;
  double fsw = 600e3;

  // Delay-line model
  double spread = 0.35;
  double mismatch = 0.03;
  double tc = 0.001;
  double insertion_ps = kNominalInsertionPs;
  bool insertion_drawn = false;
  double ins_min_ps = 300.0;
  double ins_max_ps = 800.0;
  uint64_t seed = 1;

  // Ring count of every line at its placed code, drawn in [from, to]
  Range boundary{};
  bool boundary_given = false;

  // Lines slowed or sped up past their trim range (--line-delay)
  std::vector<LineDelayChange> line_delays;

  // Plant
  double inductance = 150e-9;
  double resistance = 1.3e-3;
  double rmis = 0.0;
  double capacitance = 3e-3;
  double esr = 0.3e-3;
  Range load{20.0, 20.0, false};
  bool load_given = false;
  double step_at_s = 300e-6;
  double slew_a_per_s = 1e9;
  double load_knee = 0.5;

  // Samplers
  double adc_noise_lsb = 0.3;
  std::vector<double> isns_gain{};
  std::vector<double> isns_offset{};

  // Temperature
  Range temp{25.0, 25.0, false};
  double over_s = 2e-3;
  double temp_start_s = 0.0;

  // A phase taken out by its PHASE_EN bit from one time to another
  int phase_out = -1;
  double phase_out_from_s = 0.0;
  double phase_out_to_s = 0.0;

  // Run control
  double until_s = 0.0;
  bool until_given = false;
  std::string vcd_path;
  std::string rail_csv_path;
  std::string pulse_csv_path;
  bool quiet = false;
  bool rand_init = false;
  uint64_t rand_init_seed = 0;
  std::vector<FaultSpec> faults;
  std::vector<FieldSetting> settings;
  std::vector<TimedSetting> timed_settings;
  std::vector<std::string> events;
  std::vector<std::string> plusargs;
  bool ins_offset_auto = true;

  // INS_OFFSET from each line's own insertion delay at 25 C instead of the
  // characterized value
  bool ins_offset_per_line = false;

  // A run whose rail must never reach REGULATE
  bool no_regulation = false;

  // Start of a temperature ramp
  double ramp_at_s = 0.0;

  // A run that must see a held retry whose window start falls in a pulse
  bool need_retry_in_pulse = false;

  // Error-sample-to-PWM latency: the limit, and whether the run must score it
  int latency_limit = 8;
  bool check_latency = false;

  // The share limit is a bench figure because the requirements give none
  double share_limit_pct = 10.0;
  double recovery_band = 0.01;

  // Boost runs: the time after the step by which the rail must stay within
  // the recovery band, whether the run without boost is left out, and whether
  // boost must make the undershoot smaller
  double settle_s = 0.0;
  bool settle_given = false;
  bool boost_only = false;
  bool boost_cut = false;

  // Boost sweeps: ON thresholds in mV with OFF at half, and those at which
  // boost must cut the undershoot; the number of phases shed at the step
  std::vector<double> sweep_on_mv;
  std::vector<double> sweep_cut_mv;
  int need_shed = -1;

  // Protection runs that keep the condition up through every restart
  bool persistent = false;
};

// Parses argv; throws std::runtime_error with a readable message
SimOptions parse_options(int argc, char** argv);

// Parses "150us", "2ms", "1e-3", "300ns" into seconds
double parse_time(const std::string& text);

FaultSpec parse_fault(const std::string& text);

TimedSetting parse_timed_setting(const std::string& text);

LineDelayChange parse_line_delay(const std::string& text);

std::string usage_text();

}  // namespace mrt::sim
