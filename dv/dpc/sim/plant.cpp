// Processor, package, regulator and samplers of one domain

#include "plant.h"

#include <algorithm>
#include <cmath>

#include "dut.h"

namespace dpc::sim {

namespace {

constexpr double kCycleS = kClockPeriodPs * 1e-12;
constexpr double kSubStepS = kCycleS / kSubSteps;
constexpr double kCapFull = 255.0;

uint32_t clamp_code(double value) {
  const double rounded = std::floor(value + 0.5);
  return static_cast<uint32_t>(std::clamp(rounded, 0.0, static_cast<double>(kVoltMax)));
}

}  // namespace

double stretch_factor(uint32_t level) {
  static const double kFactor[4] = {1.0, 0.75, 0.5, 0.25};
  return kFactor[level & 3u];
}

uint32_t volt_code(double volts) { return clamp_code(volts / kVoltLsb); }
uint32_t cur_code(double amperes) { return clamp_code(amperes / kCurLsb); }

DomainPlant::DomainPlant(const PlantParams& params, uint64_t seed) : params_(params), random_(seed) {
  ref_code_ = volt_code(params.vid);
  settle();
}

void DomainPlant::set_demand(double amperes, double ramp_s) {
  demand_target_ = amperes;
  const double cycles = std::max(1.0, ramp_s / kCycleS);
  demand_step_ = std::fabs(demand_target_ - demand_) / cycles;
}

// Leakage follows voltage alone; the switching part also follows the cap and the stretch level
double DomainPlant::target_load(double voltage) const {
  const double scale = voltage / params_.vid;
  const double dynamic = demand_ * (cap_applied_ / kCapFull) * stretch_factor(level_);
  return (params_.leak_a + dynamic) * scale;
}

void DomainPlant::settle() {
  demand_ = demand_target_;
  const double v_ref = ref_code_ * kVoltLsb;
  v_ref_lp_ = v_ref;

  // Solve the DC point by fixed-point iteration, since the load follows voltage
  double voltage = v_ref;
  double current = 0.0;
  for (int pass = 0; pass < 50; ++pass) {
    current = target_load(voltage);
    voltage = v_ref - (params_.r_ll + params_.pkg_r) * current;
  }
  i_load_ = current;
  i_pkg_ = current;
  i_vr_ = current;
  v_vr_ = v_ref - params_.r_ll * current;
  v_cap_ = voltage;
  v_die_ = voltage;

  adc_pipe_.assign(std::max(1, params_.adc_latency), volt_code(v_die_));
  tel_volt_window_.assign(params_.tel_window, v_vr_);
  tel_cur_window_.assign(params_.tel_window, i_vr_ * params_.tel_gain + params_.tel_offset_a);
}

void DomainPlant::step_cycle(uint32_t thr_level, uint32_t cap_value, bool cap_update) {
  // Ramp the demand
  if (demand_ < demand_target_) {
    demand_ = std::min(demand_target_, demand_ + demand_step_);
  } else if (demand_ > demand_target_) {
    demand_ = std::max(demand_target_, demand_ - demand_step_);
  }

  // Take a cap after the processor's own delay, and the stretch level at once
  if (cap_update) cap_pending_.emplace_back(params_.cap_delay_cycles, cap_value);
  for (auto& pending : cap_pending_) --pending.first;
  while (!cap_pending_.empty() && cap_pending_.front().first <= 0) {
    cap_applied_ = cap_pending_.front().second;
    cap_pending_.pop_front();
  }
  level_ = thr_level;

  // Integrate regulator, package and die in sub-cycle steps. The regulator
  // commands (reference - output) / R_LL, so its output settles on the load line.
  const double v_ref = ref_code_ * kVoltLsb;
  const double ref_alpha = 1.0 - std::exp(-2.0 * M_PI * params_.ref_bandwidth_hz * kSubStepS);
  const double loop_alpha = 1.0 - std::exp(-2.0 * M_PI * params_.vr_bandwidth_hz * kSubStepS);
  const double load_alpha = 1.0 - std::exp(-kSubStepS / params_.cur_tau_s);
  for (int sub = 0; sub < kSubSteps; ++sub) {
    v_ref_lp_ += ref_alpha * (v_ref - v_ref_lp_);
    const double command = (v_ref_lp_ - v_vr_) / params_.r_ll;
    i_vr_ += loop_alpha * (command - i_vr_);
    i_load_ += load_alpha * (target_load(v_die_) - i_load_);
    v_vr_ += kSubStepS / params_.bulk_c * (i_vr_ - i_pkg_);
    i_pkg_ += kSubStepS / params_.pkg_l * (v_vr_ - params_.pkg_r * i_pkg_ - v_die_);
    v_cap_ += kSubStepS / params_.die_c * (i_pkg_ - i_load_);
    v_die_ = v_cap_ + params_.die_esr * (i_pkg_ - i_load_);
    if (fine_trace_ != nullptr) fine_trace_->push_back(v_die_);
  }

  // Sense ADC with noise and pipeline latency
  const uint32_t code = clamp_code(v_die_ / kVoltLsb + params_.adc_noise_lsb * random_.gaussian());
  adc_pipe_.push_back(code);
  while (static_cast<int>(adc_pipe_.size()) > std::max(1, params_.adc_latency)) adc_pipe_.pop_front();
  sense_valid_ = !fault_.lost;
  sense_code_ = fault_.stuck_high ? kVoltMax : fault_.stuck_low ? 0u : adc_pipe_.front();
  if (fault_.lost) sense_code_ = 0;

  // Telemetry averaged over its window, one sample per period after its latency
  tel_volt_window_.push_back(v_vr_);
  tel_cur_window_.push_back(i_vr_ * params_.tel_gain + params_.tel_offset_a);
  while (static_cast<int>(tel_volt_window_.size()) > params_.tel_window) {
    tel_volt_window_.pop_front();
    tel_cur_window_.pop_front();
  }
  if (++tel_phase_ >= params_.tel_period) {
    tel_phase_ = 0;
    double volt_sum = 0.0;
    double cur_sum = 0.0;
    for (size_t index = 0; index < tel_volt_window_.size(); ++index) {
      volt_sum += tel_volt_window_[index];
      cur_sum += tel_cur_window_[index];
    }
    const double count = static_cast<double>(tel_volt_window_.size());
    tel_pending_.emplace_back(params_.tel_latency, std::make_pair(volt_code(volt_sum / count), cur_code(cur_sum / count)));
  }
  tel_valid_ = false;
  for (auto& pending : tel_pending_) --pending.first;
  if (!tel_pending_.empty() && tel_pending_.front().first <= 0) {
    tel_valid_ = !tel_lost_;
    tel_volt_code_ = tel_pending_.front().second.first;
    tel_cur_code_ = tel_pending_.front().second.second;
    tel_pending_.pop_front();
  }
}

}  // namespace dpc::sim
