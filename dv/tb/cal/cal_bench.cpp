// Calibration testbench clock, rings and neighbour units

#include "cal_bench.h"

#include <algorithm>
#include <cmath>

#include "Vmrt_cal_tb.h"
#include "cal_model.h"
#include "verilated.h"

namespace mrt::tb {

namespace {

constexpr uint32_t kLineMask = (1u << kLines) - 1u;
constexpr double kGlitchWidthPs = 40.0;
constexpr double kGlitchRoomPs = 100.0;
constexpr double kWindowPs = kWindowCycles * static_cast<double>(kPeriodPs);

uint64_t round_ps(double value) { return static_cast<uint64_t>(std::llround(value)); }

template <typename Wide>
uint32_t wide_bits(const Wide& words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int at = lsb + bit;
    value |= static_cast<uint64_t>((words[at / 32] >> (at % 32)) & 1u) << bit;
  }
  return static_cast<uint32_t>(value);
}

uint32_t field(uint64_t word, int lsb, int width) {
  return static_cast<uint32_t>((word >> lsb) & ((1ull << width) - 1ull));
}

}  // namespace

double TempRamp::at(uint64_t now_ps) const {
  if (now_ps <= points.front().first) return points.front().second;
  for (size_t index = 1; index < points.size(); ++index) {
    const auto& [t1, c1] = points[index];
    if (now_ps >= t1) continue;
    const auto& [t0, c0] = points[index - 1];
    const double share = static_cast<double>(now_ps - t0) / static_cast<double>(t1 - t0);
    return c0 + (c1 - c0) * share;
  }
  return points.back().second;
}

double Ring::period_ps(int trim, double temp_c, uint64_t now_ps) const {
  if (faults.fast && now_ps >= faults.fast_at_ps) return faults.fast_period_ps;
  return 2.0 * line_->pass_ps(trim, temp_c) * scale;
}

void Ring::set_enable(bool enable, uint64_t now_ps, int trim, double temp_c) {
  enable_ = enable;
  if (!enable) {
    if (running_ && !level_) running_ = false;
    return;
  }
  if (running_) return;

  // Start low with a free phase against the core clock
  running_ = true;
  level_ = false;
  std::uniform_real_distribution<double> share(0.1, 1.0);
  next_toggle_ = static_cast<double>(now_ps) + share(random_) * period_ps(trim, temp_c, now_ps) / 2.0;
}

uint64_t Ring::next_toggle_ps() const {
  if (!running_) return kNeverPs;
  return round_ps(next_toggle_);
}

uint64_t Ring::next_event_ps() const {
  uint64_t next = next_toggle_ps();
  next = std::min(next, glitch_restore_ps_);
  if (glitch_next_ < glitch_plan_.size()) next = std::min(next, glitch_plan_[glitch_next_]);
  if (faults.stuck && faults.stuck_at_ps > last_fire_ps_) next = std::min(next, faults.stuck_at_ps);
  if (faults.stuck && faults.stuck_until_ps > last_fire_ps_) next = std::min(next, faults.stuck_until_ps);
  return next;
}

void Ring::fire(uint64_t now_ps, int trim, double temp_c) {
  last_fire_ps_ = now_ps;

  // End a glitch pulse
  if (glitch_restore_ps_ <= now_ps) {
    level_ = !level_;
    if (level_) ++rising_edges_;
    glitch_restore_ps_ = kNeverPs;
  }

  // Toggle the ring, stopping low once disabled
  if (running_ && next_toggle_ps() <= now_ps) {
    if (!enable_ && !level_) {
      running_ = false;
    } else {
      level_ = !level_;
      if (level_ && !stuck_at(now_ps)) ++rising_edges_;
      if (!enable_ && !level_) {
        running_ = false;
      } else {
        next_toggle_ += period_ps(trim, temp_c, now_ps) / 2.0;
        if (next_toggle_ < static_cast<double>(now_ps) + 1.0) next_toggle_ = static_cast<double>(now_ps) + 1.0;
      }
    }
  }

  // Insert planned glitches on a running ring that has room for them
  while (glitch_next_ < glitch_plan_.size() && glitch_plan_[glitch_next_] <= now_ps) {
    ++glitch_next_;
    const bool room = static_cast<double>(next_toggle_ps()) > static_cast<double>(now_ps) + kGlitchRoomPs;
    if (!running_ || !enable_ || stuck_at(now_ps) || !room || glitch_restore_ps_ != kNeverPs) continue;
    level_ = !level_;
    if (level_) ++rising_edges_;
    glitch_restore_ps_ = now_ps + round_ps(kGlitchWidthPs);
    glitch_applied_.push_back(now_ps);
  }
}

void Ring::add_glitch(uint64_t at_ps) {
  auto from = glitch_plan_.begin() + static_cast<std::ptrdiff_t>(glitch_next_);
  glitch_plan_.insert(std::upper_bound(from, glitch_plan_.end(), at_ps), at_ps);
}

bool Ring::level(uint64_t now_ps) const {
  if (stuck_at(now_ps)) return faults.stuck_high;
  return running_ && level_;
}

CalBench::CalBench(VerilatedContext* context, uint64_t seed, const sim::DelayLineParams& params)
    : context_(context), seed_(seed), random_(seed * 0x9E3779B97F4A7C15ULL + 7) {
  top_ = std::make_unique<Vmrt_cal_tb>(context_, "mrt_cal_tb");
  for (int index = 0; index < kLines; ++index) {
    lines_[index] = std::make_unique<sim::DelayLine>(index, seed, params);
    rings_[index] = std::make_unique<Ring>(lines_[index].get(), seed * 131 + static_cast<uint64_t>(index));
  }
  answer_at_.fill(-1);
  apply_inputs();
  top_->clk_i = 0;
  top_->eval();
  read_outputs();
  prev_out_ = out_;
}

CalBench::~CalBench() { top_->final(); }

void CalBench::place_code(int line, int code, double count) {
  const double pass = lines_[line]->pass_ps(code, temp.at(now_ps_));
  rings_[line]->scale = 1.024e7 / (count * 2.0 * pass);
}

void CalBench::apply_inputs() {
  Vmrt_cal_tb& top = *top_;
  top.rst_ni = in.rst_n;
  top.target_count_i = in.cfg.target;
  top.min_count_i = in.cfg.min_count;
  top.max_count_i = in.cfg.max_count;
  top.stall_limit_i = in.cfg.stall_limit;
  top.glitch_tol_i = in.cfg.glitch_tol;
  top.track_threshold_i = in.cfg.track_threshold;
  top.drift_bound_i = in.cfg.drift_bound;
  top.bracket_limit_i = in.cfg.bracket_limit;
  top.cal_start_i = in.cal_start;
  top.cal_mask_i = in.cal_mask & kLineMask;
  top.phase_en_i = in.phase_en;
  top.start_i = in.start;
  top.active_i = in.active;
  top.shed_i = in.shed;
  top.add_i = in.add;
  top.recal_i = in.recal;
  uint32_t takeout = 0;
  for (int phase = 0; phase < kPhases; ++phase) takeout |= static_cast<uint32_t>(in.takeout[phase] & 3) << (2 * phase);
  top.takeout_i = takeout;
  uint32_t active_count = 0;
  for (int phase = 0; phase < kPhases; ++phase) active_count += (in.active >> phase) & 1u;
  top.active_count_i = active_count;
  top.busy_i = in.busy;
  top.done_i = in.done;
  top.eop_level_i = in.eop_level;
  top.rail_state_i = in.rail_state;
  top.fine_mode_i = in.fine_mode;
  top.stages_enable_i = in.stages_enable;
  top.recover_i = in.recover;
  top.retry_i = in.retry & kLineMask;
  top.give_up_i = in.give_up & kLineMask;
  top.track_freeze_i = in.track_freeze;

  // Keep what the next edge samples, since a case may change in before that edge
  applied_ = in;
}

void CalBench::read_outputs() {
  const Vmrt_cal_tb& top = *top_;
  const uint64_t trims = top.dl_trim_o;
  const uint64_t causes = top.result_cause_o;
  const uint64_t codes = top.table_code_o;
  const uint64_t table_causes = top.table_cause_o;
  const uint64_t retries = top.table_retries_o;
  for (int line = 0; line < kLines; ++line) {
    out_.trim[line] = static_cast<int>(field(trims, 6 * line, 6));
    out_.cause[line] = static_cast<int>(field(causes, 4 * line, 4));
    TableEntry& entry = out_.table[line];
    entry.code = static_cast<int>(field(codes, 6 * line, 6));
    entry.count_k = static_cast<int>(wide_bits(top.table_count_k_o, 13 * line, 13));
    entry.count_k1 = static_cast<int>(wide_bits(top.table_count_k1_o, 13 * line, 13));
    entry.cause = static_cast<int>(field(table_causes, 4 * line, 4));
    entry.retries = static_cast<int>(field(retries, 2 * line, 2));
    entry.passed = (top.table_passed_o >> line) & 1u;
    entry.gave_up = (top.table_gave_up_o >> line) & 1u;
  }
  out_.ring_en = top.dl_ring_en_o;
  out_.result_valid = top.result_valid_o;
  out_.aborted = top.aborted_o;
  out_.replica_step = top.replica_step_o;
  out_.ready = top.ready_o;
  out_.calibrating = top.calibrating_o;
  out_.busy = top.busy_o;
  out_.waiting = top.waiting_o;
  out_.passed = top.passed_o;
  out_.failed = top.failed_o;
  out_.skipped = top.skipped_o;
  out_.all_done = top.all_done_o;
}

void CalBench::advance_to(uint64_t time_ps) {
  while (true) {
    uint64_t next = kNeverPs;
    for (const auto& ring : rings_) next = std::min(next, ring->next_event_ps());
    if (next > time_ps) break;
    now_ps_ = std::max(now_ps_, next);
    const double temp_c = temp.at(now_ps_);
    uint32_t levels = 0;
    for (int line = 0; line < kLines; ++line) {
      if (rings_[line]->next_event_ps() <= now_ps_) rings_[line]->fire(now_ps_, out_.trim[line], temp_c);
      if (rings_[line]->level(now_ps_)) levels |= 1u << line;
    }
    if (levels != ring_levels_) {
      ring_levels_ = levels;
      top_->dl_ring_clk_i = levels;
      context_->time(now_ps_);
      top_->eval();
    }
  }
  now_ps_ = time_ps;
}

void CalBench::posedge() {
  prev_out_ = out_;
  sampled_ = applied_;
  advance_to((cycle_ + 1) * kPeriodPs);
  top_->clk_i = 1;
  context_->time(now_ps_);
  top_->eval();
  ++cycle_;
  read_outputs();

  // Follow the ring enables
  const double temp_c = temp.at(now_ps_);
  for (int line = 0; line < kLines; ++line) {
    const bool enable = (out_.ring_en >> line) & 1u;
    rings_[line]->set_enable(enable, now_ps_, out_.trim[line], temp_c);
  }
  ring_sync_[1] = ring_sync_[0];
  ring_sync_[0] = ring_levels_;
}

bool CalBench::running_rail() const {
  return (in.rail_state == kRailSoftstart || in.rail_state == kRailRegulate) && in.stages_enable;
}

void CalBench::rail(int state) {
  in.rail_state = state;
  in.stages_enable = state == kRailSoftstart || state == kRailRegulate;
}

void CalBench::cal_ctrl(uint32_t mask) {
  strobe_cal_start = true;
  strobe_cal_mask = mask;
}

void CalBench::fallback(int phase) {
  in.fine_mode &= ~(1u << phase);
  fine_pending_[phase] = false;
  next_recover_ |= 1u << phase;
}

// Move the take-out state by the first row whose condition held last cycle
void CalBench::plan_takeout(int phase) {
  const uint32_t bit = 1u << phase;
  PhasePlay& play = play_[phase];
  const Inputs& last = sampled_;
  const bool running = (last.rail_state == kRailSoftstart || last.rail_state == kRailRegulate) && last.stages_enable;
  const bool wanted = (last.phase_en & bit) && !play.marked;
  const bool busy = (last.busy | last.start) & bit;
  const bool done = last.done & bit;
  const bool fine = last.fine_mode & bit;
  const bool ready = prev_out_.ready_settled & bit;
  const bool calibrating = prev_out_.calibrating & bit;
  if (play.takeout == kTakeoutRecal && calibrating) play.calibrated_in_recal = true;

  switch (play.takeout) {
    case kTakeoutIn:
      if (wanted) break;
      if (!running) {
        play.takeout = kTakeoutOut;
      } else if (busy) {
        play.takeout = kTakeoutDrain;
      } else {
        play.takeout = kTakeoutRecal;
        play.calibrated_in_recal = false;
        in.shed |= bit;
        in.recal |= bit;
      }
      break;
    case kTakeoutDrain:
      if (wanted) {
        play.takeout = kTakeoutIn;
      } else if (!running) {
        play.takeout = kTakeoutOut;
      } else if (done) {
        play.takeout = kTakeoutRecal;
        play.calibrated_in_recal = false;
        in.shed |= bit;
        in.recal |= bit;
      }
      break;
    default:
      if (wanted && (!fine || ready)) {
        if (!play.returning) in.add |= bit;
        play.returning = false;
        play.takeout = kTakeoutIn;
      } else if (play.takeout == kTakeoutRecal && !calibrating && play.calibrated_in_recal) {
        play.takeout = kTakeoutOut;
      }
      if (play.takeout != kTakeoutIn) {
        if (wanted && !play.returning) {
          in.add |= bit;
          play.returning = true;
        } else if (!wanted) {
          play.returning = false;
        }
      }
      break;
  }
}

void CalBench::plan_cycle() {
  const uint64_t now = cycle_;

  // Clear last cycle's strobes
  in.start = 0;
  in.done = 0;
  in.shed = 0;
  in.add = 0;
  in.recal = 0;
  in.retry = 0;
  in.give_up = 0;
  in.recover = next_recover_;
  next_recover_ = 0;
  in.cal_start = strobe_cal_start;
  if (strobe_cal_start) in.cal_mask = strobe_cal_mask;
  strobe_cal_start = false;

  // Fault manager: answer every result, keep the timing mode
  std::uniform_int_distribution<int> answer(answer_min_cycles, answer_max_cycles);
  for (int line = 0; line < kLines; ++line) {
    const uint32_t bit = 1u << line;
    if (out_.result_valid & bit) {
      if (out_.cause[line] != 0) {
        ++fails_in_row_[line];
        answer_give_up_[line] = fails_in_row_[line] > 3;
        if (answer_give_up_[line]) fails_in_row_[line] = 0;
        answer_at_[line] = answer_faults ? static_cast<int64_t>(now) + answer(random_) - 1 : -1;
        if (line < kPhases) {
          in.fine_mode &= ~bit;
          fine_pending_[line] = false;
        }
        if (line == kReplica && answer_give_up_[line]) in.track_freeze = true;
      } else {
        fails_in_row_[line] = 0;
        if (line < kPhases) fine_pending_[line] = true;
        if (line == kReplica) in.track_freeze = false;
      }
    }
    if (answer_at_[line] >= 0 && static_cast<uint64_t>(answer_at_[line]) == now) {
      (answer_give_up_[line] ? in.give_up : in.retry) |= bit;
      if (!answer_give_up_[line] && in.rail_state != kRailCalibrate) retry_waiting_[line] = true;
      answer_at_[line] = -1;
    }
    if (out_.busy & bit) retry_waiting_[line] = false;
  }

  // Restart the retry count of a line whose held retry the rail stop drops
  const int rail = in.rail_state;
  const bool rail_stop = rail != answered_rail_ && (rail == kRailOff || rail == kRailLatched);
  answered_rail_ = rail;
  for (int line = 0; line < kLines; ++line) {
    if (rail_stop && retry_waiting_[line]) fails_in_row_[line] = 0;
    if (rail_stop || rail == kRailCalibrate) retry_waiting_[line] = false;
  }
  for (int phase = 0; phase < kPhases; ++phase) {
    const uint32_t bit = 1u << phase;
    if (fine_pending_[phase] && (prev_out_.ready_settled & bit) && !((sampled_.busy | sampled_.start) & bit)) {
      in.fine_mode |= bit;
      fine_pending_[phase] = false;
    }
  }

  // Sequencer and on-time generator
  const bool running = running_rail();
  std::uniform_int_distribution<int> off(off_min_cycles, off_max_cycles);
  in.busy = 0;
  in.eop_level = 0;
  in.active = 0;
  for (int phase = 0; phase < kPhases; ++phase) {
    const uint32_t bit = 1u << phase;
    PhasePlay& play = play_[phase];
    plan_takeout(phase);

    // Finish a pulse
    if (play.busy && now == play.done_cycle) {
      in.done |= bit;
      play.busy = false;
      ++play.pulses;
      play.next_start_cycle = now + static_cast<uint64_t>(off(random_));
    }

    // Active in IN and DRAIN while the rail runs, as the stage enable
    const bool ran = (sampled_.rail_state == kRailSoftstart || sampled_.rail_state == kRailRegulate) &&
                     sampled_.stages_enable;
    const bool in_rotation = play.takeout == kTakeoutIn || play.takeout == kTakeoutDrain;
    if (in_rotation && ran) in.active |= bit;
    in.takeout[phase] = play.takeout;

    // Start a pulse when pickable
    const bool wanted = (in.phase_en & bit) && !play.marked;
    if (play.takeout == kTakeoutIn && wanted && running && !play.busy && now >= play.next_start_cycle &&
        !pulses_stopped_ && !(sampled_.start & bit)) {
      in.start |= bit;
      play.busy = true;
      play.start_cycle = now + 1;
      play.done_cycle = now + 1 + static_cast<uint64_t>(pulse_cycles) + 4;
    }
    if (play.busy && now >= play.start_cycle && now < play.done_cycle) in.busy |= bit;
    if (!running && play.busy && now < play.start_cycle) play.busy = false;

    // Synchronized end of pulse: the ring while it runs, else the line's pulse in fine mode
    if (out_.ring_en & bit) {
      if (ring_sync_[1] & bit) in.eop_level |= bit;
    } else if ((in.fine_mode & bit) && play.start_cycle > 0 && now + 3 >= play.done_cycle &&
               now <= play.done_cycle + 1) {
      in.eop_level |= bit;
    }
  }
}

void CalBench::step() {
  posedge();
  if (model_ != nullptr) model_->observe(*this);
  plan_cycle();
  advance_to(cycle_ * kPeriodPs + kHalfPeriodPs);
  top_->clk_i = 0;
  apply_inputs();
  context_->time(now_ps_);
  top_->eval();

  // Keep ready as the sequencer samples it, with this cycle's inputs applied
  out_.ready_settled = top_->ready_o;
}

void CalBench::run_cycles(uint64_t cycles) {
  for (uint64_t count = 0; count < cycles; ++count) step();
}

bool CalBench::run_until(const std::function<bool()>& done, uint64_t max_cycles) {
  for (uint64_t count = 0; count < max_cycles; ++count) {
    step();
    if (done()) return true;
  }
  return false;
}

void CalBench::assert_reset() {
  // Reset every neighbour with the block
  Inputs fresh;
  fresh.cfg = in.cfg;
  fresh.phase_en = in.phase_en;
  in = fresh;
  fails_in_row_.fill(0);
  answer_at_.fill(-1);
  retry_waiting_.fill(false);
  fine_pending_.fill(false);
  for (auto& play : play_) play = PhasePlay{};
  apply_inputs();
  context_->time(now_ps_);
  top_->eval();
  if (model_ != nullptr) model_->reset_seen(*this);
}

void CalBench::release_reset() { in.rst_n = true; }

void CalBench::reset(uint64_t cycles) {
  assert_reset();
  run_cycles(cycles);
  release_reset();
}

}  // namespace mrt::tb
