// Droop and power controller limiter

#include <algorithm>

#include "dpc_state.h"

namespace dpc {

namespace {

void reset_limiter_domain(LimiterState& limiter, int domain) {
  limiter.cap[domain] = 255;
  limiter.rise[domain] = 255;
  limiter.cap_update[domain] = false;
  limiter.integrator[2 + domain] = kIntegratorNone;
  limiter.floor_count[domain] = 0;
  limiter.floor[domain] = false;
  limiter.floor_loop[domain] = 0;
  limiter.floor_rose[domain] = false;
}

}  // namespace

void reset_limiter(LimiterState& limiter) {
  limiter = LimiterState();
  for (int loop = 0; loop < kMaxLoops; ++loop) limiter.integrator[loop] = kIntegratorNone;
  for (int domain = 0; domain < kMaxDomains; ++domain) reset_limiter_domain(limiter, domain);
  limiter.package_cap = 255;
  limiter.package_rise = 255;
  limiter.pass_step = -1;
}

void limiter_edge(const ModelState& current, const CycleView& view, ModelState& next) {
  const LimiterState& now = current.limiter;
  LimiterState& after = next.limiter;
  if (!current.settings.global.enable) {
    reset_limiter(after);
    return;
  }
  const Settings& settings = current.settings;
  const PackageLimitSettings& package = settings.package_limit;
  const PowerState& power = current.power;
  const int domains = view.num_domains;
  const int loops = domains + 2;
  const int last_step = 2 * loops + 5;

  after.apply = false;
  for (int domain = 0; domain < kMaxDomains; ++domain) {
    after.cap_update[domain] = false;
    after.floor_rose[domain] = false;
  }

  // Step the running pass
  if (now.pass_step >= 0) {
    const int step = now.pass_step;
    after.pass_step = step < last_step ? step + 1 : -1;

    // Sample the stale flags and the mask in the tick cycle
    if (step == 0) {
      after.any_stale = false;
      for (int domain = 0; domain < domains; ++domain) {
        after.stale[domain] = power.domain[domain].stale;
        after.unmasked[domain] = view.active[domain];
        if (power.domain[domain].stale) after.any_stale = true;
      }
    }

    // Run one loop through the PI engine
    if (step >= 1 && step <= loops) {
      const int loop = step - 1;
      if (loop == 0) {
        after.loop[0] = pi_step(package.long_limit, power.long_copy, package.long_gains, now.integrator[0]);
      } else if (loop == 1) {
        after.loop[1] = pi_step(package.short_limit, power.short_copy, package.short_gains, now.integrator[1]);
      } else {
        const int domain = loop - 2;
        const DomainLimitSettings& limit = settings.domain_limit[domain];
        after.loop[loop] = pi_step(limit.cur_limit, power.domain[domain].current_average_copy, limit.cur_gains, now.integrator[loop]);
      }
    }

    // Register the package cap and its rate limit
    if (step == 7) {
      const uint32_t raised = std::min<uint32_t>(255, now.package_cap + package.raise_step);
      after.package_rise = static_cast<uint16_t>(raised);
      after.package_cap = static_cast<uint8_t>(std::min<uint32_t>({static_cast<uint32_t>(now.loop[0].output),
                                                                     static_cast<uint32_t>(now.loop[1].output), raised}));
    }

    // Register the domain caps with their rate limits, and follow the floor
    if (step == loops + 5) {
      for (int domain = 0; domain < domains; ++domain) {
        if (!now.unmasked[domain] || !view.active[domain]) continue;
        const DomainLimitSettings& limit = settings.domain_limit[domain];
        const LoopResult& own = now.loop[2 + domain];
        uint32_t bound = std::min<uint32_t>({now.package_cap, static_cast<uint32_t>(own.output), limit.sw_max});
        if (now.stale[domain]) bound = std::min<uint32_t>(bound, limit.failsafe_cap);
        const uint8_t cap = next_cap(now.cap[domain], bound, package.raise_step, limit.cap_floor);
        after.cap[domain] = cap;
        after.rise[domain] = static_cast<uint16_t>(std::min<uint32_t>(255, now.cap[domain] + package.raise_step));
        after.cap_update[domain] = cap != now.cap[domain];

        int binding = 2 + domain;
        if (!(own.output < now.loop[0].output && own.output < now.loop[1].output)) binding = now.loop[1].output < now.loop[0].output ? 1 : 0;
        const bool qualifies = !now.stale[domain] && cap == limit.cap_floor && now.loop[binding].error < 0;
        after.floor_count[domain] = qualifies ? std::min<uint32_t>(now.floor_count[domain] + 1, 255) : 0;
        if (!now.floor[domain]) {
          if (qualifies && package.floor_ticks != 0 && after.floor_count[domain] >= package.floor_ticks) {
            after.floor[domain] = true;
            after.floor_loop[domain] = binding;
            after.floor_rose[domain] = true;
          }
        } else if (now.loop[now.floor_loop[domain]].error > 0 || now.stale[domain]) {
          after.floor[domain] = false;
          after.floor_count[domain] = 0;
        }
      }
    }

    // Write back one integrator
    if (step >= loops + 6 && step < 2 * loops + 6) {
      const int loop = step - loops - 6;
      const bool package_loop = loop < 2;
      const int domain = loop - 2;
      if (package_loop || (now.unmasked[domain] && view.active[domain])) {
        const uint32_t applied = package_loop ? now.package_cap : now.cap[domain];
        const uint32_t rise = package_loop ? now.package_rise : now.rise[domain];
        const bool held = package_loop ? now.any_stale : now.stale[domain];
        after.integrator[loop] = anti_windup(now.loop[loop], applied, rise, package.raise_step, now.integrator[loop], held);
      }
    }
  }

  // Count the average updates into control ticks
  if (power.averages_done) {
    const bool restart = now.tick_count >= package.ctl_period_m1;
    after.tick_count = restart ? 0 : now.tick_count + 1;
    const bool busy = now.pass_step >= 0 && now.pass_step < last_step;
    if (restart && !busy) {
      after.apply = true;
      after.pass_step = 0;
    }
  }

  // Clear the masked domains
  for (int domain = 0; domain < domains; ++domain) {
    if (!view.active[domain]) reset_limiter_domain(after, domain);
  }
}

}  // namespace dpc
