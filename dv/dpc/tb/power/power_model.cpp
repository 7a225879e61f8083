// Power meter reference model

#include "power_model.h"

#include <algorithm>

namespace mrt::dpc::tb {

namespace {

constexpr uint64_t kLow = 0xFFFFFFFFULL;

}  // namespace

PowerModel::PowerModel(int domains) : domains_(domains), jobs_(domains + 3) { clear_all(); }

void PowerModel::clear_all() {
  out_ = PowerOutputs{};
  domain_.fill(Domain{});
  pkg_power_ = 0;
  energy_ = 0;
  long_avg_ = 0;
  short_avg_ = 0;
  cur_avg_.fill(0);
  busy_ = false;
  issue_ = false;
  issue_job_ = 0;
  snap_power_ = 0;
  snap_cur_.fill(0);
  snap_hold_.fill(false);
  snap_k_.fill(0);
  stage1_ = stage2_ = stage3_ = Job{};
  copy_ = false;
}

void PowerModel::clear_domain(int d) {
  domain_[d] = Domain{};
  out_.volt[d] = 0;
  out_.current[d] = 0;
  out_.power[d] = 0;
  out_.stale[d] = false;
  out_.cur_trip[d] = false;
  out_.log[3 * d] = false;
  out_.log[3 * d + 1] = false;
  out_.log[3 * d + 2] = false;
  cur_avg_[d] = 0;
  out_.cur_avg_copy[d] = 0;
}

// Live value of a job, and the value that it moves toward
uint64_t PowerModel::live(int job) const {
  if (job == 0) return energy_;
  if (job == 1) return long_avg_;
  if (job == 2) return short_avg_;
  return cur_avg_[job - 3];
}

uint64_t PowerModel::input(int job) const {
  if (job == 0) return snap_power_;
  if (job <= 2) return static_cast<uint64_t>(snap_power_) << 20;
  return static_cast<uint64_t>(snap_cur_[job - 3]) << 20;
}

void PowerModel::write(int job, uint64_t value) {
  if (job == 0) {
    energy_ = value;
  } else if (job == 1) {
    long_avg_ = value & ((1ULL << 46) - 1);
  } else if (job == 2) {
    short_avg_ = value & ((1ULL << 46) - 1);
  } else if (!snap_hold_[job - 3]) {
    cur_avg_[job - 3] = value & kLow;
  }
}

void PowerModel::step(const PowerInputs& in) {
  if (!in.enable) {
    clear_all();
    return;
  }
  const PowerOutputs before = out_;

  // Package sum and trip, from the values of this cycle
  uint32_t sum = 0;
  for (int d = 0; d < domains_; ++d) {
    if (!((in.mask >> d) & 1U)) continue;
    sum += before.stale[d] ? in.settings[d].stale_power : before.power[d];
  }
  const bool pkg_trip = pkg_power_ > in.peak_power;
  out_.log[3 * domains_] = pkg_trip && !before.pkg_trip;
  out_.pkg_trip = pkg_trip;

  // Engine: later stages first, each from the state at the start of the cycle
  const bool start = in.us_tick && !busy_;
  if (in.us_tick && busy_) ++ignored_;
  out_.avg_done = copy_;
  if (copy_) {
    out_.pkg_power_copy = snap_power_;
    out_.energy_copy = energy_;
    out_.long_copy = static_cast<uint32_t>(long_avg_ >> 20);
    out_.short_copy = static_cast<uint32_t>(short_avg_ >> 20);
    for (int d = 0; d < domains_; ++d) out_.cur_avg_copy[d] = static_cast<uint32_t>(cur_avg_[d] >> 20);
    ++updates_;
  }
  const bool copy_next = stage3_.valid && stage3_.index == jobs_ - 1;
  if (stage3_.valid) {
    const uint64_t high = ((live(stage3_.index) >> 32) + stage3_.step_high + stage3_.carry) & kLow;
    write(stage3_.index, (high << 32) | stage3_.sum_low);
  }
  Job next3;
  if (stage2_.valid) {
    const uint32_t k = stage2_.index == 0 ? 0 : snap_k_[stage2_.index];
    const uint64_t step = static_cast<uint64_t>(static_cast<int64_t>(stage2_.diff) >> k);
    const uint64_t low = (live(stage2_.index) & kLow) + (step & kLow);
    next3.valid = true;
    next3.index = stage2_.index;
    next3.sum_low = static_cast<uint32_t>(low & kLow);
    next3.carry = static_cast<uint32_t>(low >> 32);
    next3.step_high = static_cast<uint32_t>(step >> 32);
  }
  Job next2;
  if (stage1_.valid) {
    const uint64_t sub = stage1_.index == 0 ? 0 : live(stage1_.index);
    const uint64_t high = ((input(stage1_.index) >> 32) - (sub >> 32) - stage1_.carry) & kLow;
    next2.valid = true;
    next2.index = stage1_.index;
    next2.diff = (high << 32) | (stage1_.diff & kLow);
  }
  Job next1;
  if (issue_) {
    const uint64_t sub = issue_job_ == 0 ? 0 : live(issue_job_);
    const uint64_t low = (input(issue_job_) & kLow) - (sub & kLow);
    next1.valid = true;
    next1.index = issue_job_;
    next1.diff = low & kLow;
    next1.carry = (input(issue_job_) & kLow) < (sub & kLow) ? 1 : 0;
  }
  if (start) {
    snap_power_ = pkg_power_;
    for (int d = 0; d < domains_; ++d) {
      snap_cur_[d] = before.current[d];
      snap_hold_[d] = before.stale[d];
      snap_k_[3 + d] = std::min<uint32_t>(in.settings[d].cur_avg_k, 20);
    }
    snap_k_[1] = std::min<uint32_t>(in.long_avg_k, 20);
    snap_k_[2] = std::min<uint32_t>(in.short_avg_k, 20);
    issue_ = true;
    issue_job_ = 0;
    busy_ = true;
  } else if (issue_) {
    issue_ = issue_job_ != jobs_ - 1;
    issue_job_ = issue_ ? issue_job_ + 1 : 0;
  }
  if (copy_ && !start) busy_ = false;
  stage3_ = next3;
  stage2_ = next2;
  stage1_ = next1;
  copy_ = copy_next;
  pkg_power_ = sum;

  // Domains
  for (int d = 0; d < domains_; ++d) {
    Domain& dom = domain_[d];
    const MeterSettings& s = in.settings[d];
    const bool valid3 = dom.valid3;
    if (valid3) out_.power[d] = before.volt[d] * before.current[d];
    bool stale = before.stale[d];
    if (valid3) {
      stale = false;
    } else if (s.telem_timeout != 0 && dom.silence + 1 >= s.telem_timeout) {
      stale = true;
    }
    dom.silence = valid3 ? 0 : std::min<uint32_t>(dom.silence + 1, 65535);
    out_.stale[d] = stale;
    out_.log[3 * d] = stale && !before.stale[d];
    out_.log[3 * d + 1] = !stale && before.stale[d];
    const bool trip = before.current[d] > s.peak_current && !stale;
    out_.log[3 * d + 2] = trip && !before.cur_trip[d];
    out_.cur_trip[d] = trip;

    dom.valid3 = dom.valid2;
    if (dom.valid2) {
      out_.volt[d] = static_cast<uint32_t>(std::clamp<int64_t>(dom.volt_product >> 11, 0, 4095));
      out_.current[d] = static_cast<uint32_t>(std::clamp<int64_t>(dom.cur_product >> 11, 0, 4095));
    }
    dom.valid2 = dom.valid1;
    if (dom.valid1) {
      dom.volt_product = (static_cast<int64_t>(dom.volt_raw) + s.volt_offset) * static_cast<int64_t>(s.volt_gain);
      dom.cur_product = (static_cast<int64_t>(dom.cur_raw) + s.cur_offset) * static_cast<int64_t>(s.cur_gain);
    }
    dom.valid1 = in.tel_valid[d];
    if (in.tel_valid[d]) {
      dom.volt_raw = in.tel_volt[d];
      dom.cur_raw = in.tel_cur[d];
    }
  }

  // Masked domains, whose job in flight is cancelled
  for (int d = 0; d < domains_; ++d) {
    if ((in.mask >> d) & 1U) continue;
    if (busy_ && !snap_hold_[d]) ++cancelled_;
    clear_domain(d);
    snap_hold_[d] = true;
  }
}

}  // namespace mrt::dpc::tb
