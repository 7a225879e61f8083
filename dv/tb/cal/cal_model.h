// Calibration reference model and invariant checks
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "cal_bench.h"
#include "mrt_check.h"

namespace mrt::tb {

constexpr int64_t kNoWindow = INT64_MIN;

enum Cause {
  kCauseNone = 0,
  kCauseStopped = 1,
  kCauseRunaway = 2,
  kCauseGlitch = 3,
  kCauseRail = 4,
  kCauseBracket = 5,
  kCauseDrift = 6
};

// Counts a window can read: every value from lo to hi
struct Span {
  int lo = 0;
  int hi = 0;
  bool can_reach(int target) const { return hi >= target; }
  bool can_miss(int target) const { return lo < target; }
};

// One finished attempt or tracking verdict as the design reported it
struct Result {
  uint64_t cycle = 0;
  int line = 0;
  int cause = 0;
  int code = 0;
  bool aborted = false;
  bool tracking = false;
  bool judged = false;
  uint64_t start_cycle = 0;
};

struct ReplicaStep {
  uint64_t cycle = 0;
  int direction = 0;
  int code = 0;
};

class Model {
 public:
  explicit Model(const CalBench& bench);

  void observe(CalBench& bench);
  void reset_seen(CalBench& bench);
  void finish(CalBench& bench);

  // Window placement, once a SAR trial write has shown it
  bool phase_known() const { return phase_known_; }
  int64_t gap_start() const { return (gap_lo_ + gap_hi_) / 2; }
  int64_t window_index(int64_t cycle) const;
  int64_t window_start(int64_t index) const { return gap_start() + index * kFrameCycles + kGapCycles; }
  int64_t window_end(int64_t index) const { return gap_start() + (index + 1) * kFrameCycles; }

  // Count span of one window at one code, from the ring's own law
  Span window_span(const CalBench& bench, int line, int code, int64_t index) const;
  Span cycles_span(const CalBench& bench, int line, int code, int64_t first_cycle, int64_t cycles) const;

  const std::vector<Result>& results() const { return results_; }
  const std::vector<ReplicaStep>& steps() const { return steps_; }
  std::vector<Result> results_of(int line) const;
  int64_t attempt_first_window(int line) const;
  bool line_busy(int line) const { return lines_[line].busy; }
  bool retry_held(int line) const { return held_[line]; }
  uint64_t gave_up_cycle(int line) const { return gave_up_cycle_[line]; }
  int queued(int phase) const { return queued_[phase]; }
  bool tracking() const { return tracking_; }
  int tracking_code() const { return track_code_; }
  int calibrated_code() const { return track_base_; }
  uint64_t glitch_windows_seen() const { return glitch_tracking_seen_; }

  std::vector<Check*> checks();

  Check attempt{"attempt results against the model"};
  Check starts{"attempt starts have a reason"};
  Check sar{"SAR trials against the window counts"};
  Check table{"CAL_TABLE and CAL_COUNT"};
  Check retries{"retry and give-up"};
  Check gaps{"trim writes in the gap"};
  Check fine_trim{"fine-mode trim one LSB, never in a pulse"};
  Check sar_trim{"SAR writes only out of rotation or coarse-only"};
  Check tracking_check{"replica tracking"};
  Check deltas{"deltas handed to phases"};
  Check ready_check{"line ready"};
  Check reset_check{"outputs in reset"};

 private:
  struct LineRecord {
    std::vector<std::pair<uint64_t, int>> trims;
    std::vector<std::pair<uint64_t, bool>> ring_en;
    bool busy = false;
    uint64_t start_cycle = 0;
    int fails_before = 0;
    int expect_give_up_check = -1;
    bool passed = false;
    int last_good = 32;
    int deltas_since_pass = 0;
  };

  const CalBench& bench_;
  std::array<LineRecord, kLines> lines_{};
  std::vector<Result> results_;
  std::vector<ReplicaStep> steps_;
  std::vector<std::pair<uint64_t, int>> replica_moves_;
  std::array<uint64_t, kLines> gave_up_cycle_{};
  std::array<int, kPhases> queued_{};
  std::array<int64_t, kPhases> restore_expect_{};
  std::array<bool, kPhases> restore_pending_{};
  std::array<bool, kPhases> placed_{};
  std::array<bool, kPhases> entered_{};
  std::array<bool, kPhases> was_in_rotation_{};
  std::array<uint32_t, kPhases> ready_history_{};
  std::array<uint32_t, kPhases> idle_history_{};
  std::array<std::string, kPhases> unready_detail_{};
  std::array<uint32_t, kPhases> empty_history_{};
  std::array<bool, kPhases> awaiting_answer_{};
  std::array<uint64_t, kLines> retry_due_{};
  std::array<uint64_t, kLines> give_up_at_{};
  std::array<uint64_t, kLines> abort_check_at_{};
  std::array<uint64_t, kLines> last_reason_{};
  uint32_t started_since_off_ = 0;

  // Retries held to a window start, and retries dropped by the rail
  std::array<bool, kLines> held_{};
  std::array<uint64_t, kLines> held_answer_{};
  std::array<int64_t, kLines> held_from_{};
  std::array<int64_t, kLines> held_to_{};
  std::array<int64_t, kLines> held_late_from_{};
  std::array<int64_t, kLines> held_early_to_{};
  std::array<uint64_t, kLines> drop_due_{};
  int prev_rail_ = kRailOff;
  std::array<bool, kLines> fail_at_once_{};
  std::array<bool, kLines> fail_off_{};

  bool phase_known_ = false;
  int64_t gap_lo_ = 0;
  int64_t gap_hi_ = 0;
  uint64_t reset_cycle_ = 0;

  // Replica tracking state
  bool tracking_ = false;
  bool frozen_ = false;
  int track_code_ = 32;
  int track_base_ = 32;
  int follow_code_ = 32;
  bool follow_valid_ = false;
  std::array<bool, kPhases> launching_{};
  std::array<bool, kPhases> recal_pending_{};
  int64_t track_next_window_ = 0;
  bool has_partner_ = false;
  Span partner_{};
  bool partner_loose_ = false;
  uint64_t glitch_tracking_seen_ = 0;

  int trim_at(int line, uint64_t cycle) const;
  uint64_t attempt_enable(int line, uint64_t from, uint64_t to) const;
  bool ring_at(int line, uint64_t cycle) const;
  void learn_gap(uint64_t cycle, int line);
  void hold_retry(int line, uint64_t answer);
  void drop_retry(int line, uint64_t now);
  void judge_attempt(CalBench& bench, int line, uint64_t start, const Result& result);
  void judge_tracking_window(CalBench& bench, int64_t index);
  void on_result(CalBench& bench, int line);
  void check_trims(CalBench& bench);
  void check_ready(CalBench& bench);
  void queue_deltas(CalBench& bench, int direction);
  std::string where(int line) const;
};

}  // namespace mrt::tb
