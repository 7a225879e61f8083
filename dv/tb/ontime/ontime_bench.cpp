// On-time testbench clock, inputs and delay lines

#include "ontime_bench.h"

#include <cmath>
#include <stdexcept>

#include "Vmrt_ontime_tb.h"
#include "verilated.h"

namespace mrt::tb {

namespace {

constexpr int kInsWidth = 5;
constexpr int kBalWidth = 6;

uint64_t pack(const std::array<uint32_t, kPhases>& values, int width) {
  uint64_t word = 0;
  for (int phase = 0; phase < kPhases; ++phase) {
    word |= (uint64_t{values[phase]} & ((uint64_t{1} << width) - 1)) << (phase * width);
  }
  return word;
}

uint64_t pack_signed(const std::array<int, kPhases>& values, int width) {
  std::array<uint32_t, kPhases> raw{};
  for (int phase = 0; phase < kPhases; ++phase) raw[phase] = static_cast<uint32_t>(values[phase]);
  return pack(raw, width);
}

}  // namespace

OntimeBench::OntimeBench(VerilatedContext* context) : context_(context), top_(new Vmrt_ontime_tb(context)) {
  // Assert reset with a falling edge, so the flops' asynchronous reset fires
  top_->clk_i = 0;
  Inputs released = next_;
  released.rst_n = true;
  drive(released);
  evaluate();
  drive(next_);
  evaluate();
  pwm_edges_.clear();
  last_pwm_ = top_->pwm_o;
  last_launch_ = top_->dl_launch_o;
}

OntimeBench::~OntimeBench() { top_->final(); }

void OntimeBench::drive(const Inputs& in) {
  top_->rst_ni = in.rst_n;
  top_->tsw_i = in.tsw;
  top_->min_off_i = in.min_off;
  top_->min_on_i = in.min_on;
  top_->phase_en_i = in.phase_en;
  top_->ins_offset_i = pack(in.ins_offset, kInsWidth);
  top_->ref_code_i = in.ref_code;
  top_->ref_ramping_i = 0;
  top_->ref_ss_done_i = 1;
  top_->ref_us_tick_i = 0;
  top_->vin_valid_i = in.vin_valid;
  top_->vin_sample_i = in.vin_sample;
  top_->start_i = in.start;
  top_->active_i = in.active;
  top_->shed_i = 0;
  top_->add_i = 0;
  int count = 0;
  for (int phase = 0; phase < kPhases; ++phase) count += (in.active >> phase) & 1;
  top_->active_count_i = count;
  top_->pending_i = 0;
  top_->rail_state_i = in.rail_state;
  top_->fine_mode_i = in.fine_mode;
  top_->stages_enable_i = in.stages_enable;
  top_->integ_hold_i = 0;
  top_->ov_mask_i = 0;
  top_->ss_restart_i = 0;
  top_->pgood_i = in.rail_state == 3;
  top_->correction_i = pack_signed(in.correction, kBalWidth);
  top_->dl_eop_i = eop_;
}

void OntimeBench::evaluate() {
  context_->time(now_ps_);
  top_->eval();

  // Record every PWM change at the time it happens
  const uint32_t pwm = top_->pwm_o;
  const uint32_t changed = pwm ^ last_pwm_;
  for (int phase = 0; phase < kPhases; ++phase) {
    if ((changed >> phase) & 1u) pwm_edges_.push_back({phase, ((pwm >> phase) & 1u) != 0, now_ps_});
  }
  last_pwm_ = pwm;
}

void OntimeBench::run_events_before(uint64_t limit_ps) {
  while (true) {
    const bool have_event = !events_.empty() && events_.begin()->first < limit_ps;
    const bool have_reset = reset_pending_ && reset_at_ps_ < limit_ps;
    if (!have_event && !have_reset) break;
    if (have_reset && (!have_event || reset_at_ps_ <= events_.begin()->first)) {
      now_ps_ = reset_at_ps_;
      reset_pending_ = false;
      reset_assert_ps_ = now_ps_;
      next_.rst_n = false;
      top_->rst_ni = 0;
      evaluate();
      continue;
    }
    const auto item = *events_.begin();
    events_.erase(events_.begin());
    now_ps_ = item.first;
    const uint32_t bit = 1u << item.second.phase;
    eop_ = item.second.level ? (eop_ | bit) : (eop_ & ~bit);
    top_->dl_eop_i = eop_;
    evaluate();
  }
}

void OntimeBench::cycle() {
  const uint64_t fall_ps = edge_ * kPeriodPs + kHalfPeriodPs;
  const uint64_t rise_ps = (edge_ + 1) * kPeriodPs;

  // First half: falling edge at mid-cycle
  run_events_before(fall_ps);
  now_ps_ = fall_ps;
  top_->clk_i = 0;
  evaluate();
  run_events_before(rise_ps);
  eop_history_.push_back(eop_);

  // Rising edge, then the inputs of the new cycle
  now_ps_ = rise_ps;
  ++edge_;
  top_->clk_i = 1;
  evaluate();
  drive(next_);
  evaluate();
  react_to_launch();

  input_history_.push_back(next_);
  output_history_.push_back(read_outputs());
  while (input_history_.size() > kHistoryCycles) {
    input_history_.pop_front();
    output_history_.pop_front();
    eop_history_.pop_front();
    ++first_cycle_;
  }
}

void OntimeBench::react_to_launch() {
  // A launch edge reaches end of pulse after the line's delay
  const uint32_t launch = top_->dl_launch_o;
  const uint32_t changed = launch ^ last_launch_;
  for (int phase = 0; phase < kPhases; ++phase) {
    if (!((changed >> phase) & 1u)) continue;
    const bool rising = (launch >> phase) & 1u;
    const int tap = static_cast<int>((top_->dl_tap_o >> (4 * phase)) & 0xFu);
    if (rising) latched_delay_[phase] = eop_delay_ps(phase, tap);
    if (lines_[phase].mode == LineMode::kNormal) events_.insert({now_ps_ + latched_delay_[phase], {phase, rising}});
  }
  last_launch_ = launch;
}

void OntimeBench::assert_reset_after(uint64_t offset_ps) {
  reset_pending_ = true;
  reset_at_ps_ = edge_ * kPeriodPs + offset_ps;
}

void OntimeBench::set_line(int phase, const LineSetup& setup) {
  lines_[phase] = setup;
  const uint32_t bit = 1u << phase;
  if (setup.mode == LineMode::kStuckHigh) eop_ |= bit;
  if (setup.mode != LineMode::kStuckHigh) eop_ &= ~bit;
  for (auto item = events_.begin(); item != events_.end();) {
    item = (item->second.phase == phase && setup.mode != LineMode::kNormal) ? events_.erase(item) : std::next(item);
  }
  top_->dl_eop_i = eop_;
  evaluate();
}

uint64_t OntimeBench::eop_delay_ps(int phase, int tap) const {
  const LineSetup& line = lines_[phase];
  return static_cast<uint64_t>(std::llround(line.clock_to_out_ps + line.insertion_ps + tap * line.tap_ps));
}

Outputs OntimeBench::read_outputs() const {
  Outputs out;
  out.pwm = top_->pwm_o;
  out.launch = top_->dl_launch_o;
  for (int phase = 0; phase < kPhases; ++phase) out.tap[phase] = (top_->dl_tap_o >> (4 * phase)) & 0xFu;
  out.on = top_->on_o;
  out.busy = top_->busy_o;
  out.done = top_->done_o;
  out.bad_missing = top_->bad_missing_o;
  out.bad_early = top_->bad_early_o;
  out.base_ton = top_->base_ton_o;
  out.vin_avg = top_->vin_avg_o;
  out.eop_level = top_->eop_level_o;
  return out;
}

bool OntimeBench::has_cycle(uint64_t cycle) const {
  return cycle >= first_cycle_ && cycle < first_cycle_ + input_history_.size();
}

const Inputs& OntimeBench::inputs_at(uint64_t cycle) const {
  if (!has_cycle(cycle)) throw std::out_of_range("input history does not hold that cycle");
  return input_history_[cycle - first_cycle_];
}

const Outputs& OntimeBench::outputs_at(uint64_t cycle) const {
  if (!has_cycle(cycle)) throw std::out_of_range("output history does not hold that cycle");
  return output_history_[cycle - first_cycle_];
}

uint32_t OntimeBench::eop_before_edge(uint64_t edge) const {
  if (!has_cycle(edge)) throw std::out_of_range("end-of-pulse history does not hold that edge");
  return eop_history_[edge - first_cycle_];
}

std::vector<PwmEdgeSeen> OntimeBench::take_pwm_edges() {
  std::vector<PwmEdgeSeen> edges;
  edges.swap(pwm_edges_);
  return edges;
}

}  // namespace mrt::tb
