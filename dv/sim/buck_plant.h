// Multiphase buck plant
#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace mrt::sim {

constexpr int kMaxPhases = 8;
constexpr double kDiodeDrop = 0.7;
constexpr double kMaxSubstepS = 1e-9;

// Programmable load: constant, or a slewed step from one current to another
class LoadProfile {
 public:
  LoadProfile() = default;
  LoadProfile(double from_a, double to_a, double at_s, double slew_a_per_s, double knee_v);

  double setpoint(double time_s) const;

  // Start a new slewed step from wherever the setpoint is at at_s
  void move_to(double at_s, double to_a);

  // An electronic load cannot hold its current near 0 V, so below the knee
  // it draws in proportion to the voltage, like a resistor
  double current(double time_s, double vout) const;

 private:
  double from_a_ = 0.0;
  double to_a_ = 0.0;
  double at_s_ = 0.0;
  double slew_a_per_s_ = 1e9;
  double knee_v_ = 0.4;
};

struct PlantParams {
  int phases = 8;
  double vin = 12.0;
  double inductance = 150e-9;
  std::array<double, kMaxPhases> resistance{};
  double capacitance = 3e-3;
  double esr = 0.3e-3;
};

class BuckPlant {
 public:
  BuckPlant(const PlantParams& params, const LoadProfile& load);

  void set_drive(int phase, bool pwm, bool enable);
  void advance_to(uint64_t time_ps);
  void set_state(double vcap, double phase_current);
  void set_phase_current(int phase, double current) { current_[phase] = current; }

  uint64_t time_ps() const { return time_ps_; }
  double vout() const;
  double vcap() const { return vcap_; }
  double phase_current(int phase) const { return current_[phase]; }
  double total_current() const;
  double load_current() const { return load_now_; }
  double charge(int phase) const { return charge_[phase]; }
  double switch_voltage(int phase) const;
  const PlantParams& params() const { return params_; }
  const LoadProfile& load() const { return load_; }
  void move_load(double at_s, double to_a) { load_.move_to(at_s, to_a); }

 private:
  enum class Drive { kHigh, kLow, kOff };

  PlantParams params_;
  LoadProfile load_;
  uint64_t time_ps_ = 0;
  double vcap_ = 0.0;
  double load_now_ = 0.0;
  std::array<double, kMaxPhases> current_{};
  std::array<double, kMaxPhases> charge_{};
  std::array<Drive, kMaxPhases> drive_{};

  double node_voltage(Drive drive, double current) const;
  void step(double start_s, double length_s);
};

}  // namespace mrt::sim
