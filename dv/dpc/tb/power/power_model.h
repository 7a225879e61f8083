// Power meter reference model, from the power meter's specification

#pragma once

#include <array>
#include <cstdint>

namespace mrt::dpc::tb {

constexpr int kMaxDomains = 4;
constexpr int kMaxRequests = 3 * kMaxDomains + 1;

struct MeterSettings {
  int32_t volt_offset = 0;
  uint32_t volt_gain = 2048;
  int32_t cur_offset = 0;
  uint32_t cur_gain = 2048;
  uint32_t peak_current = 4095;
  uint32_t telem_timeout = 0;
  uint32_t stale_power = 0;
  uint32_t cur_avg_k = 8;
};

struct PowerInputs {
  bool enable = false;
  uint32_t mask = 0;
  uint32_t now = 0;
  bool us_tick = false;
  std::array<bool, kMaxDomains> tel_valid{};
  std::array<uint32_t, kMaxDomains> tel_volt{};
  std::array<uint32_t, kMaxDomains> tel_cur{};
  std::array<MeterSettings, kMaxDomains> settings{};
  uint32_t peak_power = 0x3FFFFFF;
  uint32_t long_avg_k = 16;
  uint32_t short_avg_k = 10;
};

struct PowerOutputs {
  std::array<uint32_t, kMaxDomains> volt{};
  std::array<uint32_t, kMaxDomains> current{};
  std::array<uint32_t, kMaxDomains> power{};
  std::array<bool, kMaxDomains> stale{};
  std::array<bool, kMaxDomains> cur_trip{};
  bool pkg_trip = false;
  uint32_t pkg_power_copy = 0;
  uint64_t energy_copy = 0;
  uint32_t long_copy = 0;
  uint32_t short_copy = 0;
  std::array<uint32_t, kMaxDomains> cur_avg_copy{};
  bool avg_done = false;
  // Lost, returned and current trip of each domain, then the package trip
  std::array<bool, kMaxRequests> log{};
};

class PowerModel {
 public:
  explicit PowerModel(int domains);

  void step(const PowerInputs& in);
  const PowerOutputs& outputs() const { return out_; }

  // Internal values, for the cases' own checks
  uint32_t pkg_power() const { return pkg_power_; }
  uint64_t updates() const { return updates_; }
  uint64_t ignored_ticks() const { return ignored_; }
  uint64_t cancelled_jobs() const { return cancelled_; }

 private:
  struct Domain {
    bool valid1 = false;
    uint32_t volt_raw = 0;
    uint32_t cur_raw = 0;
    bool valid2 = false;
    int64_t volt_product = 0;
    int64_t cur_product = 0;
    bool valid3 = false;
    uint32_t silence = 0;
  };
  struct Job {
    bool valid = false;
    int index = 0;
    uint64_t diff = 0;
    uint32_t carry = 0;
    uint32_t sum_low = 0;
    uint32_t step_high = 0;
  };

  void clear_all();
  void clear_domain(int domain);
  uint64_t live(int job) const;
  uint64_t input(int job) const;
  void write(int job, uint64_t value);

  int domains_;
  int jobs_;
  PowerOutputs out_;
  std::array<Domain, kMaxDomains> domain_{};
  uint32_t pkg_power_ = 0;
  uint64_t energy_ = 0;
  uint64_t long_avg_ = 0;
  uint64_t short_avg_ = 0;
  uint64_t cancelled_ = 0;
  std::array<uint64_t, kMaxDomains> cur_avg_{};
  bool busy_ = false;
  bool issue_ = false;
  int issue_job_ = 0;
  uint32_t snap_power_ = 0;
  std::array<uint32_t, kMaxDomains> snap_cur_{};
  std::array<bool, kMaxDomains> snap_hold_{};
  std::array<uint32_t, kMaxDomains + 3> snap_k_{};
  Job stage1_;
  Job stage2_;
  Job stage3_;
  bool copy_ = false;
  uint64_t updates_ = 0;
  uint64_t ignored_ = 0;
};

}  // namespace mrt::dpc::tb
