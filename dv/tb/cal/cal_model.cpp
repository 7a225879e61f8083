// Calibration reference model and invariant checks

#include "cal_model.h"

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <sstream>

namespace mrt::tb {

namespace {

constexpr int kHealthCycles = 256;

// The health count runs from edge R+31 to R+287 after the ring enable at R.
// Its span is taken a few cycles either side of R+31 because the two-flop
// synchronizer and the ring's free phase blur the first counted edge.
constexpr int kHealthFirst = 31;
constexpr int kHealthBlur = 4;

// Results and stall detection may land this long after the health check
constexpr int kHealthSettle = 48;

// An attempt may start a few cycles after the strobe that asked for it
constexpr uint64_t kStartSlack = 16;

// Longest attempt of the specification, from its start to its result
constexpr long long kAttemptLimitCycles = 41900;
constexpr int kResultSlack = 72;
constexpr int kStallSlackBefore = 4;
constexpr int kStallSlackAfter = 24;
constexpr double kStepOverTwoPs = 1200.0;
constexpr double kSpanMargin = 0.02;

// A held retry's attempt may show BUSY a few cycles off the window start
constexpr int64_t kHeldSlack = 3;

// Only OFF and LATCHED drop a held retry, which FAULT_OFF and HICCUP_WAIT keep
bool rail_stopped(int state) { return state == kRailOff || state == kRailLatched; }

// One legal end of an attempt
struct Outcome {
  int cause = 0;
  int64_t from = 0;
  int64_t to = 0;
  int code = -1;
  bool early = false;
};

std::string text(const char* format, long long a = 0, long long b = 0, long long c = 0, long long d = 0,
                 long long e = 0) {
  char buffer[256];
  std::snprintf(buffer, sizeof buffer, format, a, b, c, d, e);
  return buffer;
}

bool bit(uint32_t word, int index) { return (word >> index) & 1u; }

}  // namespace

Model::Model(const CalBench& bench) : bench_(bench) {
  restore_expect_.fill(-1);
  gave_up_cycle_.fill(0);
  retry_due_.fill(0);
  give_up_at_.fill(0);
  abort_check_at_.fill(0);
  last_reason_.fill(0);
  held_.fill(false);
  drop_due_.fill(0);
  for (int line = 0; line < kLines; ++line) {
    lines_[line].trims.push_back({0, 32});
    lines_[line].ring_en.push_back({0, false});
  }
}

std::vector<Check*> Model::checks() {
  return {&attempt,  &starts,   &sar,    &table,          &retries,     &gaps,
          &fine_trim, &sar_trim, &deltas, &tracking_check, &ready_check, &reset_check};
}

std::vector<Result> Model::results_of(int line) const {
  std::vector<Result> list;
  for (const auto& result : results_) {
    if (result.line == line) list.push_back(result);
  }
  return list;
}

int64_t Model::attempt_first_window(int line) const {
  const LineRecord& record = lines_[line];
  if (!record.busy || !phase_known_) return kNoWindow;
  const uint64_t enable = attempt_enable(line, record.start_cycle > 2 ? record.start_cycle - 2 : 0, UINT64_MAX);
  if (enable == 0) return kNoWindow;
  for (const auto& change : record.trims) {
    if (change.first > enable + kHealthCycles) {
      return window_index(static_cast<int64_t>(change.first) + kGapCycles) - 1;
    }
  }
  return kNoWindow;
}

std::string Model::where(int line) const { return text("cycle %lld line %lld: ", (long long)bench_.cycle(), line); }

int Model::trim_at(int line, uint64_t cycle) const {
  const auto& trims = lines_[line].trims;
  int value = 32;
  for (auto it = trims.rbegin(); it != trims.rend(); ++it) {
    if (it->first <= cycle) {
      value = it->second;
      break;
    }
  }
  return value;
}

uint64_t Model::attempt_enable(int line, uint64_t from, uint64_t to) const {
  // Take the last enable, as the ring stays enabled to the end of the
  // attempt. A replica that has just passed can enable its ring for tracking
  // in the first cycles of an attempt, which then stops the ring for a cycle
  // and enables it again.
  bool level = false;
  uint64_t rise = 0;
  for (const auto& change : lines_[line].ring_en) {
    if (change.first > to) break;
    if (change.first >= from && change.second) rise = change.first;
    level = change.second;
  }
  if (rise != 0) return rise;

  // A ring still running from tracking counts as enabled at the start
  return level ? from : 0;
}

bool Model::ring_at(int line, uint64_t cycle) const {
  bool level = false;
  for (const auto& change : lines_[line].ring_en) {
    if (change.first > cycle) break;
    level = change.second;
  }
  return level;
}

int64_t Model::window_index(int64_t cycle) const {
  const double offset = static_cast<double>(cycle - gap_start() - kGapCycles);
  return static_cast<int64_t>(std::floor(offset / kFrameCycles));
}

Span Model::cycles_span(const CalBench& bench, int line, int code, int64_t first_cycle, int64_t cycles) const {
  const Ring& ring = bench.ring(line);
  const double t0 = static_cast<double>(first_cycle) * kPeriodPs;
  const double t1 = t0 + static_cast<double>(cycles) * kPeriodPs;

  // Integrate the edge rate over the span, leaving out a stop inside it
  auto rate = [&](double t) {
    const uint64_t at = static_cast<uint64_t>(t);
    return 1.0 / ring.period_ps(code, bench.temp.at(at), at);
  };
  auto edges = [&](double from, double to) {
    if (to <= from) return 0.0;
    return (to - from) / 6.0 * (rate(from) + 4.0 * rate((from + to) / 2.0) + rate(to));
  };
  double x = edges(t0, t1);
  double restart = 0.0;
  if (ring.faults.stuck) {
    const double stop = std::max(t0, static_cast<double>(ring.faults.stuck_at_ps));
    const double resume = std::min(t1, static_cast<double>(ring.faults.stuck_until_ps));
    if (stop < resume) {
      x = edges(t0, stop) + edges(resume, t1);
      restart = 1.0;
    }
  }
  int glitches = 0;
  for (uint64_t at : ring.glitches_applied()) {
    if (static_cast<double>(at) >= t0 && static_cast<double>(at) < t1) ++glitches;
  }
  Span span;
  span.lo = std::max(0, static_cast<int>(std::floor(x - kSpanMargin - restart)) + glitches);
  span.hi = static_cast<int>(std::floor(x + kSpanMargin + restart)) + 1 + glitches;
  return span;
}

Span Model::window_span(const CalBench& bench, int line, int code, int64_t index) const {
  return cycles_span(bench, line, code, window_start(index), kWindowCycles);
}

void Model::learn_gap(uint64_t cycle, int line) {
  const int64_t at = static_cast<int64_t>(cycle);
  if (!phase_known_) {
    phase_known_ = true;
    gap_lo_ = at - kGapCycles;
    gap_hi_ = at;
    gaps.score(true);
    return;
  }
  const int64_t frames = static_cast<int64_t>(std::llround(static_cast<double>(at - gap_hi_) / kFrameCycles));
  const int64_t folded = at - frames * kFrameCycles;
  const int64_t lo = std::max(gap_lo_, folded - kGapCycles);
  const int64_t hi = std::min(gap_hi_, folded);
  if (gaps.score(lo <= hi, where(line) + text("SAR trim written %lld cycles into the frame, outside the gap",
                                              (long long)(folded - gap_lo_)))) {
    gap_lo_ = lo;
    gap_hi_ = hi;
  }
}

void Model::hold_retry(int line, uint64_t answer) {
  const int64_t a = static_cast<int64_t>(answer);
  int64_t lo = a + kFrameCycles + 1;
  int64_t hi = a + 2 * kFrameCycles;
  int64_t early_hi = hi;
  int64_t late_lo = lo;
  std::vector<int64_t> seconds;

  // Try every grid the trim writes allow, with a cycle either side, as the
  // window start in the answer's cycle does not count and may fall either way
  if (phase_known_) {
    lo = INT64_MAX;
    hi = INT64_MIN;
    for (int64_t gap = gap_lo_ - 2; gap <= gap_hi_ + 2; ++gap) {
      const int64_t origin = gap + kGapCycles;
      const int64_t behind = a - origin;
      const int64_t frames = behind >= 0 ? behind / kFrameCycles : -((-behind + kFrameCycles - 1) / kFrameCycles);
      const int64_t second = origin + (frames + 2) * kFrameCycles;
      lo = std::min(lo, second);
      hi = std::max(hi, second);
      seconds.push_back(second);
    }

    // An answer near a window start leaves two short spans a frame apart, not the cycles between them
    early_hi = lo;
    late_lo = hi;
    for (int64_t second : seconds) {
      if (second < lo + kFrameCycles / 2) {
        early_hi = std::max(early_hi, second);
      } else {
        late_lo = std::min(late_lo, second);
      }
    }
  }
  held_[line] = true;
  held_answer_[line] = answer;
  held_from_[line] = lo - kHeldSlack;
  held_to_[line] = hi + kHeldSlack;
  held_late_from_[line] = early_hi < late_lo ? late_lo - kHeldSlack : held_from_[line];
  held_early_to_[line] = early_hi + kHeldSlack;
}

void Model::drop_retry(int line, uint64_t now) {
  held_[line] = false;
  retry_due_[line] = 0;
  drop_due_[line] = now + 3;
  lines_[line].fails_before = 0;
  if (line < kPhases) awaiting_answer_[line] = false;
}

void Model::reset_seen(CalBench& bench) {
  reset_cycle_ = bench.cycle();
  phase_known_ = false;
  tracking_ = false;
  frozen_ = false;
  has_partner_ = false;
  started_since_off_ = 0;
  last_reason_.fill(0);
  for (auto& record : lines_) {
    record.busy = false;
    record.fails_before = 0;
    record.passed = false;
    record.last_good = 32;
    record.deltas_since_pass = 0;
    record.expect_give_up_check = -1;
  }
  queued_.fill(0);
  restore_expect_.fill(-1);
  restore_pending_.fill(false);
  placed_.fill(false);
  entered_.fill(false);
  was_in_rotation_.fill(false);
  retry_due_.fill(0);
  give_up_at_.fill(0);
  held_.fill(false);
  drop_due_.fill(0);
  recal_pending_.fill(false);
  launching_.fill(false);
  follow_valid_ = false;
}

void Model::observe(CalBench& bench) {
  const uint64_t now = bench.cycle();
  const Outputs& out = bench.out();
  const Outputs& prev = bench.prev_out();
  const Inputs& sampled = bench.sampled();

  // Check the outputs held in reset
  if (!bench.in.rst_n || !sampled.rst_n) {
    bool idle = out.ring_en == 0;
    for (int line = 0; line < kLines; ++line) idle = idle && out.trim[line] == 32;
    reset_check.score(idle, where(0) + "ring enabled or trim off 32 in reset");
    ready_history_.fill(0);
    idle_history_.fill(0);
    for (auto& pending : unready_detail_) pending.clear();
    empty_history_.fill(0);
    awaiting_answer_.fill(false);
    fail_at_once_.fill(false);
    fail_off_.fill(false);
    recal_pending_.fill(false);
    launching_.fill(false);
    follow_valid_ = false;
    prev_rail_ = sampled.rail_state;
    for (int line = 0; line < kLines; ++line) {
      if (lines_[line].trims.back().second != out.trim[line]) lines_[line].trims.push_back({now, out.trim[line]});
      if (lines_[line].ring_en.back().second != bit(out.ring_en, line)) {
        lines_[line].ring_en.push_back({now, bit(out.ring_en, line)});
      }
    }
    return;
  }

  // Record trims and ring enables
  for (int line = 0; line < kLines; ++line) {
    LineRecord& record = lines_[line];
    if (record.trims.back().second != out.trim[line]) {
      record.trims.push_back({now, out.trim[line]});
      const uint64_t enable = attempt_enable(line, record.start_cycle > 2 ? record.start_cycle - 2 : 0, now);
      if (bit(prev.busy, line) && bit(out.busy, line) && !bit(out.result_valid, line) && enable != 0 &&
          now > enable + kHealthCycles) {
        learn_gap(now, line);
      }
    }
    if (record.ring_en.back().second != bit(out.ring_en, line)) record.ring_en.push_back({now, bit(out.ring_en, line)});
  }

  // Follow the fault manager's answers
  // The rail state in the cycle before the registered result picks the rule.
  const int rail = sampled.rail_state;
  const bool rail_stop = rail_stopped(rail) && rail != prev_rail_;
  const bool leave_off = rail != kRailOff && prev_rail_ == kRailOff;
  const int rail_at_result = prev_rail_;
  prev_rail_ = rail;
  for (int line = 0; line < kLines; ++line) {
    if (bit(out.result_valid, line) && out.cause[line] != 0) {
      fail_at_once_[line] = rail_at_result == kRailCalibrate;
      fail_off_[line] = rail_at_result == kRailOff;
    }
    if (bit(sampled.retry, line)) {
      if (rail_stop || leave_off || rail == kRailLatched || fail_off_[line] != (rail == kRailOff)) {
        drop_retry(line, now);
      } else if (fail_at_once_[line]) {
        retry_due_[line] = now + 2;
      } else {
        hold_retry(line, now);
      }
    }
    if (held_[line] && (rail_stop || leave_off)) drop_retry(line, now);
    if (held_[line] && bit(out.busy, line) && bit(prev.busy, line) && now >= held_answer_[line] + 2) {
      retries.miss(where(line) + text("CAL_STATUS.BUSY high while the retry answered at %lld is held",
                                      (long long)held_answer_[line]));
      held_[line] = false;
    }
    if (held_[line] && static_cast<int64_t>(now) > held_to_[line]) {
      retries.miss(where(line) + text("held retry answered at %lld not started by %lld", (long long)held_answer_[line],
                                      (long long)held_to_[line]));
      held_[line] = false;
    }
    if (bit(sampled.give_up, line) && line < kPhases) awaiting_answer_[line] = false;
    if (bit(sampled.give_up, line)) {
      give_up_at_[line] = now;
      gave_up_cycle_[line] = now;
      if (line == kReplica) {
        frozen_ = true;
        tracking_ = false;
      }
    }
    if (give_up_at_[line] != 0 && now == give_up_at_[line] + 2) {
      retries.score(out.table[line].gave_up && !bit(out.busy, line),
                    where(line) + "give-up not shown in CAL_TABLE, or a new attempt started");
    }
    if (give_up_at_[line] != 0 && now > give_up_at_[line] && now < give_up_at_[line] + 32 &&
        !bit(prev.busy, line) && bit(out.busy, line) && !sampled.cal_start && !bit(sampled.recover, line) &&
        !bit(sampled.recal, line)) {
      retries.miss(where(line) + "attempt started after give-up");
    }
  }

  // Note every reason to start an attempt
  if (sampled.rail_state == kRailOff) {
    started_since_off_ = 0;
    follow_valid_ = false;
  }
  for (int line = 0; line < kLines; ++line) {
    const bool phase_line = line < kPhases;
    const bool at_once = bit(sampled.retry, line) && retry_due_[line] != 0;
    const bool reason = (sampled.cal_start && bit(sampled.cal_mask, line)) || at_once ||
                        (phase_line && (bit(sampled.recal, line) || bit(sampled.recover, line) ||
                                        recal_pending_[line]));
    if (reason) last_reason_[line] = now;

    // A take-out request stands until its line passes or gives up
    if (phase_line) {
      if (bit(sampled.recal, line)) recal_pending_[line] = true;
      if (bit(sampled.add, line) || bit(sampled.give_up, line) ||
          (bit(out.result_valid, line) && out.cause[line] == kCauseNone)) {
        recal_pending_[line] = false;
      }
    }
  }

  // Attempt starts
  for (int line = 0; line < kLines; ++line) {
    LineRecord& record = lines_[line];
    if (!bit(prev.busy, line) && bit(out.busy, line)) {
      const bool wanted_at_startup = line == kReplica || bit(sampled.phase_en, line);
      const bool startup = sampled.rail_state == kRailCalibrate && wanted_at_startup && !bit(started_since_off_, line);
      bool held_start = false;
      if (held_[line]) {
        const int64_t at = static_cast<int64_t>(now);
        const bool in_span = (at >= held_from_[line] && at <= held_early_to_[line]) || at >= held_late_from_[line];
        retries.score(in_span, where(line) + text("held retry answered at %lld started off its window start, the "
                                                  "model allows %lld..%lld or %lld..",
                                                  (long long)held_answer_[line], (long long)held_from_[line],
                                                  (long long)held_early_to_[line], (long long)held_late_from_[line]) +
                                   text("%lld", (long long)held_to_[line]));
        held_[line] = false;
        held_start = true;
      }
      const bool reason =
          startup || held_start || (last_reason_[line] != 0 && now <= last_reason_[line] + kStartSlack);
      starts.score(reason, where(line) + "attempt started with no startup, command, take-out, recovery or retry");
      started_since_off_ |= 1u << line;
      record.busy = true;
      record.start_cycle = now;
      if (line < kPhases) awaiting_answer_[line] = false;
      if (retry_due_[line] != 0) {
        retries.score(now <= retry_due_[line], where(line) + "retry started late");
        retry_due_[line] = 0;
      }
      if (line == kReplica) tracking_ = false;
    }
    if (record.busy && now == record.start_cycle + kAttemptLimitCycles) {
      attempt.miss(where(line) + text("attempt from %lld still running after %lld cycles",
                                      (long long)record.start_cycle, kAttemptLimitCycles));
    }
    if (retry_due_[line] != 0 && now > retry_due_[line]) {
      retries.miss(where(line) + "retry answered but no attempt started");
      retry_due_[line] = 0;
    }
  }

  // Results and aborts
  for (int line = 0; line < kLines; ++line) {
    if (bit(out.result_valid, line)) on_result(bench, line);
    if (bit(out.aborted, line)) {
      attempt.score(lines_[line].busy || drop_due_[line] != 0,
                    where(line) + "abort with no attempt running and no retry dropped");
      Result result;
      result.cycle = now;
      result.line = line;
      result.aborted = true;
      result.start_cycle = lines_[line].start_cycle;
      results_.push_back(result);
      lines_[line].busy = false;
      if (line < kPhases && lines_[line].passed) {
        restore_expect_[line] = lines_[line].last_good + lines_[line].deltas_since_pass;
        restore_pending_[line] = true;
      }
      abort_check_at_[line] = now + 2;
    }
    if (drop_due_[line] != 0 && now == drop_due_[line]) {
      // Leaving OFF drops the retry for the startup attempt, which may start at once
      retries.score((!bit(out.busy, line) || rail == kRailCalibrate) && !out.table[line].gave_up,
                    where(line) + "line busy or GAVE_UP set after the rail dropped its retry");
      drop_due_[line] = 0;
    }
    if (abort_check_at_[line] != 0 && now == abort_check_at_[line]) {
      // A retry dropped at its answer leaves the cause of its failure on the bus
      const bool cause_clear = out.cause[line] == 0 || drop_due_[line] != 0;
      attempt.score(!bit(out.ring_en, line) && !bit(out.busy, line) && cause_clear,
                    where(line) + text("ring still enabled or attempt still running after an abort (ring %lld busy "
                                       "%lld cause %lld)",
                                       bit(out.ring_en, line), bit(out.busy, line), out.cause[line]));
      abort_check_at_[line] = 0;
    }
  }

  check_trims(bench);
  check_ready(bench);

  // CAL_RESULT collects the table's PASSED and GAVE_UP bits
  uint32_t passed = 0;
  uint32_t gave_up = 0;
  for (int line = 0; line < kLines; ++line) {
    passed |= (out.table[line].passed ? 1u : 0u) << line;
    gave_up |= (out.table[line].gave_up ? 1u : 0u) << line;
  }
  if (out.passed != prev.passed || out.failed != prev.failed || out.result_valid != 0) {
    table.score(out.passed == passed && out.failed == gave_up,
                where(0) + text("CAL_RESULT passed 0x%llx failed 0x%llx, table 0x%llx and 0x%llx", out.passed,
                                out.failed, passed, gave_up));
  }

  // Judge the replica's tracking windows
  if (tracking_ && phase_known_ && static_cast<int64_t>(now) >= window_start(track_next_window_ + 1) + 16) {
    judge_tracking_window(bench, track_next_window_);
    ++track_next_window_;
  }
}

void Model::on_result(CalBench& bench, int line) {
  const Outputs& out = bench.out();
  LineRecord& record = lines_[line];
  Result result;
  result.cycle = bench.cycle();
  result.line = line;
  result.cause = out.cause[line];
  result.code = out.table[line].code;
  result.start_cycle = record.start_cycle;
  result.tracking = !bit(bench.prev_out().busy, line);

  if (result.tracking) {
    // Judge the window that raised it
    results_.push_back(result);
    if (line != kReplica || !tracking_ || !phase_known_) {
      attempt.miss(where(line) + "result outside an attempt");
      return;
    }
    table.score(out.table[line].code == track_code_ && out.table[line].cause == result.cause &&
                    out.table[line].retries == 0,
                where(line) + text("tracking failure recorded as code %lld cause %lld retries %lld, tracked code %lld",
                                   out.table[line].code, out.table[line].cause, out.table[line].retries, track_code_));
    judge_tracking_window(bench, track_next_window_);
    ++track_next_window_;
    tracking_ = false;
    record.fails_before = record.fails_before >= 3 ? 0 : record.fails_before + 1;
    return;
  } else {
    judge_attempt(bench, line, record.start_cycle, result);
    result.judged = true;
    record.busy = false;
  }

  // Table and retry count of this attempt
  const TableEntry& entry = out.table[line];
  table.score(entry.retries == std::min(record.fails_before, 3),
              where(line) + text("CAL_TABLE.RETRIES %lld, the model %lld", entry.retries, record.fails_before));
  if (result.cause == kCauseNone) {
    table.score(entry.passed && !entry.gave_up && entry.cause == 0 && entry.code == out.trim[line],
                where(line) + text("pass recorded as passed %lld gave_up %lld cause %lld code %lld, trim %lld",
                                   entry.passed, entry.gave_up, entry.cause, entry.code, out.trim[line]));
    record.fails_before = 0;
    record.passed = true;
    record.last_good = out.trim[line];
    record.deltas_since_pass = 0;
    if (line < kPhases) queued_[line] = 0;
    if (line == kReplica) {
      // A pass after an earlier one since OFF hands the phases the codes
      // they never followed, one delta each
      if (follow_valid_) {
        const int direction = out.trim[line] > follow_code_ ? 1 : -1;
        for (int step = follow_code_; step != out.trim[line]; step += direction) queue_deltas(bench, direction);
      }
      follow_code_ = out.trim[line];
      follow_valid_ = bench.sampled().rail_state != kRailOff;
      tracking_ = true;
      frozen_ = false;
      track_code_ = out.trim[line];
      track_base_ = out.trim[line];
      has_partner_ = false;
      track_next_window_ = window_index(static_cast<int64_t>(bench.cycle())) + 1;
    }
  } else {
    table.score(!entry.passed && entry.cause == result.cause,
                where(line) + text("failure with cause %lld recorded as passed %lld cause %lld", result.cause,
                                   entry.passed, entry.cause));
    record.fails_before = record.fails_before >= 3 ? 0 : record.fails_before + 1;
    record.passed = false;
    if (line < kPhases) awaiting_answer_[line] = true;
    if (line < kPhases) queued_[line] = 0;
    if (line == kReplica) tracking_ = false;
  }
  results_.push_back(result);
}

void Model::judge_attempt(CalBench& bench, int line, uint64_t start, const Result& result) {
  const CalConfig& cfg = bench.sampled().cfg;
  const Ring& ring = bench.ring(line);
  const int64_t r = static_cast<int64_t>(result.cycle);
  std::vector<Outcome> outcomes;
  bool ended = false;

  const uint64_t en = attempt_enable(line, start > 2 ? start - 2 : 0, result.cycle);
  if (en == 0 && !bit(bench.out().ring_en, line) && trim_at(line, start) != 32) {
    attempt.miss(where(line) + "attempt without its ring enabled");
    return;
  }
  const int64_t enable = en != 0 ? static_cast<int64_t>(en) : static_cast<int64_t>(start);
  sar.score(trim_at(line, static_cast<uint64_t>(enable)) == 32,
            where(line) + text("ring enabled at trim %lld", trim_at(line, static_cast<uint64_t>(enable))));

  // Check the restart of a tracking ring. The attempt starts in the cycle
  // before BUSY rises, and R is its third edge at trim 32, else its fourth
  // edge after one cycle with the ring stopped.
  if (line == kReplica && start > 0 && ring_at(line, start)) {
    const bool at_32 = trim_at(line, start - 1) == 32;
    const uint64_t edge = start + (at_32 ? 2 : 3);
    bool good = ring_at(line, edge) && trim_at(line, edge - 1) == 32 && result.cycle > edge;
    for (uint64_t cycle = start; cycle < edge; ++cycle) good = good && ring_at(line, cycle) == (at_32 || cycle + 1 < edge);
    sar.score(good, where(line) + text("attempt from %lld on the tracking ring at trim %lld: ring %lld%lld%lld",
                                       (long long)start, trim_at(line, start - 1), ring_at(line, start + 1),
                                       ring_at(line, start + 2), ring_at(line, start + 3)) +
                        text("%lld in the cycles from %lld, trim %lld", ring_at(line, start + 4), (long long)start + 1,
                             trim_at(line, edge - 1)));
  }

  // Add an outcome, ending the list at a certain failure
  auto add = [&](int cause, int64_t from, int64_t to, int code, bool certain, bool early = false) {
    if (ended) return;
    outcomes.push_back({cause, from, to, code, early});
    if (certain) ended = true;
  };

  // Stopped ring at any time in the attempt
  if (ring.faults.stuck && ring.faults.stuck_until_ps > static_cast<uint64_t>(enable) * kPeriodPs) {
    const int64_t stuck = std::max<int64_t>(enable, static_cast<int64_t>(ring.faults.stuck_at_ps / kPeriodPs));
    const int64_t freed = ring.faults.stuck_until_ps == kNeverPs
                              ? INT64_MAX
                              : static_cast<int64_t>(ring.faults.stuck_until_ps / kPeriodPs);
    const int64_t latest = std::max(stuck, enable + kHealthSettle) + cfg.stall_limit + kStallSlackAfter;
    if (stuck <= r && freed - stuck >= cfg.stall_limit - kStallSlackBefore) {
      add(kCauseStopped, stuck + cfg.stall_limit - kStallSlackBefore, latest, -1, freed >= latest);
    }
  }

  // Health check
  const int64_t health_end = enable + kHealthCycles;
  if (ring.faults.fast && static_cast<int64_t>(ring.faults.fast_at_ps / kPeriodPs) <= r &&
      ring.faults.fast_period_ps < kStepOverTwoPs) {
    const int64_t fast = std::max<int64_t>(enable, static_cast<int64_t>(ring.faults.fast_at_ps / kPeriodPs));
    add(kCauseRunaway, fast, fast + 40, 32, true, true);
  }
  const Span early = cycles_span(bench, line, 32, enable + kHealthFirst - kHealthBlur, kHealthCycles);
  const Span late = cycles_span(bench, line, 32, enable + kHealthFirst + kHealthBlur, kHealthCycles);
  const Span health{std::min(early.lo, late.lo), std::max(early.hi, late.hi)};
  const int health_min = cfg.min_count / 16;
  const int health_max = cfg.max_count / 16;
  if (health.hi > health_max) {
    add(kCauseRunaway, health_end - 8, health_end + kHealthSettle + 32, 32, health.lo > health_max, true);
  }
  if (health.lo < health_min) {
    add(kCauseStopped, enable, health_end + kHealthSettle + 32, 32, health.hi < health_min, true);
  }

  // SAR windows, placed by the first trial write
  uint64_t first_write = 0;
  for (const auto& change : lines_[line].trims) {
    if (change.first > static_cast<uint64_t>(enable + kHealthCycles) && change.first < result.cycle) {
      first_write = change.first;
      break;
    }
  }
  if (!ended && phase_known_) {
    int64_t first_window = 0;
    if (first_write != 0) {
      first_window = window_index(static_cast<int64_t>(first_write) + kGapCycles) - 1;
    } else {
      first_window = window_index(health_end) + 1;
    }
    sar.score(window_start(first_window) >= health_end - 8 &&
                  window_start(first_window) - kFrameCycles < health_end + kHealthSettle + 16,
              where(line) + text("first SAR window starts %lld cycles after the health check",
                                 (long long)(window_start(first_window) - health_end)));

    // Six trials, MSB first from 32
    int trial = 32;
    int k = -1;
    std::vector<int> k_choices;
    for (int step = 0; step < 6 && !ended; ++step) {
      const int64_t index = first_window + step;
      if (window_end(index) > r + 8) break;
      const int bit_index = 5 - step;
      const int seen = trim_at(line, static_cast<uint64_t>(window_start(index) + kWindowCycles / 2));
      sar.score(seen == trial, where(line) + text("trial %lld at code %lld, the model expects %lld", step + 1, seen,
                                                  trial));
      const Span span = window_span(bench, line, trial, index);
      if (span.hi > cfg.max_count) {
        add(kCauseRunaway, window_end(index), window_end(index) + kResultSlack, trial, span.lo > cfg.max_count,
            true);
      }
      if (span.lo < cfg.min_count) {
        add(kCauseStopped, window_start(index), window_end(index) + kResultSlack, trial, span.hi < cfg.min_count,
            true);
      }
      if (ended) break;
      if (step < 5) {
        const int next = trim_at(line, static_cast<uint64_t>(window_start(index + 1) + kWindowCycles / 2));
        const bool kept = (next >> bit_index) & 1;
        if (window_end(index + 1) <= r + 8) {
          sar.score(kept ? span.can_reach(cfg.target) : span.can_miss(cfg.target),
                    where(line) + text("trial %lld code %lld with counts %lld..%lld", step + 1, trial, span.lo,
                                       span.hi) +
                        (kept ? " kept its bit" : " dropped its bit"));
        }
        trial = (kept ? trial : trial & ~(1 << bit_index)) | (1 << (bit_index - 1));
      } else {
        if (span.can_reach(cfg.target)) k_choices.push_back(trial);
        if (span.can_miss(cfg.target)) k_choices.push_back(trial & ~1);
        for (int choice : k_choices) {
          if (choice == 0 || choice == 63) {
            add(kCauseRail, window_end(index), window_end(index) + kResultSlack, choice, k_choices.size() == 1,
                true);
          }
        }
      }
    }

    // Verify k, k again and k + 1
    const int64_t verify = first_window + 6;
    if (!ended && window_end(verify + 2) <= r + 8) {
      k = trim_at(line, static_cast<uint64_t>(window_start(verify) + kWindowCycles / 2));
      const int k_again = trim_at(line, static_cast<uint64_t>(window_start(verify + 1) + kWindowCycles / 2));
      const int k_next = trim_at(line, static_cast<uint64_t>(window_start(verify + 2) + kWindowCycles / 2));
      const bool legal = std::find(k_choices.begin(), k_choices.end(), k) != k_choices.end() && k != 0 && k != 63;
      sar.score(legal && k_again == k && k_next == k + 1,
                where(line) + text("verify codes %lld %lld %lld after trial code %lld", k, k_again, k_next, trial));
      const Span first = window_span(bench, line, k, verify);
      const Span second = window_span(bench, line, k, verify + 1);
      const Span above = window_span(bench, line, k + 1, verify + 2);
      const int64_t from = window_end(verify + 2);
      std::set<std::pair<int, int>> seen;
      for (int a = first.lo; a <= first.hi; ++a) {
        for (int b = second.lo; b <= second.hi; ++b) {
          if (std::abs(a - b) > cfg.glitch_tol) {
            if (seen.insert({kCauseGlitch, -1}).second) {
              add(kCauseGlitch, window_end(verify + 1), from + kResultSlack, k, false);
            }
            continue;
          }
          for (int count_k : {a, b}) {
            for (int count_k1 = above.lo; count_k1 <= above.hi; ++count_k1) {
              const int dist_k = std::abs(count_k - cfg.target);
              const int dist_k1 = std::abs(count_k1 - cfg.target);
              const bool bracket = count_k >= cfg.target - 1 && count_k1 <= cfg.target;
              const int code = dist_k <= dist_k1 ? k : k + 1;
              if (!bracket || std::min(dist_k, dist_k1) > cfg.bracket_limit) {
                if (seen.insert({kCauseBracket, -1}).second) add(kCauseBracket, from, from + kResultSlack, k, false);
              } else if (seen.insert({kCauseNone, code}).second) {
                add(kCauseNone, from, from + kResultSlack, code, false);
              }
            }
          }
        }
      }
    }
  } else if (!ended && !phase_known_) {
    attempt.note(where(line) + "window placement unknown, SAR not judged");
  }

  // Match the design's result against the legal ends
  const TableEntry& entry = bench.out().table[line];
  bool matched = false;
  for (const Outcome& outcome : outcomes) {
    if (outcome.cause != result.cause || r < outcome.from || r > outcome.to) continue;
    if (outcome.code >= 0 && outcome.code != entry.code) continue;
    if (outcome.early && (entry.count_k != 0 || entry.count_k1 != 0)) continue;
    matched = true;
  }
  std::ostringstream legal;
  for (const Outcome& outcome : outcomes) {
    legal << " cause " << outcome.cause << " in " << outcome.from << ".." << outcome.to;
    if (outcome.code >= 0) legal << " code " << outcome.code;
    if (outcome.early) legal << " no counts";
    legal << ";";
  }
  attempt.score(matched, where(line) + text("attempt from %lld ended with cause %lld code %lld counts %lld/%lld; legal:",
                                            (long long)start, result.cause, entry.code, entry.count_k,
                                            entry.count_k1) +
                             legal.str());

  // A pass must follow from its own counts
  if (result.cause == kCauseNone && phase_known_ && first_write != 0) {
    const int64_t first_window = window_index(static_cast<int64_t>(first_write) + kGapCycles) - 1;
    const int64_t verify = first_window + 6;
    const int k = trim_at(line, static_cast<uint64_t>(window_start(verify) + kWindowCycles / 2));
    const Span first = window_span(bench, line, k, verify);
    const Span second = window_span(bench, line, k, verify + 1);
    const Span above = window_span(bench, line, k + 1, verify + 2);
    const bool in_span = ((entry.count_k >= first.lo && entry.count_k <= first.hi) ||
                          (entry.count_k >= second.lo && entry.count_k <= second.hi)) &&
                         entry.count_k1 >= above.lo && entry.count_k1 <= above.hi;
    const int dist_k = std::abs(entry.count_k - cfg.target);
    const int dist_k1 = std::abs(entry.count_k1 - cfg.target);
    const int code = dist_k <= dist_k1 ? k : k + 1;
    const bool rule = entry.count_k >= cfg.target - 1 && entry.count_k1 <= cfg.target &&
                      std::min(dist_k, dist_k1) <= cfg.bracket_limit && code == entry.code;
    table.score(in_span && rule,
                where(line) + text("CAL_COUNT %lld/%lld for k %lld code %lld; the model reads %lld", entry.count_k,
                                   entry.count_k1, k, entry.code, first.lo) +
                    text("..%lld and %lld..%lld", first.hi, above.lo, above.hi));
  }
}

void Model::judge_tracking_window(CalBench& bench, int64_t index) {
  const CalConfig& cfg = bench.sampled().cfg;
  const int seen_code = trim_at(kReplica, static_cast<uint64_t>(window_start(index) + kWindowCycles / 2));
  tracking_check.score(seen_code == track_code_,
                       where(kReplica) + text("tracking window at code %lld, the model expects %lld", seen_code,
                                              track_code_));
  const Span span = window_span(bench, kReplica, track_code_, index);

  // What the design did after the window
  const int64_t from = window_end(index) - 2;
  const int64_t to = window_start(index + 1) + 16;
  int cause = 0;
  for (const Result& result : results_) {
    if (result.line == kReplica && result.tracking && static_cast<int64_t>(result.cycle) > from &&
        static_cast<int64_t>(result.cycle) <= to) {
      cause = result.cause;
    }
  }
  int direction = 0;
  for (const auto& move : replica_moves_) {
    if (static_cast<int64_t>(move.first) > from && static_cast<int64_t>(move.first) <= to) direction += move.second;
  }

  // What the rules allow
  bool glitch_possible = false;
  bool glitch_certain = false;
  bool up_possible = false;
  bool up_certain = false;
  bool down_possible = false;
  bool down_certain = false;
  const int high = cfg.target + cfg.track_threshold;
  const int low = cfg.target - cfg.track_threshold;
  if (has_partner_) {
    const int spread_max = std::max(span.hi - partner_.lo, partner_.hi - span.lo);
    const int spread_min = std::max(0, std::max(span.lo - partner_.hi, partner_.lo - span.hi));
    glitch_possible = spread_max > cfg.glitch_tol;
    glitch_certain = spread_min > cfg.glitch_tol;
    const bool agree = !glitch_certain;
    up_possible = agree && span.hi > high && partner_.hi > high;
    up_certain = !glitch_possible && span.lo > high && partner_.lo > high;
    down_possible = agree && span.lo < low && partner_.lo < low;
    down_certain = !glitch_possible && span.hi < low && partner_.hi < low;
  }
  if (partner_loose_) {
    up_certain = false;
    down_certain = false;
  }
  auto past_bound = [&](int code) { return std::abs(code - track_base_) > cfg.drift_bound || code <= 0 || code >= 63; };

  const std::string detail = where(kReplica) + text("window %lld code %lld counts %lld..%lld", (long long)index,
                                                    track_code_, span.lo, span.hi) +
                             (has_partner_ ? text(" partner %lld..%lld", partner_.lo, partner_.hi) : " no partner");
  if (cause == kCauseGlitch) {
    ++glitch_tracking_seen_;
    tracking_check.score(glitch_possible && direction == 0, detail + text(": measurement glitch raised, step %lld",
                                                                          direction));
    tracking_ = false;
  } else if (cause == kCauseDrift) {
    const bool possible = (up_possible && past_bound(track_code_ + 1)) ||
                          (down_possible && past_bound(track_code_ - 1)) || past_bound(track_code_);
    tracking_check.score(possible, detail + ": replica drift raised");
    tracking_ = false;
  } else if (cause != 0) {
    tracking_check.miss(detail + text(": cause %lld raised while tracking", cause));
    tracking_ = false;
  } else if (direction != 0) {
    const bool legal = (direction == 1 && up_possible) || (direction == -1 && down_possible);
    tracking_check.score(legal && !past_bound(track_code_ + direction),
                         detail + text(": code stepped by %lld", direction));
    track_code_ += direction;
    has_partner_ = false;
    partner_loose_ = false;
  } else {
    tracking_check.score(!glitch_certain && !up_certain && !down_certain, detail + ": nothing done");
    partner_ = span;
    has_partner_ = true;
    partner_loose_ = false;
  }
}

void Model::queue_deltas(CalBench& bench, int direction) {
  const Inputs& sampled = bench.sampled();
  for (int phase = 0; phase < kPhases; ++phase) {
    if (lines_[phase].passed && bit(sampled.fine_mode, phase)) {
      queued_[phase] += direction;
      lines_[phase].deltas_since_pass += direction;
    }
  }
}

void Model::check_trims(CalBench& bench) {
  const Outputs& out = bench.out();
  const Outputs& prev = bench.prev_out();
  const Inputs& sampled = bench.sampled();
  for (int phase = 0; phase < kPhases; ++phase) {
    const int change = out.trim[phase] - prev.trim[phase];
    const bool fine = bit(sampled.fine_mode, phase);
    const bool start = bit(sampled.start, phase);
    const bool busy = bit(sampled.busy, phase);
    const bool done = bit(sampled.done, phase);
    const bool in_pulse = start || (busy && !done);
    const bool in_rotation = bit(sampled.active, phase);

    // Only a pulse started in fine mode launches the line, and only until the stage disable cuts it
    const bool launching = (start && fine) || (busy && launching_[phase]);
    if (start || !busy || !sampled.stages_enable) launching_[phase] = start && fine && sampled.stages_enable;

    // Follow the phase into rotation and to its first start there
    if (!in_rotation) {
      placed_[phase] = false;
      entered_[phase] = false;
    } else if (!was_in_rotation_[phase]) {
      entered_[phase] = true;
    }
    was_in_rotation_[phase] = in_rotation;

    // Fine-mode invariant from the first start in rotation, every cycle
    if (fine && in_rotation && placed_[phase]) {
      fine_trim.score(std::abs(change) <= 1 && (change == 0 || !in_pulse),
                      where(phase) + text("fine-mode trim %lld -> %lld (start %lld busy %lld done %lld)",
                                          prev.trim[phase], out.trim[phase], start, busy, done));
    }
    if (start) {
      if (restore_expect_[phase] >= 0) {
        deltas.score(prev.trim[phase] == restore_expect_[phase],
                     where(phase) + text("first start after an abort at trim %lld, the model expects %lld",
                                         prev.trim[phase], restore_expect_[phase]));
        restore_expect_[phase] = -1;
        restore_pending_[phase] = false;
      }
      placed_[phase] = in_rotation;
      entered_[phase] = false;
    }
    if (change == 0) continue;

    // An attempt may write its code in the cycle of its abort, ahead of the restore
    const bool calibrating = bit(prev.busy, phase) || bit(out.busy, phase) || bit(out.result_valid, phase);

    // Restore after an abort: one write, the rest as queued deltas
    if (restore_pending_[phase] && !calibrating) {
      restore_pending_[phase] = false;
      queued_[phase] = restore_expect_[phase] - out.trim[phase];
      deltas.score(!in_pulse, where(phase) + "trim restored during a pulse after an abort");
      continue;
    }

    if (calibrating) {
      sar_trim.score(!launching && (!in_rotation || !fine),
                     where(phase) + text("SAR write %lld -> %lld with rotation %lld fine %lld busy %lld",
                                         prev.trim[phase], out.trim[phase], in_rotation, fine, busy) +
                         text(" start %lld launching %lld", start, launching));
      continue;
    }

    // A tracking delta: one LSB, queued, in its slot
    const bool slot = !busy && !start && (done || !in_rotation || entered_[phase]);
    const bool queued = queued_[phase] != 0 && ((queued_[phase] > 0) == (change > 0));
    deltas.score(std::abs(change) == 1 && queued && slot,
                 where(phase) + text("trim %lld -> %lld with %lld queued, done %lld start %lld", prev.trim[phase],
                                     out.trim[phase], queued_[phase], done, start) +
                     text(" rotation %lld busy %lld", in_rotation, busy));
    queued_[phase] -= change;
  }

  // The replica moves only while tracking or calibrating
  const int replica_change = out.trim[kReplica] - prev.trim[kReplica];
  if (replica_change != 0 && !bit(prev.busy, kReplica) && !bit(out.busy, kReplica) &&
      !bit(out.result_valid, kReplica)) {
    replica_moves_.push_back({bench.cycle(), replica_change});
    steps_.push_back({bench.cycle(), replica_change, out.trim[kReplica]});
    if (tracking_ && !frozen_) queue_deltas(bench, replica_change);
    follow_code_ += replica_change;
    tracking_check.score(tracking_ && !frozen_ && std::abs(replica_change) == 1,
                         where(kReplica) + text("replica trim %lld -> %lld outside tracking", prev.trim[kReplica],
                                                out.trim[kReplica]));
  }
}

void Model::check_ready(CalBench& bench) {
  const Outputs& out = bench.out();
  const Outputs& prev = bench.prev_out();
  const Inputs& sampled = bench.sampled();
  for (int phase = 0; phase < kPhases; ++phase) {
    const bool calibrating = bit(out.busy, phase) || bit(prev.busy, phase);
    empty_history_[phase] = (empty_history_[phase] << 1) | (queued_[phase] == 0 ? 1u : 0u);
    const bool ready_now = !bit(out.ring_en, phase) && !bit(sampled.eop_level, phase) && queued_[phase] == 0;

    // A delta reaches the design's queue a cycle or two after the replica steps
    const bool ready_lagged =
        !bit(out.ring_en, phase) && !bit(sampled.eop_level, phase) && (empty_history_[phase] & 0x7u) != 0;
    ready_history_[phase] = (ready_history_[phase] << 1) | (ready_lagged ? 1u : 0u);
    idle_history_[phase] = (idle_history_[phase] << 1) | (ready_now && !calibrating ? 1u : 0u);
    const bool seen = bit(out.ready, phase);
    const std::string detail = where(phase) + text("ready %lld, ring %lld eop %lld queued %lld calibrating %lld", seen,
                                                   bit(out.ring_en, phase), bit(sampled.eop_level, phase),
                                                   queued_[phase], calibrating);

    // Never ready without the condition, allowing two cycles to register it,
    // and never while an attempt holds the line
    if (seen) ready_check.score((ready_history_[phase] & 0x7u) != 0 && !bit(out.busy, phase), detail);

    // Ready once an idle line has met the condition for 32 cycles, unless a retry is awaited or
    // an attempt is launched in that cycle, which shows as busy one cycle later
    if (!unready_detail_[phase].empty() && !bit(out.busy, phase)) ready_check.miss(unready_detail_[phase]);
    unready_detail_[phase].clear();
    if (!seen && idle_history_[phase] == 0xFFFFFFFFu && !awaiting_answer_[phase]) unready_detail_[phase] = detail;
  }
}

void Model::finish(CalBench& bench) {
  for (int phase = 0; phase < kPhases; ++phase) {
    if (!lines_[phase].passed || bit(bench.out().busy, phase)) continue;
    deltas.score(queued_[phase] == 0 &&
                     bench.out().trim[phase] == lines_[phase].last_good + lines_[phase].deltas_since_pass,
                 where(phase) + text("trim %lld, last pass %lld plus deltas %lld, %lld still queued",
                                     bench.out().trim[phase], lines_[phase].last_good,
                                     lines_[phase].deltas_since_pass, queued_[phase]));
  }
}

}  // namespace mrt::tb
