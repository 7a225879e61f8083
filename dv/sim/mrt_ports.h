// Port sample exchanged between the bench and its checkers
#pragma once

#include <array>
#include <cstdint>

namespace mrt {

constexpr int kNumPhases = 8;
constexpr int kNumLines = 9;

// Every top-level port as it is just before a clk_i rising edge, so the
// inputs are the values that edge registers and the outputs are the values
// that the previous edge produced.
struct PortSample {
  uint64_t cycle = 0;
  uint64_t time_ps = 0;
  bool rst_n = false;

  // APB
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;

  // Samplers
  bool adc_valid = false;
  int adc_sample = 0;
  bool isns_valid = false;
  std::array<uint32_t, kNumPhases> isns_sample{};
  bool vin_valid = false;
  uint32_t vin_sample = 0;
  bool temp_valid = false;
  int temp_sample = 0;

  // Outputs
  uint32_t dac_code = 0;
  uint32_t pwm = 0;
  uint32_t ps_en = 0;
  std::array<uint32_t, kNumLines> trim{};
  std::array<uint32_t, kNumPhases> tap{};
  uint32_t launch = 0;
  uint32_t eop = 0;
  uint32_t ring_en = 0;
  bool pgood = false;
  bool fault_alert = false;
  bool irq = false;
};

// An edge of one power-stage PWM output at its exact time
struct PwmEdge {
  int phase = 0;
  bool rising = false;
  uint64_t time_ps = 0;
  uint64_t cycle = 0;
};

// Anything that watches the ports implements this
class PortObserver {
 public:
  virtual ~PortObserver() = default;
  virtual void on_edge(const PortSample& sample) = 0;
  virtual void on_pwm(const PwmEdge& edge) = 0;
};

}  // namespace mrt
