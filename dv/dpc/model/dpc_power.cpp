// Droop and power controller power meter

#include <algorithm>

#include "dpc_state.h"

namespace dpc {

void reset_power_domain(PowerDomain& domain) { domain = PowerDomain(); }

void reset_power(PowerState& power) { power = PowerState(); }

void power_edge(const ModelState& current, const Pins& pins, const CycleView& view, ModelState& next) {
  const PowerState& now = current.power;
  PowerState& after = next.power;
  if (!current.settings.global.enable) {
    reset_power(after);
    return;
  }
  const Settings& settings = current.settings;

  for (int domain = 0; domain < view.num_domains; ++domain) {
    const PowerDomain& state = now.domain[domain];
    PowerDomain& result = after.domain[domain];
    if (!view.active[domain]) continue;
    const MeterSettings& meter = settings.meter[domain];

    // Move the sample pipeline
    result.valid1 = pins.tel_valid[domain];
    if (pins.tel_valid[domain]) {
      result.raw_volt = pins.tel_volt[domain] & 0xFFF;
      result.raw_current = pins.tel_cur[domain] & 0xFFF;
    }
    result.valid2 = state.valid1;
    if (state.valid1) {
      result.volt_product = (static_cast<int64_t>(state.raw_volt) + meter.volt_offset) * meter.volt_gain;
      result.current_product = (static_cast<int64_t>(state.raw_current) + meter.cur_offset) * meter.cur_gain;
    }
    result.valid3 = state.valid2;
    if (state.valid2) {
      result.volt = static_cast<uint16_t>(clip(arithmetic_shift(state.volt_product, 11), 0, 4095));
      result.current = static_cast<uint16_t>(clip(arithmetic_shift(state.current_product, 11), 0, 4095));
    }
    result.power = static_cast<uint32_t>(state.volt) * state.current;

    // Watch the telemetry for silence
    if (state.valid3) {
      result.silence = 0;
      result.stale = false;
    } else {
      result.silence = std::min<uint32_t>(state.silence + 1, 65535);
      if (meter.telem_timeout != 0 && state.silence + 1 >= meter.telem_timeout) result.stale = true;
    }
    result.cur_trip = state.current > meter.peak_current && !result.stale;

    // Raise the log requests on each change
    result.request_lost = result.stale && !state.stale;
    result.request_returned = !result.stale && state.stale;
    result.request_cur_trip = result.cur_trip && !state.cur_trip;
  }

  // Sum the package power and compare it
  uint32_t package = 0;
  for (int domain = 0; domain < view.num_domains; ++domain) {
    if (!(settings.global.domain_mask & (1u << domain))) continue;
    const PowerDomain& state = now.domain[domain];
    package += state.stale ? settings.meter[domain].stale_power : state.power;
  }
  after.package_power = package;
  after.package_trip = now.package_power > settings.package_meter.peak_power;
  after.request_package_trip = after.package_trip && !now.package_trip;

  // Run the energy and average update
  after.averages_done = false;
  const int domains = view.num_domains;
  if (now.update_step > 0) {
    const int step = now.update_step;

    // Write each current average at the end of its job's last stage
    for (int domain = 0; domain < domains; ++domain) {
      const PowerDomain& state = now.domain[domain];
      if (step == 7 + domain && state.average_pending) {
        after.domain[domain].current_average = state.average_result;
        after.domain[domain].average_pending = false;
      }
    }

    // Write the copies at the last edge of the update
    if (step == domains + 7) {
      after.energy = now.update_energy;
      after.long_average = now.update_long;
      after.short_average = now.update_short;
      after.energy_copy = now.update_energy;
      after.package_power_copy = now.update_power;
      after.long_copy = static_cast<uint32_t>(now.update_long >> 20);
      after.short_copy = static_cast<uint32_t>(now.update_short >> 20);
      for (int domain = 0; domain < domains; ++domain) {
        after.domain[domain].current_average_copy = static_cast<uint32_t>(now.domain[domain].current_average >> 20);
      }
      after.averages_done = true;
      after.update_step = 0;
    } else {
      after.update_step = step + 1;
    }
  } else if (view.us_tick) {
    // Take every job's inputs from the live values of the tick cycle
    const uint32_t power = now.package_power;
    after.update_power = power;
    after.update_energy = now.energy + power;
    after.update_long = average_step(now.long_average, power, settings.package_meter.long_avg_k);
    after.update_short = average_step(now.short_average, power, settings.package_meter.short_avg_k);
    for (int domain = 0; domain < domains; ++domain) {
      const PowerDomain& state = now.domain[domain];
      PowerDomain& result = after.domain[domain];
      result.average_result = average_step(state.current_average, state.current, settings.meter[domain].cur_avg_k);
      result.average_pending = !state.stale;
    }
    after.update_step = 1;
  }

  // Clear the masked domains, over every other update. The clear drops a domain's pending
  // average job as well, so a mask pulse anywhere in the update leaves its average at 0.
  for (int domain = 0; domain < domains; ++domain) {
    if (!view.active[domain]) reset_power_domain(after.domain[domain]);
  }
}

}  // namespace dpc
