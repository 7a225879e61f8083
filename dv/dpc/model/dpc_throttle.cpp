// Droop and power controller throttle arbiter

#include <algorithm>

#include "dpc_state.h"

namespace dpc {

void reset_throttle_domain(ThrottleDomain& domain) { domain = ThrottleDomain(); }

void throttle_edge(const ModelState& current, const CycleView& view, ModelState& next) {
  const ThrottleState& now = current.throttle;
  ThrottleState& after = next.throttle;
  const PowerState& power = current.power;
  bool prochot_request = false;

  for (int domain = 0; domain < view.num_domains; ++domain) {
    const ThrottleDomain& state = now.domain[domain];
    ThrottleDomain& result = after.domain[domain];
    if (!view.active[domain]) {
      reset_throttle_domain(result);
      continue;
    }
    const ThrottleSettings& settings = current.settings.throttle[domain];
    const PowerDomain& meter = power.domain[domain];
    const SenseDomain& sense = current.sense[domain];
    const int droop = current.droop[domain].level;
    const bool current_trip = meter.cur_trip && !meter.stale;

    // Take the largest request
    int request = current.settings.force[domain];
    if (droop > 0) request = std::max<int>(request, settings.action_level[droop - 1]);
    if (power.package_trip) request = std::max<int>(request, settings.pkg_trip_level);
    if (current_trip) request = std::max<int>(request, settings.cur_trip_level);
    if (meter.stale) request = std::max<int>(request, settings.stale_level);
    if (sense.lost || sense.stuck) request = std::max<int>(request, settings.blind_level);

    // Hold, then release one level per interval
    if (request >= state.level) {
      result.level = request;
      result.hold = settings.hold_time;
      result.release = 0;
    } else if (state.hold != 0) {
      result.hold = state.hold - 1;
      result.release = 0;
    } else if (state.release + 1 >= settings.release_time) {
      result.level = state.level - 1;
      result.release = 0;
    } else {
      result.release = state.release + 1;
    }

    // Follow the droop level with the boost request
    result.boost = droop > 0 && settings.action_boost[droop - 1];

    // Collect the PROCHOT requests
    if (droop > 0 && settings.action_prochot[droop - 1]) prochot_request = true;
    if (power.package_trip && settings.pkg_trip_prochot) prochot_request = true;
    if (current_trip && settings.cur_trip_prochot) prochot_request = true;
    if (current.limiter.floor[domain]) prochot_request = true;
  }

  // Stretch PROCHOT to its minimum time
  if (!current.settings.global.enable) {
    after.prochot = false;
    after.prochot_count = 0;
  } else if (prochot_request) {
    after.prochot = true;
    after.prochot_count = current.settings.global.prochot_min;
  } else {
    after.prochot = now.prochot && now.prochot_count > 1;
    after.prochot_count = now.prochot_count ? now.prochot_count - 1 : 0;
  }
}

}  // namespace dpc
