// Droop and power controller reference model
#pragma once

#include <cstdint>
#include <memory>
#include <vector>

namespace dpc {

constexpr int kMaxDomains = 4;

// Inputs as sampled at one rising edge of clk_i
struct Pins {
  bool rst_n = false;
  bool psel = false, penable = false, pwrite = false;
  uint32_t paddr = 0, pwdata = 0;
  uint8_t pstrb = 0;
  bool sns_valid[kMaxDomains] = {};
  uint16_t sns_volt[kMaxDomains] = {};
  uint16_t vr_ref[kMaxDomains] = {};
  bool tel_valid[kMaxDomains] = {};
  uint16_t tel_volt[kMaxDomains] = {};
  uint16_t tel_cur[kMaxDomains] = {};
};

// Outputs after that edge (what the top's ports show in the next cycle)
struct Outs {
  uint32_t prdata = 0;
  bool pready = false, pslverr = false;
  uint8_t thr_level[kMaxDomains] = {};
  bool vr_boost[kMaxDomains] = {};
  uint8_t cap_value[kMaxDomains] = {255, 255, 255, 255};
  bool cap_update[kMaxDomains] = {};
  bool prochot_n = true, irq = false;
};

// Log causes, as the package numbers them
enum Cause : uint8_t {
  kCauseNone = 0,
  kCauseDroop = 1,
  kCausePkgPower = 2,
  kCauseDomCurrent = 3,
  kCauseCapFloor = 4,
  kCauseSenseLost = 5,
  kCauseSenseStuck = 6,
  kCauseTelemLost = 7,
  kCauseTelemReturned = 8,
};

// One entry that the log wrote, with the cycle in which the log first holds it
struct LogRecord {
  uint64_t cycle = 0;
  uint32_t time_stamp = 0;
  uint32_t duration = 0;
  uint8_t cause = kCauseNone;
  uint8_t domain = 0;
  uint8_t level = 0;
  int16_t deficit = 0;
};

struct ModelState;

class Model {
 public:
  explicit Model(int num_domains);
  ~Model();
  Model(const Model&) = delete;
  Model& operator=(const Model&) = delete;

  void async_reset();
  void edge(const Pins& pins);
  const Outs& outs() const;

  // Entries written to the log since reset, in order; the live energy
  // counter; the detector level that the throttle sees; the number of the
  // cycle after the last edge, counted from 0 in the first cycle out of reset
  const std::vector<LogRecord>& log() const;
  uint64_t energy() const;
  int detector_level(int domain) const;
  uint64_t cycles() const;

  // Further read-only views for directed checks
  int num_domains() const;
  bool in_reset() const;
  bool enabled() const;
  uint32_t now() const;
  int64_t deficit(int domain) const;
  uint32_t domain_power(int domain) const;
  uint32_t package_power() const;
  uint64_t long_average() const;
  uint64_t short_average() const;
  uint64_t current_average(int domain) const;
  int64_t integrator(int loop) const;
  bool telemetry_stale(int domain) const;
  bool sense_lost(int domain) const;
  uint32_t log_drops() const;
  uint32_t read_register(uint32_t address) const;

  const ModelState& state() const;

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
};

}  // namespace dpc
