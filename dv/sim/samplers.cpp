// Error ADC, current-sense, Vin and temperature samplers

#include "samplers.h"

#include <algorithm>
#include <cmath>

namespace mrt::sim {

namespace {

constexpr uint64_t kNoiseSeedSalt = 0x6E6F697365ULL;

}  // namespace

Samplers::Samplers(const SamplerParams& params, uint64_t seed)
    : params_(params), random_(Random::mix(seed ^ kNoiseSeedSalt)) {}

int Samplers::adc_code(double vdac, double vsense, double noise_lsb) {
  const double code = std::round((vdac - vsense) / kAdcLsbV + noise_lsb);
  return static_cast<int>(std::clamp(code, static_cast<double>(kAdcMin), static_cast<double>(kAdcMax)));
}

uint32_t Samplers::isns_code(double current_a, double gain, double offset_a) {
  const double code = std::round(kIsnsZero + (gain * current_a + offset_a) / kIsnsLsbA);
  return static_cast<uint32_t>(std::clamp(code, 0.0, static_cast<double>(kIsnsMax)));
}

uint32_t Samplers::vin_code(double vin) {
  return static_cast<uint32_t>(std::clamp(std::round(vin / kVinLsbV), 0.0, static_cast<double>(kVinMax)));
}

int Samplers::temp_code(double temp_c) {
  const double code = std::round(temp_c / kTempLsbC);
  return static_cast<int>(std::clamp(code, static_cast<double>(kTempMin), static_cast<double>(kTempMax)));
}

void Samplers::drive(uint64_t edge, const BuckPlant& plant, uint32_t dac_code, double temp_c, DutInputs& inputs) {
  // Take the ADC sample now for presentation 100 ns later
  if ((edge + kAdcDelayCycles) % kAdcPeriodCycles == 0) {
    const double noise = params_.adc_noise_lsb > 0.0 ? params_.adc_noise_lsb * random_.gaussian() : 0.0;
    adc_pipe_.push_back({edge + kAdcDelayCycles, adc_code(dac_code * kDacLsbV, plant.vout(), noise)});
  }
  inputs.adc_valid = false;
  if (edge % kAdcPeriodCycles == 0 && !adc_pipe_.empty() && adc_pipe_.front().edge == edge) {
    inputs.adc_valid = true;
    inputs.adc_sample = adc_pipe_.front().code;
    adc_pipe_.pop_front();
  }

  // Current sense
  inputs.isns_valid = edge % kIsnsPeriodCycles == kIsnsOffsetCycles;
  if (inputs.isns_valid) {
    for (int phase = 0; phase < kNumPhases; ++phase) {
      const double current = phase < plant.params().phases ? plant.phase_current(phase) : 0.0;
      inputs.isns_sample[phase] = isns_code(current, params_.isns_gain[phase], params_.isns_offset_a[phase]);
    }
  }

  // Vin
  inputs.vin_valid = edge % kVinPeriodCycles == kVinOffsetCycles;
  if (inputs.vin_valid) {
    last_vin_code_ = vin_code(plant.params().vin);
    inputs.vin_sample = last_vin_code_;
  }

  // Temperature
  inputs.temp_valid = edge % kTempPeriodCycles == kTempOffsetCycles;
  if (inputs.temp_valid) inputs.temp_sample = temp_code(temp_c);
}

}  // namespace mrt::sim
