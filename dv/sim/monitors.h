// Bench monitors for pulses, trims and the rail
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "buck_plant.h"
#include "mrt_ports.h"

namespace mrt::sim {

constexpr uint64_t kClockPeriodPs = 2500;
constexpr uint64_t kHalfPeriodPs = 1250;
constexpr uint64_t kPulseDoneEdges = 4;
constexpr int kBadRunToCoarse = 2;

inline double ps_to_us(uint64_t time_ps) { return static_cast<double>(time_ps) * 1e-6; }

struct PulseRecord {
  int phase = 0;
  uint64_t start_edge = 0;
  uint64_t rise_ps = 0;
  uint64_t fall_ps = 0;
  bool fell = false;
  bool fall_on_clock = false;
  bool launched = false;
  uint64_t launch_edge = 0;
  uint64_t done_edge = 0;
  bool done_known = false;
  int tap = 0;
  int trim = 0;
  uint32_t dac_code = 0;
  bool stage_enabled = true;
  bool trim_moved = false;
  std::string trim_note;
  bool ring_running = false;
  double temp_c = 0.0;

  uint64_t width_ps() const { return fall_ps - rise_ps; }
  uint64_t coarse_count() const { return launch_edge - start_edge; }
};

struct RingChange {
  int line = 0;
  uint64_t edge = 0;
  bool high = false;
};

struct TrimChange {
  int line = 0;
  uint64_t edge = 0;
  uint64_t time_ps = 0;
  int from = 0;
  int to = 0;
  bool phase_fine = false;
  bool phase_switching = false;
};

// Pulses, the trim hand-off rules and pulses on disabled stages
class PulseMonitor {
 public:
  void on_pwm(int phase, bool rising, uint64_t time_ps, uint64_t edge, const std::array<uint32_t, kNumLines>& trim,
              uint32_t dac_code, bool stage_enabled, bool ring_running, double temp_c);
  void on_launch(int phase, bool rising, uint64_t edge, int tap, int trim);
  void on_trim(int line, int from, int to, uint64_t time_ps, uint64_t edge, bool stage_enabled);
  void on_ring_enable(int line, bool enable, uint64_t edge);
  void on_edge(const PortSample& sample);

  const std::vector<PulseRecord>& pulses() const { return pulses_; }
  const std::vector<TrimChange>& trim_changes() const { return trim_changes_; }
  const std::vector<RingChange>& ring_changes() const { return ring_changes_; }
  const std::vector<std::string>& handoff_misses() const { return handoff_misses_; }
  const std::vector<std::string>& step_misses() const { return step_misses_; }
  const std::vector<std::string>& idle_misses() const { return idle_misses_; }
  void set_idle_limit(uint64_t limit_ps) { idle_limit_ps_ = limit_ps; }
  void set_idle_exempt(uint32_t phases) { idle_exempt_ = phases; }
  void finish_idle(uint64_t now_ps);
  uint64_t disabled_stage_edges() const { return disabled_stage_edges_; }
  uint64_t first_disabled_stage_ps() const { return first_disabled_stage_ps_; }
  uint64_t launch_while_ring() const { return launch_while_ring_; }
  bool phase_fine(int phase) const { return fine_[phase]; }
  void show_fine(uint32_t fine);

 private:
  static constexpr size_t kMissLimit = 20;

  std::vector<PulseRecord> pulses_;
  std::array<int, kNumPhases> open_{-1, -1, -1, -1, -1, -1, -1, -1};
  std::array<int, kNumPhases> last_{-1, -1, -1, -1, -1, -1, -1, -1};
  std::array<bool, kNumPhases> fine_{};
  std::array<int, kNumPhases> bad_run_{};
  std::array<std::array<bool, 4>, kNumPhases> eop_recent_{};
  std::array<bool, kNumPhases> launch_before_{};
  std::array<bool, kNumPhases> verdict_due_{};
  std::array<bool, kNumPhases> eop_early_{};
  std::array<bool, kNumPhases> eop_seen_{};
  std::array<uint64_t, kNumPhases> attempt_end_{};
  std::array<uint64_t, kNumPhases> coarse_since_{};
  uint64_t mode_events_ = 0;
  void judge_pulses(const PortSample& sample);
  std::array<bool, kNumLines> ring_on_{};
  std::array<bool, kNumLines> ring_since_pulse_{};
  std::vector<TrimChange> trim_changes_;
  std::vector<RingChange> ring_changes_;
  std::vector<std::string> handoff_misses_;
  std::vector<std::string> step_misses_;
  std::vector<std::string> idle_misses_;
  uint64_t idle_limit_ps_ = 0;
  std::array<uint64_t, kNumPhases> busy_since_ps_{};
  std::array<uint64_t, kNumPhases> busy_since_starts_{};
  uint64_t starts_ = 0;
  std::array<bool, kNumPhases> idle_flagged_{};
  uint32_t last_enable_ = 0;
  uint32_t idle_exempt_ = 0;

  void close_idle(int phase, uint64_t now_ps);
  void add_handoff_miss(const std::string& text);
  uint64_t handoff_count_ = 0;
  uint64_t disabled_stage_edges_ = 0;
  uint64_t first_disabled_stage_ps_ = 0;
  uint64_t launch_while_ring_ = 0;
};

struct RailPoint {
  uint64_t time_ps = 0;
  float vout_min = 0.0f;
  float vout_max = 0.0f;
  float vref = 0.0f;
  float inductor_current = 0.0f;
  float load_current = 0.0f;
  std::array<float, kNumPhases> phase_current{};
  bool pgood = false;
};

// Output voltage against the reference, recorded in short blocks
class RailMonitor {
 public:
  static constexpr int kEdgesPerPoint = 8;

  void on_edge(uint64_t time_ps, const BuckPlant& plant, double vref, bool pgood);

  const std::vector<RailPoint>& points() const { return points_; }
  uint64_t pgood_rise_ps() const { return pgood_rise_ps_; }
  uint64_t pgood_fall_count() const { return pgood_falls_; }

  // Largest |Vout - Vref| in [from, to), in volts
  double max_deviation(uint64_t from_ps, uint64_t to_ps) const;
  double min_vout(uint64_t from_ps, uint64_t to_ps) const;
  double max_vout(uint64_t from_ps, uint64_t to_ps) const;

  // Last time in [from, to) that Vout left target +/- band, or 0 if never
  uint64_t last_outside(uint64_t from_ps, uint64_t to_ps, double target, double band) const;

 private:
  std::vector<RailPoint> points_;
  RailPoint block_;
  int block_edges_ = 0;
  bool last_pgood_ = false;
  uint64_t pgood_rise_ps_ = 0;
  uint64_t pgood_falls_ = 0;
};

}  // namespace mrt::sim
