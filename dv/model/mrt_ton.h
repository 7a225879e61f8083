// On-time arithmetic and pulse timing
#pragma once

#include <cstdint>
#include <set>
#include <vector>

namespace mrt {

constexpr int kFineBits = 4;
constexpr int kFinePerCycle = 1 << kFineBits;
constexpr int kTonMax = 8191;
constexpr int kCoarseMax = 511;
constexpr uint32_t kVinFloor = 1024;
constexpr uint32_t kVinAvgReset = 3000;
constexpr double kCyclePs = 2500.0;
constexpr double kFineLsbPicoseconds = kCyclePs / kFinePerCycle;
constexpr double kRefLsbVolts = 0.5e-3;
constexpr double kVinLsbVolts = 4e-3;
constexpr int kTswFraction = 5;

// BASE_TON is the rounded formula, so it is never further than this from it
constexpr double kFormulaToleranceLsb = 0.5;

// Cycles before a start in which BASE_TON inputs may have been taken
constexpr int kBaseTonWindow = 48;

// Edges after S at which the pulse events fall
constexpr int kLaunchHoldEdges = 2;
constexpr int kVerdictEdges = 4;
constexpr int kMaxOverrunEdges = 2;
constexpr int kMinOffFloor = 4;

// A MIN_ON of 0 acts as 1
constexpr uint32_t kMinOnFloor = 1;

// BASE_TON as R x TSW / (16 x max(V, 1024)) rounded half up in exact
// integer arithmetic, clamped
int base_ton(uint32_t ref_code, uint32_t tsw, uint32_t vin_avg, uint32_t min_on);

// R x TSW / (16 x max(V, 1024)) in double precision, which is Vref / Vin x Tsw
// in fine LSBs. A tie of the exact quotient is exactly representable, so it
// lands exactly half an LSB from both neighbours.
double base_ton_ideal(uint32_t ref_code, uint32_t tsw, uint32_t vin_avg);

// True when BASE_TON meets the formula, or sits on a clamp the formula passes
bool base_ton_meets_formula(int base, uint32_t ref_code, uint32_t tsw, uint32_t vin_avg, uint32_t min_on,
                            double* error_lsb = nullptr);

// Commanded on-time of one phase at its start
struct PhaseOnTime {
  bool fine = false;
  int fine_lsb = 0;  // T(p) in fine mode, the clamped on-time in coarse mode
  int count = 0;     // C
  int tap = 0;       // k, fine mode only
};

PhaseOnTime phase_on_time(int base, int balance, int offset, uint32_t min_on, bool fine);

// Sign-extends a BalW-bit balance correction
int balance_value(uint32_t raw, int width = 6);

// Edges of one pulse that starts at edge S
struct PulseEdges {
  uint64_t start = 0;
  uint64_t count_edge = 0;  // S + C: launch (fine) or flop clear (coarse)
  uint64_t clear = 0;       // pulse flop clears
  uint64_t done = 0;        // pulse-done strobe and verdict
  uint64_t earliest_next = 0;

  bool flop_set_in(uint64_t cycle) const { return cycle >= start && cycle < clear; }
  bool busy_in(uint64_t cycle) const { return cycle >= start && cycle < done; }
  bool launch_in(uint64_t cycle, bool fine) const { return fine && cycle >= count_edge && cycle < clear; }
};

PulseEdges pulse_edges(uint64_t start, int count, bool fine, uint32_t min_off);

// Set of values present in a window of cycles, from a change history
class ValueHistory {
 public:
  void record(uint64_t cycle, uint32_t value);
  void clear() { changes_.clear(); }
  bool empty() const { return changes_.empty(); }
  uint32_t at(uint64_t cycle) const;
  std::set<uint32_t> in_window(uint64_t from, uint64_t to) const;
  void forget_before(uint64_t cycle);

 private:
  struct Change {
    uint64_t cycle;
    uint32_t value;
  };
  std::vector<Change> changes_;
};

// Every BASE_TON that inputs present in [from, to] can give
std::set<int> base_ton_candidates(const ValueHistory& ref_code, const ValueHistory& tsw, const ValueHistory& vin_avg,
                                  const ValueHistory& min_on, uint64_t from, uint64_t to);

}  // namespace mrt
