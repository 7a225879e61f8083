// Droop and power controller sense unit

#include <algorithm>
#include <cstdlib>

#include "dpc_state.h"

namespace dpc {

void reset_sense(SenseDomain& domain, bool keep_drop) {
  const uint32_t drop = domain.drop;
  domain = SenseDomain();
  if (keep_drop) domain.drop = drop;
}

void sense_edge(const ModelState& current, const Pins& pins, const CycleView& view, ModelState& next) {
  for (int domain = 0; domain < view.num_domains; ++domain) {
    const SenseDomain& now = current.sense[domain];
    SenseDomain& after = next.sense[domain];
    const DetectorSettings& settings = current.settings.detector[domain];
    const PowerDomain& meter = current.power.domain[domain];

    // Register the load-line drop, active or not
    const uint32_t current_code = meter.stale ? settings.stale_current : meter.current;
    after.drop = load_line_drop(settings.rll, current_code);

    if (!view.active[domain]) {
      reset_sense(after, true);
      continue;
    }

    // Register the port sample
    after.port_valid = pins.sns_valid[domain];
    if (pins.sns_valid[domain]) {
      const uint32_t reference = settings.ref_sel_reg ? settings.ref_override : (pins.vr_ref[domain] & 0xFFF);
      after.port_sample = pins.sns_volt[domain] & 0xFFF;
      after.port_reference = static_cast<uint16_t>(reference);
      after.port_base = port_base(reference, now.drop, settings.offset);
    }

    // Drop the history while a health mark shows
    int history_count = (now.lost || now.stuck) ? 0 : now.history_count;
    after.history_count = history_count;

    if (!now.port_valid) {
      after.judge = Judge();
      after.judge.deficit = now.judge.deficit;
      after.silence = std::min<uint32_t>(now.silence + 1, 65535);
      if (settings.sense_timeout != 0 && now.silence + 1 >= settings.sense_timeout) after.lost = true;
      after.lost_rose = after.lost && !now.lost;
      after.stuck_rose = false;
      continue;
    }

    // Judge the counted sample
    const int32_t sample = now.port_sample;
    const int32_t deficit = now.port_base - sample;
    Judge judge;
    judge.valid = true;
    judge.deficit = deficit;
    for (int level = 0; level < kNumLevels; ++level) {
      const int32_t threshold = settings.threshold[level];
      if (deficit >= threshold) judge.over |= 1u << level;
      if (deficit < threshold - static_cast<int32_t>(settings.hysteresis[level])) judge.under |= 1u << level;
    }
    const int span = 1 << settings.slope_span;
    if (settings.slope_en && history_count >= span) {
      const int32_t fall = static_cast<int32_t>(now.history[span - 1]) - sample;
      judge.slope_trip = fall >= static_cast<int32_t>(settings.slope_threshold) && deficit > settings.slope_floor;
    }
    if (history_count >= 1) {
      const int32_t step = std::abs(static_cast<int32_t>(now.port_reference) - static_cast<int32_t>(now.last_reference));
      judge.ref_step = step > static_cast<int32_t>(settings.blank_step);
    }
    after.judge = judge;

    // Add the sample to the history
    for (int index = kHistory - 1; index > 0; --index) after.history[index] = now.history[index - 1];
    after.history[0] = now.port_sample;
    after.history_count = std::min(history_count + 1, kHistory);
    after.last_reference = now.port_reference;

    // Release the lost mark and count rail samples
    after.silence = 0;
    after.lost = false;
    if (sample == 0 || sample == 4095) {
      after.rail_run = std::min<uint32_t>(now.rail_run + 1, 255);
      if (settings.stuck_count != 0 && after.rail_run >= settings.stuck_count) after.stuck = true;
    } else {
      after.rail_run = 0;
      after.stuck = false;
    }
    after.lost_rose = false;
    after.stuck_rose = after.stuck && !now.stuck;
  }
}

}  // namespace dpc
