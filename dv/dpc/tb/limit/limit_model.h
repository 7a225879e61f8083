// Limiter reference model, from the limiter's specification

#pragma once

#include <array>
#include <cstdint>

namespace mrt::dpc::tb {

constexpr int kMaxDomains = 4;

struct LoopGains {
  uint32_t kp = 0;
  uint32_t ki = 0;
  uint32_t shift = 0;
};

struct LimitSettings {
  uint32_t long_limit = 0x3FFFFFF;
  LoopGains long_gains;
  uint32_t short_limit = 0x3FFFFFF;
  LoopGains short_gains;
  uint32_t period_m1 = 9;
  uint32_t raise_step = 4;
  uint32_t floor_ticks = 16;
  std::array<uint32_t, kMaxDomains> cur_limit{4095, 4095, 4095, 4095};
  std::array<LoopGains, kMaxDomains> cur_gains{};
  std::array<uint32_t, kMaxDomains> sw_max{255, 255, 255, 255};
  std::array<uint32_t, kMaxDomains> failsafe_cap{255, 255, 255, 255};
  std::array<uint32_t, kMaxDomains> cap_floor{0, 0, 0, 0};
};

// Inputs of one cycle
struct LimitInputs {
  bool enable = false;
  uint32_t mask = 0;
  uint32_t now = 0;
  LimitSettings settings;
  std::array<bool, kMaxDomains> stale{};
  uint32_t long_power = 0;
  uint32_t short_power = 0;
  std::array<uint32_t, kMaxDomains> cur_avg{};
  bool avg_done = false;
};

// Outputs visible in one cycle
struct LimitOutputs {
  bool apply = false;
  std::array<uint32_t, kMaxDomains> cap{255, 255, 255, 255};
  std::array<bool, kMaxDomains> update{};
  std::array<bool, kMaxDomains> floor{};
  std::array<bool, kMaxDomains> log{};
};

class LimitModel {
 public:
  explicit LimitModel(int domains);

  // Advance over one cycle with that cycle's inputs
  void step(const LimitInputs& in);
  const LimitOutputs& outputs() const { return out_; }

  // Event counts, for the cases' own checks
  uint64_t passes() const { return passes_; }
  uint64_t skipped() const { return skipped_; }
  uint64_t tracked() const { return tracked_; }
  uint64_t integrated() const { return integrated_; }
  uint64_t tracked_target() const { return tracked_target_; }
  uint64_t tracked_at_limit() const { return tracked_at_limit_; }
  uint64_t tracked_down() const { return tracked_down_; }
  uint64_t held() const { return held_; }
  uint64_t clipped_high() const { return clipped_high_; }
  uint64_t clipped_low() const { return clipped_low_; }

 private:
  struct Stage {
    int64_t e = 0;
    int64_t p = 0;
    int64_t q = 0;
    int64_t icand = 0;
  };
  struct Result {
    int64_t o = 0;
    int64_t p = 0;
    int64_t icand = 0;
    bool neg = false;
    bool pos = false;
  };

  void clear_all();
  void clear_domain(int domain);

  int domains_;
  int loops_;
  LimitOutputs out_;
  uint32_t count_ = 0;
  bool busy_ = false;
  int step_ = 0;
  std::array<bool, kMaxDomains> stale_{};
  std::array<bool, kMaxDomains> in_pass_{};
  std::array<int64_t, kMaxDomains + 2> integrator_{};
  std::array<Stage, kMaxDomains + 2> stage_{};
  std::array<Result, kMaxDomains + 2> result_{};
  uint32_t pkg_cap_ = 255;
  uint32_t pkg_rise_ = 255;
  std::array<uint32_t, kMaxDomains> rise_{};
  std::array<uint32_t, kMaxDomains> floor_count_{};
  std::array<int, kMaxDomains> floor_loop_{};
  uint64_t passes_ = 0;
  uint64_t skipped_ = 0;
  uint64_t tracked_ = 0;
  uint64_t integrated_ = 0;
  uint64_t tracked_target_ = 0;
  uint64_t tracked_at_limit_ = 0;
  uint64_t tracked_down_ = 0;
  uint64_t held_ = 0;
  uint64_t clipped_high_ = 0;
  uint64_t clipped_low_ = 0;
};

}  // namespace mrt::dpc::tb
