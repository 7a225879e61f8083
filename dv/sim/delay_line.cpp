// Delay-line model

#include "delay_line.h"

#include <algorithm>
#include <cmath>
#include <limits>

namespace mrt::sim {

namespace {

constexpr double kMismatchClip = 3.0;
constexpr uint64_t kLineSeedSalt = 0x6D72745F6C696E65ULL;
constexpr uint64_t kGlitchSeedSalt = 0x676C69746368ULL;

uint64_t round_ps(double value) { return static_cast<uint64_t>(std::llround(value)); }

}  // namespace

DelayLineParams delay_line_params(const SimOptions& options) {
  DelayLineParams params;
  params.spread = options.spread;
  params.mismatch = options.mismatch;
  params.tc = options.tc;
  params.insertion_ps = options.insertion_ps;
  params.insertion_drawn = options.insertion_drawn;
  params.ins_min_ps = options.ins_min_ps;
  params.ins_max_ps = options.ins_max_ps;
  return params;
}

double characterized_insertion_ps(const DelayLineParams& params) {
  return params.insertion_drawn ? 0.5 * (params.ins_min_ps + params.ins_max_ps) : params.insertion_ps;
}

DelayLine::DelayLine(int index, uint64_t seed, const DelayLineParams& params)
    : index_(index),
      nominal_insertion_ps_(params.insertion_ps),
      insertion_drawn_(params.insertion_drawn),
      tc_(params.tc) {
  Random random(Random::mix(seed ^ kLineSeedSalt) + static_cast<uint64_t>(index));

  // Draw process, the fixed insertion and per-tap mismatch. The fixed draw is
  // taken even when unused so that a seed gives the same taps in both modes.
  process_factor_ = random.uniform(1.0 - params.spread, 1.0 + params.spread);
  drawn_insertion_ps_ = random.uniform(params.ins_min_ps, params.ins_max_ps);
  for (int tap = 0; tap < kTaps; ++tap) {
    double sigma_units = random.gaussian();
    sigma_units = std::clamp(sigma_units, -kMismatchClip, kMismatchClip);
    tap_factor_[tap] = 1.0 + params.mismatch * sigma_units;
  }

  // Draw the insertion mismatch
  const double sigma_units = std::clamp(random.gaussian(), -kMismatchClip, kMismatchClip);
  insertion_mismatch_ = 1.0 + params.mismatch * sigma_units;

  // Geometric trim law
  for (int code = 0; code < kTrimCodes; ++code) code_factor_[code] = std::pow(kTrimStep, code - kTrimMid);
  build_prefix();
}

void DelayLine::set_nonmono(int code, double factor) {
  if (code < 0 || code >= kTrimCodes) return;
  code_factor_[code] *= factor;
  build_prefix();
}

void DelayLine::set_process_factor(double factor) {
  if (factor <= 0.0) return;
  process_factor_ = factor;
  build_prefix();
}

void DelayLine::place(int code, double count, double temp_c) {
  if (code < 0 || code >= kTrimCodes || count <= 0.0) return;
  process_factor_ *= ring_count(code, temp_c) / count;
  build_prefix();
}

void DelayLine::build_prefix() {
  for (int code = 0; code < kTrimCodes; ++code) {
    prefix_[code][0] = 0.0;
    for (int tap = 0; tap < kTaps; ++tap) {
      const double delay = kNominalTapPs * process_factor_ * tap_factor_[tap] * code_factor_[code];
      prefix_[code][tap + 1] = prefix_[code][tap] + delay;
    }
  }
}

double DelayLine::tap_delay_ps(int tap, int trim, double temp_c) const {
  return (prefix_[trim][tap + 1] - prefix_[trim][tap]) * temp_factor(temp_c);
}

double DelayLine::taps_ps(int taps, int trim, double temp_c) const {
  return prefix_[trim][taps] * temp_factor(temp_c);
}

double DelayLine::insertion_ps(double temp_c) const {
  if (insertion_drawn_) return drawn_insertion_ps_;
  return nominal_insertion_ps_ * process_factor_ * insertion_mismatch_ * temp_factor(temp_c);
}

double DelayLine::eop_delay_ps(int taps, int trim, double temp_c) const {
  return insertion_ps(temp_c) + taps_ps(taps, trim, temp_c);
}

double DelayLine::pass_ps(int trim, double temp_c) const { return taps_ps(kTaps, trim, temp_c); }

int DelayLine::ideal_trim(double temp_c) const {
  const double target = kNominalTapPs * kTaps;
  int best = 0;
  for (int code = 1; code < kTrimCodes; ++code) {
    if (std::fabs(pass_ps(code, temp_c) - target) < std::fabs(pass_ps(best, temp_c) - target)) best = code;
  }
  return best;
}

LineDriver::LineDriver(const DelayLine* line, uint64_t seed)
    : line_(line), glitch_seed_(Random::mix(seed ^ kGlitchSeedSalt) + static_cast<uint64_t>(line->index())) {}

void LineDriver::add_fault(const FaultSpec& fault) {
  const uint64_t at_ps = fault.has_time ? round_ps(fault.time_s * 1e12) : 0;
  switch (fault.kind) {
    case FaultSpec::Kind::kRingStop:
      stop_fault_ = true;
      stop_high_ = fault.stuck_high;
      stop_at_ps_ = at_ps;
      if (fault.duration_s > 0.0) stop_end_ps_ = at_ps + round_ps(fault.duration_s * 1e12);
      stop_clear_at_ring_ = fault.clear_at_ring;
      break;
    case FaultSpec::Kind::kRunaway:
      runaway_fault_ = true;
      runaway_at_ps_ = at_ps;
      break;
    case FaultSpec::Kind::kMeasGlitch:
      glitch_fault_ = true;
      glitch_persistent_ = fault.persistent;
      glitch_timed_ = fault.has_time;
      if (fault.has_time) plan_burst(at_ps);
      break;
    case FaultSpec::Kind::kTrimNonmono:
      // Applied to the static line by the bench
      break;
  }
}

void LineDriver::plan_burst(uint64_t start_ps) {
  Random random(glitch_seed_ + glitch_burst_++);
  glitch_start_ps_ = start_ps;
  if (first_glitch_ps_ == kNever) first_glitch_ps_ = start_ps;
  glitch_times_.clear();
  glitch_next_ = 0;
  for (int edge = 0; edge < kGlitchEdges; ++edge) {
    glitch_times_.push_back(start_ps + round_ps(random.uniform() * kGlitchBurstPs));
  }
  std::sort(glitch_times_.begin(), glitch_times_.end());
}

uint64_t LineDriver::next_glitch_ps() const {
  if (glitch_restore_ps_ != kNever) return glitch_restore_ps_;
  if (glitch_next_ < glitch_times_.size()) return glitch_times_[glitch_next_];
  return kNever;
}

void LineDriver::set_ring_enable(bool enable, uint64_t now_ps, int trim, double temp_c) {
  enable_ = enable;

  // End a stop that clears as the ring is next enabled
  if (enable && stop_clear_at_ring_ && stuck_active_) {
    stop_end_ps_ = now_ps;
    stuck_active_ = false;
    stop_over_ = true;
  }
  if (!enable || running_) return;
  if (first_enable_ps_ == kNever) {
    first_enable_ps_ = now_ps;
    if (glitch_fault_ && !glitch_timed_) {
      const double delay = line_->index() == kReplicaIndex ? kGlitchReplicaDelayPs : kGlitchPhaseDelayPs;
      plan_burst(now_ps + round_ps(delay));
    }
  }

  // Start low and give the first rise one pass later
  running_ = true;
  ring_level_ = false;
  double interval = line_->pass_ps(trim, temp_c);
  if (runaway_fault_ && now_ps >= runaway_at_ps_) interval = kRunawayTogglePs;
  next_toggle_exact_ps_ = static_cast<double>(now_ps) + interval;
  next_toggle_ps_ = round_ps(next_toggle_exact_ps_);
}

void LineDriver::launch_edge(bool rising, uint64_t now_ps, int tap, int trim, double temp_c) {
  // Falling edge reuses the delay latched at the rising edge
  if (rising) pulse_delay_ps_ = line_->eop_delay_ps(tap, trim, temp_c);
  pulse_events_.push_back({round_ps(static_cast<double>(now_ps) + pulse_delay_ps_), rising});
}

uint64_t LineDriver::next_event_ps() const {
  uint64_t next = kNever;
  if (running_) next = std::min(next, next_toggle_ps_);
  if (!pulse_events_.empty()) next = std::min(next, pulse_events_.front().time_ps);
  if (stop_fault_ && !stuck_active_ && !stop_over_) next = std::min(next, stop_at_ps_);
  if (stuck_active_) next = std::min(next, stop_end_ps_);
  next = std::min(next, next_glitch_ps());
  if (glitch_persistent_ && glitch_next_ >= glitch_times_.size() && glitch_start_ps_ != kNever &&
      glitch_restore_ps_ == kNever) {
    next = std::min(next, glitch_start_ps_ + round_ps(kGlitchBurstPs));
  }
  return next;
}

void LineDriver::fire(uint64_t now_ps, int trim, double temp_c) {
  // Stuck fault takes over both outputs until it ends, if it does
  if (stop_fault_ && !stuck_active_ && !stop_over_ && now_ps >= stop_at_ps_) stuck_active_ = true;
  if (stuck_active_ && now_ps >= stop_end_ps_) {
    stuck_active_ = false;
    stop_over_ = true;
  }

  // Pulse path
  while (!pulse_events_.empty() && pulse_events_.front().time_ps <= now_ps) {
    pulse_level_ = pulse_events_.front().level;
    pulse_events_.pop_front();
  }

  // Ring toggles
  if (running_ && next_toggle_ps_ <= now_ps) {
    if (!enable_ && !ring_level_) {
      running_ = false;
      next_toggle_ps_ = kNever;
    } else {
      ring_level_ = !ring_level_;
      if (ring_level_ && !stuck_active_) ++rising_edges_;
      if (!enable_ && !ring_level_) {
        running_ = false;
        next_toggle_ps_ = kNever;
      } else {
        double interval = line_->pass_ps(trim, temp_c);
        if (runaway_fault_ && now_ps >= runaway_at_ps_) interval = kRunawayTogglePs;
        next_toggle_exact_ps_ += interval;
        if (next_toggle_exact_ps_ < static_cast<double>(now_ps) + 1.0) next_toggle_exact_ps_ = now_ps + interval;
        next_toggle_ps_ = round_ps(next_toggle_exact_ps_);
      }
    }
  }

  // Glitch pulses: one extra rising edge each, only on a running ring
  if (glitch_restore_ps_ != kNever && glitch_restore_ps_ <= now_ps) {
    ring_level_ = !ring_level_;
    if (ring_level_) ++rising_edges_;
    glitch_restore_ps_ = kNever;
  }
  while (glitch_restore_ps_ == kNever && glitch_next_ < glitch_times_.size() &&
         glitch_times_[glitch_next_] <= now_ps) {
    ++glitch_next_;
    const uint64_t width = round_ps(kGlitchWidthPs);
    const bool room = !running_ || next_toggle_ps_ > now_ps + 2 * width;
    if (!running_ || !enable_ || stuck_active_ || !room) continue;
    ring_level_ = !ring_level_;
    if (ring_level_) ++rising_edges_;
    glitch_restore_ps_ = now_ps + width;
    ++glitch_edges_applied_;
  }
  if (glitch_persistent_ && glitch_next_ >= glitch_times_.size() && glitch_restore_ps_ == kNever &&
      glitch_start_ps_ != kNever && now_ps >= glitch_start_ps_ + round_ps(kGlitchBurstPs)) {
    plan_burst(glitch_start_ps_ + round_ps(kGlitchBurstPs));
  }
}

double LineDriver::fault_delay_ps(uint64_t launch_ps, double delay_ps) const {
  if (!stop_fault_ || static_cast<double>(stop_at_ps_) > static_cast<double>(launch_ps) + delay_ps) return delay_ps;
  if (launch_ps >= stop_end_ps_) return delay_ps;

  // A stuck-low line that runs again before this end of pulse shows it then
  if (!stop_high_ && static_cast<double>(stop_end_ps_) <= static_cast<double>(launch_ps) + delay_ps) {
    return static_cast<double>(stop_end_ps_ - launch_ps);
  }
  if (!stop_high_) return std::numeric_limits<double>::infinity();
  return stop_at_ps_ > launch_ps ? static_cast<double>(stop_at_ps_ - launch_ps) : 0.0;
}

bool LineDriver::ring_level() const {
  if (stuck_active_) return stop_high_;
  return running_ && ring_level_;
}

bool LineDriver::eop_level() const {
  if (stuck_active_) return stop_high_;
  if (running_) return ring_level_;
  return pulse_level_;
}

}  // namespace mrt::sim
