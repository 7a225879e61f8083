// Error ADC, current-sense, Vin and temperature samplers
#pragma once

#include <array>
#include <cstdint>
#include <deque>

#include "buck_plant.h"
#include "dut.h"
#include "random.h"

namespace mrt::sim {

using bench::Random;


constexpr double kAdcLsbV = 0.5e-3;
constexpr double kDacLsbV = 0.5e-3;
constexpr int kAdcMin = -512;
constexpr int kAdcMax = 511;
constexpr int kAdcPeriodCycles = 16;
constexpr int kAdcDelayCycles = 40;
constexpr double kIsnsLsbA = 0.1;
constexpr int kIsnsZero = 128;
constexpr int kIsnsMax = 1023;
constexpr int kIsnsPeriodCycles = 32;
constexpr int kIsnsOffsetCycles = 8;
constexpr double kVinLsbV = 4e-3;
constexpr int kVinMax = 4095;
constexpr int kVinPeriodCycles = 400;
constexpr int kVinOffsetCycles = 3;
constexpr double kTempLsbC = 0.125;
constexpr int kTempMin = -2048;
constexpr int kTempMax = 2047;
constexpr int kTempPeriodCycles = 4000;
constexpr int kTempOffsetCycles = 5;

// Temperature against time: a value, or a linear ramp from start to end
class TemperatureProfile {
 public:
  TemperatureProfile(double from_c, double to_c, double start_s, double over_s)
      : from_c_(from_c), to_c_(to_c), start_s_(start_s), over_s_(over_s) {}

  double at(double time_s) const {
    if (over_s_ <= 0.0 || time_s <= start_s_) return from_c_;
    if (time_s >= start_s_ + over_s_) return to_c_;
    return from_c_ + (to_c_ - from_c_) * (time_s - start_s_) / over_s_;
  }

 private:
  double from_c_;
  double to_c_;
  double start_s_;
  double over_s_;
};

struct SamplerParams {
  double adc_noise_lsb = 0.3;
  std::array<double, kMaxPhases> isns_gain{};
  std::array<double, kMaxPhases> isns_offset_a{};
};

class Samplers {
 public:
  Samplers(const SamplerParams& params, uint64_t seed);

  // Drive the sample inputs for the cycle that ends at rising edge `edge`
  void drive(uint64_t edge, const BuckPlant& plant, uint32_t dac_code, double temp_c, DutInputs& inputs);

  static int adc_code(double vdac, double vsense, double noise_lsb);
  static uint32_t isns_code(double current_a, double gain, double offset_a);
  static uint32_t vin_code(double vin);
  static int temp_code(double temp_c);

  uint32_t last_vin_code() const { return last_vin_code_; }

 private:
  struct Pending {
    uint64_t edge;
    int code;
  };

  SamplerParams params_;
  Random random_;
  std::deque<Pending> adc_pipe_;
  uint32_t last_vin_code_ = 0;
};

}  // namespace mrt::sim
