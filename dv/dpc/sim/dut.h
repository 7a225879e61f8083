// Design under test behind a plain pin interface
#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <stdexcept>
#include <string>

namespace dpc::sim {

constexpr int kMaxDomains = 4;
constexpr uint64_t kClockPeriodPs = 2500;
constexpr uint64_t kHalfPeriodPs = kClockPeriodPs / 2;
constexpr uint32_t kVoltMax = 4095;
constexpr uint32_t kCapNone = 255;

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
  std::array<bool, kMaxDomains> sns_valid{};
  std::array<uint32_t, kMaxDomains> sns_volt{};
  std::array<uint32_t, kMaxDomains> vr_ref{};
  std::array<bool, kMaxDomains> tel_valid{};
  std::array<uint32_t, kMaxDomains> tel_volt{};
  std::array<uint32_t, kMaxDomains> tel_cur{};
};

struct DutOutputs {
  uint32_t prdata = 0;
  bool pready = false;
  bool pslverr = false;
  std::array<uint32_t, kMaxDomains> thr_level{};
  std::array<bool, kMaxDomains> vr_boost{};
  std::array<uint32_t, kMaxDomains> cap_value{kCapNone, kCapNone, kCapNone, kCapNone};
  std::array<bool, kMaxDomains> cap_update{};
  bool prochot_n = true;
  bool irq = false;
};

struct DutConfig {
  int domains = 4;
  bool rand_init = false;
  uint64_t rand_init_seed = 0;
  std::string vcd_path;
};

class Dut {
 public:
  virtual ~Dut() = default;
  virtual void eval(const DutInputs& inputs, DutOutputs& outputs, uint64_t time_ps) = 0;
  virtual void finish() = 0;
  virtual int domains() const = 0;

  // True once an assertion, $stop or $finish in the design has ended the run
  virtual bool stopped() const = 0;
};

class DesignStopped : public std::runtime_error {
 public:
  explicit DesignStopped(const std::string& what) : std::runtime_error(what) {}
};

// Returns nullptr and a reason when this binary has no such build
std::unique_ptr<Dut> make_dut(const DutConfig& config, std::string& reason);
std::string dut_build_info();
std::string dut_builds();

// One factory per verilated domain count
std::unique_ptr<Dut> make_dut_d4(const DutConfig& config);
std::unique_ptr<Dut> make_dut_d1(const DutConfig& config);

}  // namespace dpc::sim
