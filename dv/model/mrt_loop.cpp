// Voltage loop arithmetic: PID, ramp, trigger and boost

#include "mrt_loop.h"

#include <algorithm>

#include "mrt_registers.h"

namespace mrt {

namespace {

constexpr int kFraction = 8;
constexpr int64_t kU16Max = 32767;
constexpr int64_t kU16Min = -32768;
constexpr int64_t kI32Max = 2147483647LL;
constexpr int64_t kI32Min = -2147483648LL;
constexpr int kSumBits = 30;
constexpr int kRampBits = 17;
constexpr int kRamp1Shift = 16;

int sign_extend(uint32_t value, int bits) {
  const uint32_t mask = (bits >= 32) ? 0xFFFFFFFFu : ((1u << bits) - 1u);
  const uint32_t field = value & mask;
  const uint32_t sign = 1u << (bits - 1);
  return (field & sign) ? static_cast<int>(static_cast<int64_t>(field) - (int64_t{1} << bits))
                        : static_cast<int>(field);
}

int64_t wrap(int64_t value, int bits) {
  const int64_t span = int64_t{1} << bits;
  int64_t result = value & (span - 1);
  if (result & (span >> 1)) result -= span;
  return result;
}

}  // namespace

LoopConfig loop_config(const RegisterFile& registers) {
  LoopConfig config;
  config.kp = registers.live(reg::kPidKp) & 0xFFFF;
  config.ki = registers.live(reg::kPidKi) & 0xFFFF;
  config.kd = registers.live(reg::kPidKd) & 0xFFFF;
  config.int_limit = registers.live(reg::kPidIntLimit) & 0xFFFF;
  const uint32_t boost = registers.live(reg::kBoostCfg);
  config.boost_on = static_cast<int>(boost & 0x1FF);
  config.boost_off = static_cast<int>((boost >> 16) & 0x1FF);
  config.boost_settle = static_cast<int>((boost >> 9) & 0x7F);
  config.boost_enable = (boost >> 31) & 1u;
  const uint32_t ramp1 = registers.live(reg::kRamp1Cfg);
  config.ramp1_gain = ramp1 & 0xFFFF;
  config.ramp1_leak = (ramp1 >> 16) & 0xF;
  const uint32_t ramp2 = registers.live(reg::kRamp2Cfg);
  config.ramp2_start = sign_extend(ramp2 & 0xFFFF, 16);
  config.ramp2_slope = ramp2 >> 16;
  config.ramp2_floor = sign_extend(registers.live(reg::kRamp2Floor), 16);
  return config;
}

void LoopModel::reset() {
  stage1_valid_ = stage2_valid_ = false;
  p1_ = d1_ = integ_in1_ = 0;
  sum2_ = candidate2_ = d2_ = 0;
  u_ = 0;
  integrator_ = 0;
  d_prev_ = 0;
  u_new_ = false;
  boost_ = false;
  settle_run_ = 0;
  boost_armed_ = true;
  boost_rise_limit_ = 0;
  a1_ = 0;
  a2_ = 0;
  ramp_ = 0;
  ramp1_gain_before_ = LoopConfig{}.ramp1_gain;
  trigger_ = false;
  trigger_before_ = false;
  trigger_second_ = false;
  trigger_third_ = false;
  trigger_from_sample_ = false;
}

bool LoopModel::step(const LoopConfig& config, const LoopCycle& cycle) {
  const int64_t floor = int64_t{config.ramp2_floor} << kFraction;
  const int64_t limit = int64_t{config.int_limit} << kFraction;

  // Comparison of cycle t, held off for two edges after a trigger
  const bool compare = u_ > ramp_;
  const bool trigger = compare && cycle.running && !trigger_ && !trigger_before_;
  trigger_from_sample_ = trigger && u_new_;
  trigger_sample_edge_ = u_sample_edge_;

  // Ramp, registered from the accumulators of cycle t
  const int32_t ramp_next = static_cast<int32_t>(wrap((a1_ >> kRamp1Shift) + (a2_ >> kFraction), kRampBits));
  int64_t a1_next = 0;
  int64_t a2_next = floor;
  if (cycle.running) {
    const int64_t leak = config.ramp1_leak == 0 ? 0 : (a1_ >> config.ramp1_leak);
    a1_next = std::clamp(a1_ + int64_t{ramp1_gain_before_} * cycle.ripple - leak, kI32Min, kI32Max);
    a2_next = trigger_ ? (int64_t{config.ramp2_start} << kFraction) : std::max(a2_ - config.ramp2_slope, floor);
  }

  // PID stage three
  int32_t u_next = u_;
  int64_t integrator_next = integrator_;
  int64_t d_prev_next = d_prev_;
  bool u_new = false;
  uint64_t u_sample_edge = u_sample_edge_;
  if (stage2_valid_) {
    u_next = static_cast<int32_t>(std::clamp(sum2_ >> kFraction, kU16Min, kU16Max));
    integrator_next = std::clamp(candidate2_, -limit, limit);
    d_prev_next = d2_;
    u_new = true;
    u_sample_edge = sample_edge2_;
  }

  // PID stage two
  const bool stage2_valid_next = stage1_valid_;
  const int64_t sum2_next = wrap(p1_ + d1_ - d_prev_ + integrator_ + integ_in1_, kSumBits);
  const int64_t candidate2_next = integrator_ + integ_in1_;
  const int64_t d2_next = d1_;
  const uint64_t sample_edge2_next = sample_edge1_;

  // Saturation counts only in REGULATE
  const bool saturated_cycle = saturated() && cycle.regulate;

  // PID stage one and boost at the edge after the sample
  bool boost_next = boost_;
  int settle_run_next = settle_run_;
  bool boost_armed_next = boost_armed_;
  const bool stage1_valid_next = cycle.sample_valid;
  int64_t p1_next = p1_, d1_next = d1_, integ_in1_next = integ_in1_;
  if (cycle.sample_valid) {
    const int64_t error = cycle.sample;
    p1_next = int64_t{config.kp} * error;
    d1_next = int64_t{config.kd} * error;
    // Frozen by boost or by the soft-start hold of the sample's own cycle, so
    // the sample that releases the hold does not integrate
    integ_in1_next = (boost_ || !cycle.running) ? 0 : int64_t{config.ki} * error;
    // A sample above ON sets boost even when OFF is above it, but not in a saturated cycle
    if (error < config.boost_off) boost_next = false;
    if (error > config.boost_on && boost_armed_ && !saturated_cycle) boost_next = true;
  }
  if (!config.boost_enable || !cycle.regulate) boost_next = false;

  // Register the rise limit at the edge that sets boost
  int boost_rise_limit_next = boost_rise_limit_;
  if (boost_next && !boost_) boost_rise_limit_next = cycle.sample + config.boost_on;

  // A sample below -ON or one above the rise limit under boost disarms boost,
  // and (SETTLE + 4) x 16 samples in a row within the smaller of ON and OFF
  // with boost low arm it
  if (cycle.sample_valid) {
    const int error = cycle.sample;
    const int band = std::min(config.boost_on, config.boost_off);
    const bool in_band = error >= -band && error <= band;
    settle_run_next = (boost_ || !in_band) ? 0 : std::min(settle_run_ + 1, 4096);
    if (error < -config.boost_on || (boost_ && error > boost_rise_limit_)) {
      boost_armed_next = false;
    } else if (!boost_ && in_band && settle_run_next >= (config.boost_settle + 4) * 16) {
      boost_armed_next = true;
    }
  }

  // A saturated loop disarms boost and restarts the run, before any sample rule
  if (saturated_cycle) {
    boost_armed_next = false;
    settle_run_next = 0;
  }

  // Rail not running clears the state
  if (!cycle.running) {
    integrator_next = 0;
    d_prev_next = 0;
    u_next = 0;
  }

  // Commit every register of the edge
  stage1_valid_ = stage1_valid_next;
  p1_ = p1_next;
  d1_ = d1_next;
  integ_in1_ = integ_in1_next;
  sample_edge1_ = edge_;
  stage2_valid_ = stage2_valid_next;
  sum2_ = sum2_next;
  candidate2_ = candidate2_next;
  d2_ = d2_next;
  sample_edge2_ = sample_edge2_next;
  u_ = u_next;
  integrator_ = integrator_next;
  d_prev_ = d_prev_next;
  u_new_ = u_new && cycle.running;
  u_sample_edge_ = u_sample_edge;
  boost_ = boost_next;
  settle_run_ = settle_run_next;
  boost_armed_ = boost_armed_next;
  boost_rise_limit_ = boost_rise_limit_next;
  a1_ = a1_next;
  a2_ = a2_next;
  ramp_ = ramp_next;
  ramp1_gain_before_ = config.ramp1_gain;
  trigger_third_ = trigger_second_;
  trigger_second_ = trigger_before_;
  trigger_before_ = trigger_;
  trigger_ = trigger;
  return trigger;
}

void LoopModel::override_trigger(bool trigger) {
  trigger_ = trigger;
  trigger_from_sample_ = trigger_from_sample_ && trigger;
}

}  // namespace mrt
