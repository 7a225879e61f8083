// One bench run: design, registers, polling and the shared checks
#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "bench.h"
#include "model_link.h"
#include "reg_map.h"
#include "report.h"
#include "sim_options.h"

namespace mrt::sim {

using bench::Report;


constexpr double kFineLsbPs = 156.25;
constexpr double kCoreHz = 400e6;
constexpr int kTswFractionBits = 5;
constexpr uint64_t kResetEdges = 16;
constexpr uint64_t kCommitTimeoutPs = 100000000;
constexpr uint64_t kSteadyReferenceEdges = 50;
constexpr double kOnTimeLimitLsb = 1.0;
constexpr int kMinScoredPulses = 8;
constexpr int kIdlePeriods = 4;
constexpr uint64_t kMinLatencyEvents = 20;

struct Setting {
  std::string reg;
  std::string field;
  uint32_t value = 0;
};

struct LogEntry {
  uint64_t seen_ps = 0;
  uint32_t time_us = 0;
  int source = 0;
  int index = 0;
  int cause = 0;
  int action = 0;
  int repeats = 0;

  // CAL_TABLE and CAL_COUNT of a line entry's line, read just after it
  bool has_line_words = false;
  uint32_t table_word = 0;
  uint32_t count_word = 0;
};

struct Sampled {
  uint64_t time_ps = 0;
  uint32_t word = 0;
};

struct OnTimeStats {
  int count = 0;
  double min_error = 0.0;
  double max_error = 0.0;
  double mean_error = 0.0;
  double mean_raw_error = 0.0;
  double mean_residual = 0.0;

  // Line's insertion delay less INS_OFFSET, and the error left after it
  double mean_insertion_gap = 0.0;
  double worst_beyond_gap = 0.0;
  int min_balance = 0;
  int max_balance = 0;
  int coarse_pulses = 0;
  int unsteady_pulses = 0;
  std::vector<std::string> misses;
};

class Session {
 public:
  Session(const SimOptions& options, Report& report);
  ~Session();

  bool ready() const { return bench_ != nullptr; }
  const std::string& not_ready_reason() const { return reason_; }
  Bench& bench() { return *bench_; }
  Report& report() { return report_; }
  const SimOptions& options() const { return options_; }

  // Registers by name
  bool read(const std::string& reg, uint32_t& word);
  bool write(const std::string& reg, uint32_t word, uint32_t strobe = 0xF);
  bool modify(const std::string& reg, const std::vector<std::pair<std::string, uint32_t>>& fields);
  uint32_t field_of(const std::string& reg, const std::string& field, uint32_t word) const;
  const std::vector<std::string>& access_errors() const { return access_errors_; }

  // Reset, configuration from the options and rail enable
  std::vector<Setting> settings(bool sharing_off) const;
  bool configure(const std::vector<Setting>& settings);
  bool enable_rail();
  uint64_t rail_enable_ps() const { return rail_enable_ps_; }

  // Run with background polling of state, calibration and the cause log
  void run_until(uint64_t time_ps, uint64_t poll_ps);
  void poll();
  const std::vector<LogEntry>& log() const { return log_; }
  const std::vector<Sampled>& phase_states() const { return phase_states_; }
  const std::vector<Sampled>& cal_results() const { return cal_results_; }
  uint64_t first_bit_set(const std::vector<Sampled>& history, int bit, uint64_t after_ps) const;
  uint64_t first_bit_clear(const std::vector<Sampled>& history, int bit, uint64_t after_ps) const;
  void print_log();
  void check_empty_log();

  // Entries against the cause-log rules, and reads of the empty log
  std::vector<std::string> cause_log_misses() const;
  void held_retry_check();
  void set_check_empty_log(bool check) { check_empty_log_ = check; }
  uint64_t empty_log_reads() const { return empty_log_reads_; }

  // Programmed values used for scoring
  uint32_t tsw() const { return tsw_; }
  int ins_offset(int phase) const { return ins_offset_[phase]; }
  double tsw_ps() const { return tsw_ * kClockPeriodPs / static_cast<double>(1 << kTswFractionBits); }
  uint32_t min_on() const { return min_on_; }
  bool sharing_off() const { return share_gain_ == 0; }
  uint32_t share_clamp() const { return share_clamp_; }
  double window_v() const;
  int enabled_phases() const { return options_.phases; }
  const ModelLink& model() const { return model_; }
  uint32_t phase_mask() const { return (1u << options_.phases) - 1u; }

  // BASE_TON as the rounded formula, from the same inputs
  static uint32_t base_ton(uint32_t reference, uint32_t tsw, uint32_t vin_avg, uint32_t min_on);

  OnTimeStats score_on_time(int phase, uint64_t from_ps, uint64_t to_ps);
  bool reference_steady(uint64_t time_ps) const;

  // Shared checks: rail window, disabled stages, trim hand-off, APB, model
  void common_checks(uint64_t window_from_ps, bool check_rail = true);
  void write_rail_csv();
  void write_pulse_csv();

 private:
  SimOptions options_;
  Report& report_;
  std::string reason_;
  std::unique_ptr<Bench> bench_;
  ModelLink model_;
  std::vector<Setting> user_settings_;
  std::vector<std::string> access_errors_;

  uint64_t rail_enable_ps_ = 0;
  uint32_t tsw_ = 0;
  std::array<int, kNumPhases> ins_offset_{};
  uint32_t min_on_ = 8;
  uint32_t share_gain_ = 16;
  uint32_t share_clamp_ = 8;
  uint32_t ov_threshold_ = 0;
  uint32_t uv_threshold_ = 0;

  std::vector<LogEntry> log_;
  bool check_empty_log_ = false;
  bool empty_log_due_ = true;
  uint64_t empty_log_reads_ = 0;
  std::vector<std::string> empty_log_misses_;
  std::vector<Sampled> phase_states_;
  std::vector<Sampled> cal_results_;
  uint64_t next_poll_ps_ = 0;
  std::vector<std::pair<uint64_t, FieldSetting>> timed_;
  size_t next_timed_ = 0;

  void apply_timed_settings();
};

std::string format(const char* pattern, ...);

}  // namespace mrt::sim
