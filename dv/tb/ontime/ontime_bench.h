// On-time testbench clock, inputs and delay lines
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <vector>

class Vmrt_ontime_tb;
class VerilatedContext;

namespace mrt::tb {

constexpr int kPhases = 8;
constexpr uint64_t kPeriodPs = 2500;
constexpr uint64_t kHalfPeriodPs = 1250;
constexpr size_t kHistoryCycles = 4096;

// Values the unit sees in one cycle
struct Inputs {
  bool rst_n = false;
  uint32_t tsw = 21333;
  uint32_t min_off = 20;
  uint32_t min_on = 8;
  uint32_t phase_en = 0xFF;
  std::array<uint32_t, kPhases> ins_offset{};
  uint32_t ref_code = 1600;
  bool vin_valid = false;
  uint32_t vin_sample = 3000;
  uint32_t start = 0;
  uint32_t active = 0xFF;
  uint32_t rail_state = 3;
  uint32_t fine_mode = 0;
  bool stages_enable = true;
  std::array<int, kPhases> correction{};
};

// Registered outputs of one cycle, read just after its edge
struct Outputs {
  uint32_t pwm = 0;
  uint32_t launch = 0;
  std::array<uint32_t, kPhases> tap{};
  uint32_t on = 0;
  uint32_t busy = 0;
  uint32_t done = 0;
  uint32_t bad_missing = 0;
  uint32_t bad_early = 0;
  uint32_t base_ton = 0;
  uint32_t vin_avg = 0;
  uint32_t eop_level = 0;
};

enum class LineMode { kNormal, kStuckLow, kStuckHigh };

struct LineSetup {
  LineMode mode = LineMode::kNormal;
  double insertion_ps = 500.0;
  double clock_to_out_ps = 60.0;
  double tap_ps = 156.25;
};

struct PwmEdgeSeen {
  int phase = 0;
  bool rising = false;
  uint64_t time_ps = 0;
};

class OntimeBench {
 public:
  OntimeBench(VerilatedContext* context);
  ~OntimeBench();

  // Inputs for the cycle that follows the next edge
  Inputs& next() { return next_; }

  // Advances to the next rising edge, applies next() and records the cycle
  void cycle();

  // Asserts rst_ni this many picoseconds into the coming cycle
  void assert_reset_after(uint64_t offset_ps);

  void set_line(int phase, const LineSetup& setup);
  const LineSetup& line(int phase) const { return lines_[phase]; }
  uint64_t eop_delay_ps(int phase, int tap) const;

  uint64_t edge() const { return edge_; }
  uint64_t now_ps() const { return now_ps_; }
  uint64_t reset_assert_ps() const { return reset_assert_ps_; }
  const Inputs& inputs_at(uint64_t cycle) const;
  const Outputs& outputs_at(uint64_t cycle) const;
  bool has_cycle(uint64_t cycle) const;
  uint32_t eop_before_edge(uint64_t edge) const;
  std::vector<PwmEdgeSeen> take_pwm_edges();

  Vmrt_ontime_tb& top() { return *top_; }

 private:
  struct Event {
    int phase;
    bool level;
  };

  VerilatedContext* context_;
  std::unique_ptr<Vmrt_ontime_tb> top_;
  Inputs next_;
  std::array<LineSetup, kPhases> lines_{};
  std::array<uint64_t, kPhases> latched_delay_{};
  std::multimap<uint64_t, Event> events_;
  uint64_t reset_at_ps_ = 0;
  bool reset_pending_ = false;
  uint64_t reset_assert_ps_ = 0;

  uint64_t edge_ = 0;
  uint64_t now_ps_ = 0;
  uint32_t eop_ = 0;
  uint32_t last_pwm_ = 0;
  uint32_t last_launch_ = 0;
  std::deque<Inputs> input_history_;
  std::deque<Outputs> output_history_;
  std::deque<uint32_t> eop_history_;
  uint64_t first_cycle_ = 1;
  std::vector<PwmEdgeSeen> pwm_edges_;

  void drive(const Inputs& inputs);
  void evaluate();
  void run_events_before(uint64_t limit_ps);
  Outputs read_outputs() const;
  void react_to_launch();
};

}  // namespace mrt::tb
