// Design under test behind a plain pin interface
#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "mrt_ports.h"

namespace mrt::sim {

struct DutInputs {
  bool clk = false;
  bool rst_n = false;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
  uint32_t pprot = 0;
  bool adc_valid = false;
  int adc_sample = 0;
  bool isns_valid = false;
  std::array<uint32_t, kNumPhases> isns_sample{};
  bool vin_valid = false;
  uint32_t vin_sample = 0;
  bool temp_valid = false;
  int temp_sample = 0;
  uint32_t eop = 0;
  uint32_t ring_clk = 0;
};

struct DutOutputs {
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
  uint32_t dac_code = 0;
  uint32_t pwm = 0;
  uint32_t ps_en = 0;
  std::array<uint32_t, kNumLines> trim{};
  std::array<uint32_t, kNumPhases> tap{};
  uint32_t launch = 0;
  uint32_t ring_en = 0;
  bool pgood = false;
  bool fault_alert = false;
  bool irq = false;
};

struct DutConfig {
  bool rand_init = false;
  uint64_t rand_init_seed = 0;
  std::string vcd_path;
  std::vector<std::string> plusargs;
};

class Dut {
 public:
  virtual ~Dut() = default;
  virtual void eval(const DutInputs& inputs, DutOutputs& outputs, uint64_t time_ps) = 0;
  virtual void finish() = 0;
  virtual bool tracing() const = 0;

  // True once an assertion, $stop or $finish in the design has ended the run
  virtual bool stopped() const = 0;
};

// Thrown when the design stops itself, so the run ends with a failure
class DesignStopped : public std::runtime_error {
 public:
  explicit DesignStopped(const std::string& what) : std::runtime_error(what) {}
};

// Returns nullptr and a reason when this binary has no RTL linked
std::unique_ptr<Dut> make_dut(const DutConfig& config, std::string& reason);

// Build description printed with every run
std::string dut_build_info();
bool dut_tracking_enabled();
bool dut_shedding_enabled();

}  // namespace mrt::sim
