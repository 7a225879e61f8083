// Bench monitors for pulses, trims and the rail

#include "monitors.h"

#include <algorithm>
#include <cmath>
#include <limits>
#include <sstream>

namespace mrt::sim {

namespace {

std::string format_idle(int phase, uint64_t from_ps, uint64_t to_ps) {
  std::ostringstream text;
  text << "phase " << phase << " stage enabled without a pulse from " << ps_to_us(from_ps) << " us to "
       << ps_to_us(to_ps) << " us";
  return text.str();
}

}  // namespace

void PulseMonitor::on_pwm(int phase, bool rising, uint64_t time_ps, uint64_t edge,
                          const std::array<uint32_t, kNumLines>& trim, uint32_t dac_code, bool stage_enabled,
                          bool ring_running, double temp_c) {
  if (rising) {
    ++starts_;
    PulseRecord record;
    record.phase = phase;
    record.start_edge = edge;
    record.rise_ps = time_ps;
    record.trim = static_cast<int>(trim[phase]);
    record.dac_code = dac_code;
    record.stage_enabled = stage_enabled;
    record.ring_running = ring_running;
    record.temp_c = temp_c;
    open_[phase] = static_cast<int>(pulses_.size());
    last_[phase] = open_[phase];
    pulses_.push_back(record);
    ring_since_pulse_[phase] = ring_on_[phase];
    return;
  }
  if (open_[phase] < 0) return;
  PulseRecord& record = pulses_[open_[phase]];
  record.fell = true;
  record.fall_ps = time_ps;
  record.fall_on_clock = time_ps % kClockPeriodPs == 0;
  if (!record.launched) {
    record.done_edge = edge + kPulseDoneEdges;
    record.done_known = true;
  }
  open_[phase] = -1;
}

void PulseMonitor::on_launch(int phase, bool rising, uint64_t edge, int tap, int trim) {
  if (!rising) return;
  if (ring_on_[phase]) ++launch_while_ring_;

  // Take fine mode from a launch once an attempt has ended since coarse-only mode began
  if (attempt_end_[phase] > coarse_since_[phase]) fine_[phase] = true;
  const int index = open_[phase] >= 0 ? open_[phase] : last_[phase];
  if (index < 0) return;
  PulseRecord& record = pulses_[index];
  if (record.trim_moved && !record.launched) add_handoff_miss(record.trim_note);
  record.launched = true;
  record.launch_edge = edge;
  record.tap = tap;
  record.trim = trim;
  record.done_edge = edge + kPulseDoneEdges;
  record.done_known = true;
}

void PulseMonitor::on_ring_enable(int line, bool enable, uint64_t edge) {
  ring_changes_.push_back({line, edge, enable});
  if (!enable && ring_on_[line] && line < kNumPhases) attempt_end_[line] = ++mode_events_;
  ring_on_[line] = enable;
  if (enable) ring_since_pulse_[line] = true;
}

void PulseMonitor::on_trim(int line, int from, int to, uint64_t time_ps, uint64_t edge, bool stage_enabled) {
  TrimChange change;
  change.line = line;
  change.edge = edge;
  change.time_ps = time_ps;
  change.from = from;
  change.to = to;
  if (line < kNumPhases) {
    change.phase_fine = fine_[line];
    change.phase_switching = stage_enabled;
  }
  trim_changes_.push_back(change);
  if (line >= kNumPhases) return;

  // Never between the start and pulse-done of a pulse that launches its line.
  // Whether a pulse launches is known only at its count edge, so a change
  // before that edge is judged there.
  const int index = last_[line];
  if (index >= 0) {
    PulseRecord& record = pulses_[index];
    const bool inside = edge >= record.start_edge && (!record.done_known || edge <= record.done_edge);
    if (inside && !record.trim_moved) {
      std::ostringstream text;
      text << "phase " << line << " trim " << from << "->" << to << " at edge " << edge << " ("
           << ps_to_us(time_ps) << " us) inside the launching pulse started at edge " << record.start_edge;
      record.trim_moved = true;
      record.trim_note = text.str();
      if (record.launched) add_handoff_miss(record.trim_note);
    }
  }

  // One LSB at a time for a switching phase in fine mode with its ring off
  const int step = std::abs(to - from);
  if (step > 1 && fine_[line] && stage_enabled && !ring_on_[line] && !ring_since_pulse_[line] &&
      step_misses_.size() < kMissLimit) {
    std::ostringstream text;
    text << "phase " << line << " trim stepped " << from << "->" << to << " at " << ps_to_us(time_ps)
         << " us while in fine mode";
    step_misses_.push_back(text.str());
  }
}

void PulseMonitor::add_handoff_miss(const std::string& text) {
  ++handoff_count_;
  if (handoff_misses_.size() < kMissLimit) handoff_misses_.push_back(text);
}

void PulseMonitor::close_idle(int phase, uint64_t now_ps) {
  if (!idle_flagged_[phase]) return;
  idle_flagged_[phase] = false;
  if (idle_misses_.size() < kMissLimit) {
    idle_misses_.push_back(format_idle(phase, busy_since_ps_[phase], now_ps));
  }
}

void PulseMonitor::finish_idle(uint64_t now_ps) {
  for (int phase = 0; phase < kNumPhases; ++phase) close_idle(phase, now_ps);
}

void PulseMonitor::show_fine(uint32_t fine) {
  for (int phase = 0; phase < kNumPhases; ++phase) {
    const bool shown = (fine >> phase) & 1u;
    if (!shown && fine_[phase]) coarse_since_[phase] = ++mode_events_;
    fine_[phase] = shown;
  }
}

// Bad-pulse verdict from the end-of-pulse input around the launch, as the
// specification samples it. The second bad pulse in a row leaves fine mode.
void PulseMonitor::judge_pulses(const PortSample& sample) {
  for (int phase = 0; phase < kNumPhases; ++phase) {
    auto& recent = eop_recent_[phase];
    const bool eop = (sample.eop >> phase) & 1u;
    const bool launch = (sample.launch >> phase) & 1u;
    if (verdict_due_[phase]) {
      verdict_due_[phase] = false;
      const bool missing = !(eop_seen_[phase] || eop);
      const bool cut = !((sample.ps_en >> phase) & 1u);
      if (!cut) bad_run_[phase] = (eop_early_[phase] || missing) ? bad_run_[phase] + 1 : 0;
      if (bad_run_[phase] >= kBadRunToCoarse) {
        bad_run_[phase] = 0;
        fine_[phase] = false;
        coarse_since_[phase] = ++mode_events_;
      }
    }
    recent[0] = recent[1];
    recent[1] = recent[2];
    recent[2] = recent[3];
    recent[3] = eop;
    if (launch && !launch_before_[phase]) {
      verdict_due_[phase] = true;
      eop_early_[phase] = recent[0];
      eop_seen_[phase] = recent[1] || recent[2] || recent[3];
    }
    launch_before_[phase] = launch;
  }
}

void PulseMonitor::on_edge(const PortSample& sample) {
  judge_pulses(sample);

  // An enabled stage holds its low side on, so it must take its turn while the others switch
  const uint64_t rotation = 2 * static_cast<uint64_t>(__builtin_popcount(sample.ps_en));
  for (int phase = 0; phase < kNumPhases; ++phase) {
    const bool enabled = (sample.ps_en >> phase) & 1u;
    const bool was_enabled = (last_enable_ >> phase) & 1u;
    if ((enabled && !was_enabled) || ((sample.pwm >> phase) & 1u)) {
      if ((sample.pwm >> phase) & 1u) close_idle(phase, sample.time_ps);
      busy_since_ps_[phase] = sample.time_ps;
      busy_since_starts_[phase] = starts_;
    }
    if (!enabled && was_enabled) close_idle(phase, sample.time_ps);
    if (enabled && idle_limit_ps_ > 0 && !((idle_exempt_ >> phase) & 1u) && sample.time_ps - busy_since_ps_[phase] > idle_limit_ps_ &&
        starts_ - busy_since_starts_[phase] > rotation) {
      idle_flagged_[phase] = true;
    }
  }
  last_enable_ = sample.ps_en;

  const uint32_t bad = sample.pwm & ~sample.ps_en;
  if (bad != 0) {
    if (disabled_stage_edges_ == 0) first_disabled_stage_ps_ = sample.time_ps;
    ++disabled_stage_edges_;
  }
}

void RailMonitor::on_edge(uint64_t time_ps, const BuckPlant& plant, double vref, bool pgood) {
  const double vout = plant.vout();
  if (pgood && !last_pgood_ && pgood_rise_ps_ == 0) pgood_rise_ps_ = time_ps;
  if (!pgood && last_pgood_) ++pgood_falls_;
  last_pgood_ = pgood;

  if (block_edges_ == 0) {
    block_.time_ps = time_ps;
    block_.vout_min = block_.vout_max = static_cast<float>(vout);
    block_.pgood = pgood;
    block_.inductor_current = 0.0f;
    for (int phase = 0; phase < kNumPhases; ++phase) {
      block_.phase_current[phase] = static_cast<float>(plant.phase_current(phase));
      block_.inductor_current += block_.phase_current[phase];
    }
    block_.load_current = static_cast<float>(plant.load_current());
  }
  block_.vout_min = std::min(block_.vout_min, static_cast<float>(vout));
  block_.vout_max = std::max(block_.vout_max, static_cast<float>(vout));
  block_.vref = static_cast<float>(vref);
  block_.pgood = block_.pgood && pgood;
  if (++block_edges_ == kEdgesPerPoint) {
    points_.push_back(block_);
    block_edges_ = 0;
  }
}

double RailMonitor::max_deviation(uint64_t from_ps, uint64_t to_ps) const {
  double worst = 0.0;
  for (const auto& point : points_) {
    if (point.time_ps < from_ps || point.time_ps >= to_ps) continue;
    worst = std::max(worst, std::fabs(static_cast<double>(point.vout_min) - point.vref));
    worst = std::max(worst, std::fabs(static_cast<double>(point.vout_max) - point.vref));
  }
  return worst;
}

double RailMonitor::min_vout(uint64_t from_ps, uint64_t to_ps) const {
  double lowest = std::numeric_limits<double>::infinity();
  for (const auto& point : points_) {
    if (point.time_ps >= from_ps && point.time_ps < to_ps) lowest = std::min(lowest, static_cast<double>(point.vout_min));
  }
  return lowest;
}

double RailMonitor::max_vout(uint64_t from_ps, uint64_t to_ps) const {
  double highest = -std::numeric_limits<double>::infinity();
  for (const auto& point : points_) {
    if (point.time_ps >= from_ps && point.time_ps < to_ps) highest = std::max(highest, static_cast<double>(point.vout_max));
  }
  return highest;
}

uint64_t RailMonitor::last_outside(uint64_t from_ps, uint64_t to_ps, double target, double band) const {
  uint64_t last = 0;
  for (const auto& point : points_) {
    if (point.time_ps < from_ps || point.time_ps >= to_ps) continue;
    if (point.vout_min < target - band || point.vout_max > target + band) last = point.time_ps;
  }
  return last;
}

}  // namespace mrt::sim
