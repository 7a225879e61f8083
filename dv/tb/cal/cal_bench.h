// Calibration testbench clock, rings and neighbour units
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "delay_line.h"

class Vmrt_cal_tb;
class VerilatedContext;

namespace mrt::tb {

constexpr int kLines = 9;
constexpr int kPhases = 8;
constexpr int kReplica = 8;
constexpr uint64_t kPeriodPs = 2500;
constexpr uint64_t kHalfPeriodPs = 1250;
constexpr int kWindowCycles = 4096;
constexpr int kGapCycles = 64;
constexpr int kFrameCycles = kWindowCycles + kGapCycles;
constexpr uint64_t kNeverPs = UINT64_MAX;

enum RailState {
  kRailOff = 0,
  kRailCalibrate = 1,
  kRailSoftstart = 2,
  kRailRegulate = 3,
  kRailFaultOff = 4,
  kRailHiccupWait = 5,
  kRailLatched = 6
};
enum Takeout { kTakeoutIn = 0, kTakeoutDrain = 1, kTakeoutOut = 2, kTakeoutRecal = 3 };

// CAL_CFG, CAL_TARGET and CAL_LIMITS at their reset values
struct CalConfig {
  int target = 2048;
  int min_count = 1024;
  int max_count = 4096;
  int stall_limit = 64;
  int glitch_tol = 4;
  int track_threshold = 16;
  int drift_bound = 8;
  int bracket_limit = 24;
};

// Values the unit samples at the edge that ends a cycle
struct Inputs {
  bool rst_n = false;
  CalConfig cfg;
  bool cal_start = false;
  uint32_t cal_mask = 0;
  uint32_t phase_en = 0xFF;
  uint32_t start = 0;
  uint32_t active = 0;
  uint32_t shed = 0;
  uint32_t add = 0;
  uint32_t recal = 0;
  std::array<int, kPhases> takeout{};
  uint32_t busy = 0;
  uint32_t done = 0;
  uint32_t eop_level = 0;
  int rail_state = kRailOff;
  uint32_t fine_mode = 0;
  bool stages_enable = false;
  uint32_t recover = 0;
  uint32_t retry = 0;
  uint32_t give_up = 0;
  bool track_freeze = false;
};

struct TableEntry {
  int code = 0;
  int count_k = 0;
  int count_k1 = 0;
  int cause = 0;
  int retries = 0;
  bool passed = false;
  bool gave_up = false;
};

// Registered outputs of one cycle, read just after its edge
struct Outputs {
  std::array<int, kLines> trim{};
  uint32_t ring_en = 0;
  uint32_t result_valid = 0;
  std::array<int, kLines> cause{};
  uint32_t aborted = 0;
  bool replica_step = false;
  uint32_t ready = 0;
  uint32_t ready_settled = 0;
  uint32_t calibrating = 0;
  uint32_t busy = 0;
  uint32_t waiting = 0;
  uint32_t passed = 0;
  uint32_t failed = 0;
  uint32_t skipped = 0;
  bool all_done = false;
  std::array<TableEntry, kLines> table{};
};

// Faults a case places on one ring
struct RingFaults {
  bool stuck = false;
  bool stuck_high = false;
  uint64_t stuck_at_ps = 0;
  uint64_t stuck_until_ps = kNeverPs;
  bool fast = false;
  double fast_period_ps = 0.0;
  uint64_t fast_at_ps = 0;
};

// Ring oscillator of one line: period from the trim law, phase free against the core clock
class Ring {
 public:
  Ring(const sim::DelayLine* line, uint64_t seed) : line_(line), random_(seed) {}

  double scale = 1.0;
  RingFaults faults;

  double period_ps(int trim, double temp_c, uint64_t now_ps) const;
  bool stuck_at(uint64_t now_ps) const {
    return faults.stuck && now_ps >= faults.stuck_at_ps && now_ps < faults.stuck_until_ps;
  }

  void set_enable(bool enable, uint64_t now_ps, int trim, double temp_c);
  uint64_t next_event_ps() const;
  void fire(uint64_t now_ps, int trim, double temp_c);
  bool level(uint64_t now_ps) const;

  // Extra rising edges at chosen times (a measurement glitch)
  void add_glitch(uint64_t at_ps);
  const std::vector<uint64_t>& glitches_applied() const { return glitch_applied_; }
  uint64_t rising_edges() const { return rising_edges_; }
  const sim::DelayLine* line() const { return line_; }

 private:
  const sim::DelayLine* line_;
  std::mt19937_64 random_;
  bool enable_ = false;
  bool running_ = false;
  bool level_ = false;
  double next_toggle_ = 0.0;
  uint64_t rising_edges_ = 0;
  uint64_t last_fire_ps_ = 0;
  std::vector<uint64_t> glitch_plan_;
  size_t glitch_next_ = 0;
  uint64_t glitch_restore_ps_ = kNeverPs;
  std::vector<uint64_t> glitch_applied_;

  uint64_t next_toggle_ps() const;
};

// Temperature through a list of points, linear between them
struct TempRamp {
  std::vector<std::pair<uint64_t, double>> points{{0, 25.0}};
  void hold(double temp_c) { points = {{0, temp_c}}; }
  void to(uint64_t at_ps, double temp_c) { points.push_back({at_ps, temp_c}); }
  double at(uint64_t now_ps) const;
};

// Take-out state and pulses of one phase as the sequencer and on-time generator play them
struct PhasePlay {
  int takeout = kTakeoutIn;
  bool marked = false;
  bool returning = false;
  bool calibrated_in_recal = false;
  bool busy = false;
  uint64_t start_cycle = 0;
  uint64_t done_cycle = 0;
  uint64_t next_start_cycle = 0;
  uint64_t pulses = 0;
};

class Model;

class CalBench {
 public:
  CalBench(VerilatedContext* context, uint64_t seed, const sim::DelayLineParams& params);
  ~CalBench();

  // Set-up
  Inputs in;
  TempRamp temp;
  int pulse_cycles = 44;
  int off_min_cycles = 8;
  int off_max_cycles = 40;
  bool answer_faults = true;
  int answer_min_cycles = 1;
  int answer_max_cycles = 8;
  uint64_t seed() const { return seed_; }
  void set_model(Model* model) { model_ = model; }

  Ring& ring(int line) { return *rings_[line]; }
  const Ring& ring(int line) const { return *rings_[line]; }
  const sim::DelayLine& line(int index) const { return *lines_[index]; }
  void set_nonmono(int line, int code, double factor) { lines_[line]->set_nonmono(code, factor); }

  // Scale a line so that one code reads a given count
  void place_code(int line, int code, double count);

  // Run
  void step();
  void run_cycles(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t max_cycles);
  void reset(uint64_t cycles);
  void assert_reset();
  void release_reset();

  // Observed state
  uint64_t cycle() const { return cycle_; }
  uint64_t now_ps() const { return now_ps_; }
  const Outputs& out() const { return out_; }
  const Outputs& prev_out() const { return prev_out_; }
  const Inputs& sampled() const { return sampled_; }
  PhasePlay& play(int phase) { return play_[phase]; }
  double temp_now() const { return temp.at(now_ps_); }
  int fails_in_row(int line) const { return fails_in_row_[line]; }

  // Neighbour actions a case can take
  void rail(int state);
  void cal_ctrl(uint32_t mask);
  void shed(int phase) { play_[phase].marked = true; }
  void add(int phase) { play_[phase].marked = false; }
  void fallback(int phase);
  void stop_pulses(bool stop) { pulses_stopped_ = stop; }

  // Strobes for the next cycle only
  uint32_t strobe_cal_mask = 0;
  bool strobe_cal_start = false;


 private:
  VerilatedContext* context_;
  std::unique_ptr<Vmrt_cal_tb> top_;
  uint64_t seed_;
  std::mt19937_64 random_;
  std::array<std::unique_ptr<sim::DelayLine>, kLines> lines_;
  std::array<std::unique_ptr<Ring>, kLines> rings_;
  std::array<PhasePlay, kPhases> play_{};
  Model* model_ = nullptr;

  uint64_t cycle_ = 0;
  uint64_t now_ps_ = 0;
  bool clk_ = false;
  Outputs out_;
  Outputs prev_out_;
  Inputs sampled_;
  Inputs applied_;
  uint32_t ring_levels_ = 0;
  bool pulses_stopped_ = false;

  // Fault manager state
  std::array<int, kLines> fails_in_row_{};
  std::array<int64_t, kLines> answer_at_{};
  std::array<bool, kLines> answer_give_up_{};
  std::array<bool, kLines> retry_waiting_{};
  int answered_rail_ = kRailOff;
  std::array<bool, kPhases> fine_pending_{};
  std::array<uint32_t, 4> ring_sync_{};

  // Pending one-cycle strobes
  uint32_t next_recover_ = 0;

  void apply_inputs();
  void read_outputs();
  void posedge();
  void plan_cycle();
  void plan_takeout(int phase);
  void advance_to(uint64_t time_ps);
  bool running_rail() const;
};

}  // namespace mrt::tb
