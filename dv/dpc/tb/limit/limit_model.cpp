// Limiter reference model

#include "limit_model.h"

#include <algorithm>

namespace mrt::dpc::tb {

namespace {

constexpr int64_t kIntegratorMax = (1LL << 24) - 1;
constexpr int64_t kIntegratorReset = 255LL << 16;

int64_t clip(int64_t value, int64_t low, int64_t high) { return std::min(std::max(value, low), high); }

// Arithmetic shift right, rounding toward minus infinity
int64_t shift_down(int64_t value, uint32_t shift) { return value >> shift; }

uint32_t clip_cap(int64_t out) { return static_cast<uint32_t>(clip(out, 0, 255)); }

uint32_t raise_bound(uint32_t cap, uint32_t step) { return std::min<uint32_t>(255, cap + step); }

}  // namespace

LimitModel::LimitModel(int domains) : domains_(domains), loops_(domains + 2) { clear_all(); }

void LimitModel::clear_all() {
  out_ = LimitOutputs{};
  count_ = 0;
  busy_ = false;
  step_ = 0;
  stale_.fill(false);
  in_pass_.fill(false);
  integrator_.fill(kIntegratorReset);
  stage_.fill(Stage{});
  result_.fill(Result{});
  pkg_cap_ = 255;
  pkg_rise_ = 255;
  rise_.fill(255);
  floor_count_.fill(0);
  floor_loop_.fill(0);
}

void LimitModel::clear_domain(int domain) {
  out_.cap[domain] = 255;
  rise_[domain] = 255;
  out_.update[domain] = false;
  out_.floor[domain] = false;
  out_.log[domain] = false;
  floor_count_[domain] = 0;
  floor_loop_[domain] = 0;
  integrator_[2 + domain] = kIntegratorReset;
}

void LimitModel::step(const LimitInputs& in) {
  if (!in.enable) {
    clear_all();
    return;
  }
  const LimitSettings& s = in.settings;
  const int last = 2 * loops_ + 5;
  const bool apply_now = out_.apply;
  const bool busy_now = busy_;
  const int step_now = step_;

  // Control tick
  bool tick = false;
  if (in.avg_done) {
    const bool wrap = count_ >= s.period_m1;
    count_ = wrap ? 0 : count_ + 1;
    if (wrap) {
      tick = !busy_now || step_now == last;
      if (!tick) ++skipped_;
    }
  }
  out_.apply = tick;
  if (tick) {
    busy_ = true;
    step_ = 0;
    ++passes_;
  } else if (busy_now) {
    busy_ = step_now != last;
    step_ = step_now == last ? 0 : step_now + 1;
  }

  // Stale as seen in the tick cycle
  if (apply_now) {
    for (int d = 0; d < domains_; ++d) {
      stale_[d] = in.stale[d] && ((in.mask >> d) & 1U);
      in_pass_[d] = (in.mask >> d) & 1U;
    }
  }

  auto limit_of = [&](int loop) -> int64_t {
    if (loop == 0) return s.long_limit;
    if (loop == 1) return s.short_limit;
    return s.cur_limit[loop - 2];
  };
  auto average_of = [&](int loop) -> int64_t {
    if (loop == 0) return in.long_power;
    if (loop == 1) return in.short_power;
    return in.cur_avg[loop - 2];
  };
  auto gains_of = [&](int loop) -> const LoopGains& {
    if (loop == 0) return s.long_gains;
    if (loop == 1) return s.short_gains;
    return s.cur_gains[loop - 2];
  };

  // Engine stages, each loop i in cycles T+1+i to T+5+i, from the
  // values of this cycle. Later stages first, so that each reads the
  // stage before as it was at the start of the cycle.
  std::array<bool, kMaxDomains> update_next{};
  std::array<bool, kMaxDomains> log_next{};
  if (busy_now) {
    const int i5 = step_now - 5;
    if (i5 >= 0 && i5 < loops_) {
      Result& r = result_[i5];
      r.p = stage_[i5].p;
      r.icand = stage_[i5].icand;
      r.o = shift_down(r.p + r.icand, 16);
      r.neg = stage_[i5].e < 0;
      r.pos = stage_[i5].e > 0;
    }
    const int i4 = step_now - 4;
    if (i4 >= 0 && i4 < loops_) {
      const int64_t sum = integrator_[i4] + stage_[i4].q;
      if (sum > kIntegratorMax) ++clipped_high_;
      if (sum < 0) ++clipped_low_;
      stage_[i4].icand = clip(sum, 0, kIntegratorMax);
    }
    const int i3 = step_now - 3;
    if (i3 >= 0 && i3 < loops_) stage_[i3].q = static_cast<int64_t>(gains_of(i3).ki) * stage_[i3].e;
    const int i2 = step_now - 2;
    if (i2 >= 0 && i2 < loops_) stage_[i2].p = static_cast<int64_t>(gains_of(i2).kp) * stage_[i2].e;
    const int i1 = step_now - 1;
    if (i1 >= 0 && i1 < loops_) {
      const int64_t diff = limit_of(i1) - average_of(i1);
      stage_[i1].e = clip(shift_down(diff, gains_of(i1).shift), -32768, 32767);
    }

    // Package cap
    if (step_now == 7) {
      pkg_rise_ = raise_bound(pkg_cap_, s.raise_step);
      pkg_cap_ = std::min({clip_cap(result_[0].o), clip_cap(result_[1].o), pkg_rise_});
    }

    // Domain caps and floor detection
    if (step_now == loops_ + 5) {
      const uint32_t out_long = clip_cap(result_[0].o);
      const uint32_t out_short = clip_cap(result_[1].o);
      for (int d = 0; d < domains_; ++d) {
        if (!((in.mask >> d) & 1U) || !in_pass_[d]) continue;
        const uint32_t out_cur = clip_cap(result_[2 + d].o);
        const uint32_t fail = stale_[d] ? s.failsafe_cap[d] : 255;
        const uint32_t bound = std::min({pkg_cap_, out_cur, s.sw_max[d], fail});
        const uint32_t rise = raise_bound(out_.cap[d], s.raise_step);
        const uint32_t cap = std::max(s.cap_floor[d], std::min(bound, rise));
        rise_[d] = rise;

        int binding = 0;
        if (out_cur < std::min(out_long, out_short)) {
          binding = 2 + d;
        } else if (out_short < out_long) {
          binding = 1;
        }
        const bool qualify = !stale_[d] && cap == s.cap_floor[d] && result_[binding].neg;
        const uint32_t count_next = qualify ? std::min<uint32_t>(floor_count_[d] + 1, 255) : 0;
        const bool release = out_.floor[d] && (stale_[d] || result_[floor_loop_[d]].pos);
        const bool raise = !out_.floor[d] && qualify && s.floor_ticks != 0 && count_next >= s.floor_ticks;

        update_next[d] = cap != out_.cap[d];
        out_.cap[d] = cap;
        log_next[d] = raise;
        floor_count_[d] = release ? 0 : count_next;
        if (release) {
          out_.floor[d] = false;
        } else if (raise) {
          out_.floor[d] = true;
          floor_loop_[d] = binding;
        }
      }
    }

    // Integrator write-back
    const int iw = step_now - (loops_ + 6);
    if (iw >= 0 && iw < loops_ && (iw < 2 || in_pass_[iw - 2])) {
      const uint32_t applied = iw < 2 ? pkg_cap_ : out_.cap[iw - 2];
      bool hold = false;
      if (iw < 2) {
        for (int d = 0; d < domains_; ++d) hold = hold || stale_[d];
      } else {
        hold = stale_[iw - 2];
      }
      const uint32_t target = raise_bound(applied, s.raise_step);
      const uint32_t rise = iw < 2 ? pkg_rise_ : rise_[iw - 2];
      const Result& r = result_[iw];
      if (hold) {
        ++held_;
      } else if (r.o < static_cast<int64_t>(applied)) {
        integrator_[iw] = clip((static_cast<int64_t>(applied) << 16) - r.p, 0, kIntegratorMax);
        ++tracked_;
      } else if (r.o == static_cast<int64_t>(applied) && applied < rise) {
        integrator_[iw] = r.icand;
        ++integrated_;
      } else if (r.pos) {
        integrator_[iw] = clip((static_cast<int64_t>(target) << 16) - r.p, 0, kIntegratorMax);
        ++tracked_;
        ++tracked_target_;
        if (r.o <= static_cast<int64_t>(applied)) ++tracked_at_limit_;
      } else {
        integrator_[iw] = clip((static_cast<int64_t>(applied) << 16) - r.p, 0, kIntegratorMax);
        ++tracked_;
        if (r.o > static_cast<int64_t>(applied)) ++tracked_down_;
      }
    }
  }
  out_.update = update_next;
  out_.log = log_next;

  // Masked domains
  for (int d = 0; d < domains_; ++d) {
    if (!((in.mask >> d) & 1U)) clear_domain(d);
  }
}

}  // namespace mrt::dpc::tb
