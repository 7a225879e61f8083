// Processor, package, regulator and samplers of one domain
#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "random.h"

namespace dpc::sim {

using mrt::bench::Random;


constexpr double kVoltLsb = 0.5e-3;
constexpr double kCurLsb = 0.125;
constexpr int kSubSteps = 25;

struct PlantParams {
  // Regulator: current loop of finite bandwidth into the bulk capacitance,
  // with its reference slewed and filtered
  double vid = 0.85;
  double r_ll = 1.0e-3;
  double vr_bandwidth_hz = 2.0e6;
  double ref_bandwidth_hz = 2.0e6;
  double bulk_c = 50e-6;

  // Package and die: about 100 MHz first-droop resonance, 1 mOhm peak
  // impedance, damped mostly by the die capacitance's own resistance
  double pkg_l = 1.6e-12;
  double pkg_r = 0.05e-3;
  double die_c = 1.6e-6;
  double die_esr = 0.3e-3;

  // Processor
  double leak_a = 8.0;
  double cur_tau_s = 1.0e-9;
  int cap_delay_cycles = 200;

  // Fast sense ADC
  double adc_noise_lsb = 0.7;
  int adc_latency = 2;

  // Telemetry
  int tel_period = 16;
  int tel_window = 16;
  int tel_latency = 4;
  double tel_gain = 1.0;
  double tel_offset_a = 0.0;
};

// Sample-port faults that the bench applies to one domain
struct SenseFault {
  bool lost = false;
  bool stuck_high = false;
  bool stuck_low = false;
};

class DomainPlant {
 public:
  DomainPlant(const PlantParams& params, uint64_t seed);

  // Processor demand in amperes at full clock and no cap, ramped over ramp_s
  void set_demand(double amperes, double ramp_s);
  double demand() const { return demand_target_; }

  // One clock cycle of the plant, with the controller outputs seen in it
  void step_cycle(uint32_t thr_level, uint32_t cap_value, bool cap_update);

  // Regulator reference in codes, slewed by the bench
  void set_reference_code(uint32_t code) { ref_code_ = code; }
  uint32_t reference_code() const { return ref_code_; }

  // Port values for the next edge
  bool sense_valid() const { return sense_valid_; }
  uint32_t sense_code() const { return sense_code_; }
  bool tel_valid() const { return tel_valid_; }
  uint32_t tel_volt_code() const { return tel_volt_code_; }
  uint32_t tel_cur_code() const { return tel_cur_code_; }

  SenseFault& sense_fault() { return fault_; }
  bool& telemetry_lost() { return tel_lost_; }

  // State
  double die_voltage() const { return v_die_; }
  double regulator_voltage() const { return v_vr_; }
  double package_current() const { return i_pkg_; }
  double regulator_current() const { return i_vr_; }
  double load_current() const { return i_load_; }
  double power() const { return v_vr_ * i_vr_; }
  uint32_t applied_cap() const { return cap_applied_; }
  const PlantParams& params() const { return params_; }

  // Settle every state at the present demand and reference
  void settle();

  // Die voltage at every sub-step, for the self-test
  void set_fine_trace(std::vector<double>* trace) { fine_trace_ = trace; }

 private:
  PlantParams params_;
  Random random_;

  double demand_target_ = 0.0;
  double demand_ = 0.0;
  double demand_step_ = 0.0;

  uint32_t ref_code_ = 0;
  double v_ref_lp_ = 0.0;
  double i_vr_ = 0.0;
  double v_vr_ = 0.0;
  double i_pkg_ = 0.0;
  double v_cap_ = 0.0;
  double v_die_ = 0.0;
  double i_load_ = 0.0;

  uint32_t cap_applied_ = 255;
  std::deque<std::pair<int, uint32_t>> cap_pending_;
  uint32_t level_ = 0;

  std::deque<uint32_t> adc_pipe_;
  bool sense_valid_ = false;
  uint32_t sense_code_ = 0;
  SenseFault fault_;

  std::deque<double> tel_volt_window_;
  std::deque<double> tel_cur_window_;
  int tel_phase_ = 0;
  std::deque<std::pair<int, std::pair<uint32_t, uint32_t>>> tel_pending_;
  bool tel_valid_ = false;
  uint32_t tel_volt_code_ = 0;
  uint32_t tel_cur_code_ = 0;
  bool tel_lost_ = false;
  std::vector<double>* fine_trace_ = nullptr;

  double target_load(double voltage) const;
};

// Clock fraction left by each stretch level
double stretch_factor(uint32_t level);

// Code of a voltage or current, clamped to 12 bits
uint32_t volt_code(double volts);
uint32_t cur_code(double amperes);

}  // namespace dpc::sim
