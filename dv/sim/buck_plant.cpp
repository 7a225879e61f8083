// Multiphase buck plant

#include "buck_plant.h"

#include <algorithm>
#include <cmath>

namespace mrt::sim {

namespace {

constexpr double kPsToS = 1e-12;

}  // namespace

LoadProfile::LoadProfile(double from_a, double to_a, double at_s, double slew_a_per_s, double knee_v)
    : from_a_(from_a), to_a_(to_a), at_s_(at_s), slew_a_per_s_(slew_a_per_s), knee_v_(knee_v) {}

double LoadProfile::setpoint(double time_s) const {
  if (time_s <= at_s_ || from_a_ == to_a_) return time_s <= at_s_ ? from_a_ : to_a_;
  const double moved = (time_s - at_s_) * slew_a_per_s_;
  if (to_a_ > from_a_) return std::min(to_a_, from_a_ + moved);
  return std::max(to_a_, from_a_ - moved);
}

void LoadProfile::move_to(double at_s, double to_a) {
  from_a_ = setpoint(at_s);
  to_a_ = to_a;
  at_s_ = at_s;
}

double LoadProfile::current(double time_s, double vout) const {
  const double set = setpoint(time_s);
  if (knee_v_ <= 0.0) return set;
  const double fraction = std::clamp(vout / knee_v_, 0.0, 1.0);
  return set * fraction;
}

BuckPlant::BuckPlant(const PlantParams& params, const LoadProfile& load) : params_(params), load_(load) {
  drive_.fill(Drive::kOff);
}

void BuckPlant::set_drive(int phase, bool pwm, bool enable) {
  if (!enable) {
    drive_[phase] = Drive::kOff;
  } else {
    drive_[phase] = pwm ? Drive::kHigh : Drive::kLow;
  }
}

void BuckPlant::set_state(double vcap, double phase_current) {
  vcap_ = vcap;
  for (int phase = 0; phase < params_.phases; ++phase) current_[phase] = phase_current;
}

double BuckPlant::node_voltage(Drive drive, double current) const {
  switch (drive) {
    case Drive::kHigh:
      return params_.vin;
    case Drive::kLow:
      return 0.0;
    case Drive::kOff:
      if (current > 0.0) return -kDiodeDrop;
      if (current < 0.0) return params_.vin + kDiodeDrop;
      return 0.0;
  }
  return 0.0;
}

double BuckPlant::switch_voltage(int phase) const { return node_voltage(drive_[phase], current_[phase]); }

double BuckPlant::total_current() const {
  double total = 0.0;
  for (int phase = 0; phase < params_.phases; ++phase) total += current_[phase];
  return total;
}

double BuckPlant::vout() const { return vcap_ + params_.esr * (total_current() - load_now_); }

void BuckPlant::advance_to(uint64_t time_ps) {
  if (time_ps <= time_ps_) return;
  const double start_s = time_ps_ * kPsToS;
  const double span_s = (time_ps - time_ps_) * kPsToS;
  const int substeps = std::max(1, static_cast<int>(std::ceil(span_s / kMaxSubstepS - 1e-9)));
  const double length_s = span_s / substeps;
  for (int index = 0; index < substeps; ++index) step(start_s + index * length_s, length_s);
  time_ps_ = time_ps;
}

void BuckPlant::step(double start_s, double length_s) {
  const int phases = params_.phases;
  const double inverse_l = 1.0 / params_.inductance;
  const double inverse_c = 1.0 / params_.capacitance;

  // Freeze each off phase's node voltage on its current sign at the step start
  std::array<double, kMaxPhases> node{};
  std::array<bool, kMaxPhases> held{};
  for (int phase = 0; phase < phases; ++phase) {
    node[phase] = node_voltage(drive_[phase], current_[phase]);
    held[phase] = drive_[phase] == Drive::kOff && current_[phase] == 0.0;
  }

  auto derivatives = [&](double time_s, const std::array<double, kMaxPhases>& current, double vcap,
                         std::array<double, kMaxPhases>& di, double& dv, double& load) {
    double total = 0.0;
    for (int phase = 0; phase < phases; ++phase) total += current[phase];
    load = load_.current(time_s, vcap);
    const double vout = vcap + params_.esr * (total - load);
    for (int phase = 0; phase < phases; ++phase) {
      di[phase] = held[phase] ? 0.0 : (node[phase] - params_.resistance[phase] * current[phase] - vout) * inverse_l;
    }
    dv = (total - load) * inverse_c;
  };

  // Heun step
  std::array<double, kMaxPhases> di1{}, di2{}, trial{};
  double dv1 = 0.0, dv2 = 0.0, load1 = 0.0, load2 = 0.0;
  derivatives(start_s, current_, vcap_, di1, dv1, load1);
  for (int phase = 0; phase < phases; ++phase) trial[phase] = current_[phase] + length_s * di1[phase];
  const double vtrial = vcap_ + length_s * dv1;
  derivatives(start_s + length_s, trial, vtrial, di2, dv2, load2);

  for (int phase = 0; phase < phases; ++phase) {
    const double before = current_[phase];
    double after = before + 0.5 * length_s * (di1[phase] + di2[phase]);

    // Body diodes block reverse flow, so an off phase stops at zero
    if (drive_[phase] == Drive::kOff && !held[phase] && ((before > 0.0 && after <= 0.0) || (before < 0.0 && after >= 0.0))) {
      after = 0.0;
    }
    charge_[phase] += 0.5 * (before + after) * length_s;
    current_[phase] = after;
  }
  vcap_ += 0.5 * length_s * (dv1 + dv2);
  load_now_ = load_.current(start_s + length_s, vcap_);
}

}  // namespace mrt::sim
