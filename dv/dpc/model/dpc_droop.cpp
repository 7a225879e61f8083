// Droop and power controller droop detector

#include <algorithm>

#include "dpc_state.h"

namespace dpc {

namespace {

constexpr uint32_t kTripMax = 0xFFFF;
constexpr uint32_t kResidencyMax = 0xFFFFFFFF;
constexpr uint64_t kDurationMax = 0xFFFFFF;

void update_filter(bool& tripped, uint8_t& count, bool over, bool under, uint32_t filter_m1) {
  const bool condition = tripped ? under : over;
  if (!condition) {
    count = 0;
  } else if (count >= filter_m1) {
    tripped = !tripped;
    count = 0;
  } else {
    ++count;
  }
}

int highest_level(const DroopDomain& domain) {
  for (int level = kNumLevels; level > 0; --level) {
    if (domain.tripped[level - 1]) return level;
  }
  return 0;
}

}  // namespace

void reset_droop(DroopDomain& domain) { domain = DroopDomain(); }

void droop_edge(const ModelState& current, const CycleView& view, ModelState& next) {
  for (int domain = 0; domain < view.num_domains; ++domain) {
    const DroopDomain& now = current.droop[domain];
    DroopDomain& after = next.droop[domain];
    after.request = LogRequest();
    if (!view.active[domain]) {
      reset_droop(after);
      continue;
    }
    const DetectorSettings& settings = current.settings.detector[domain];
    const SenseDomain& sense = current.sense[domain];
    const Judge& judge = sense.judge;
    const bool close = view.close[domain];
    const bool held = sense.lost || sense.stuck;

    // Update the filters
    bool counted = false;
    if (close) {
      for (int level = 0; level < kNumLevels; ++level) {
        after.tripped[level] = false;
        after.count[level] = 0;
      }
      after.blank = 0;
    } else if (held) {
      for (int level = 0; level < kNumLevels; ++level) {
        after.tripped[level] = false;
        after.count[level] = 0;
      }
      after.blank = now.blank ? now.blank - 1 : 0;
    } else {
      const bool starts_blank = judge.valid && judge.ref_step && settings.blank_time != 0;
      const bool blanked = starts_blank || now.blank != 0;
      if (starts_blank) {
        after.blank = settings.blank_time - 1u;
      } else {
        after.blank = now.blank ? now.blank - 1 : 0;
      }
      if (judge.valid && !blanked) {
        counted = true;
        for (int level = 0; level < kNumLevels; ++level) {
          if (level == 0 && judge.slope_trip) {
            after.tripped[0] = true;
            after.count[0] = 0;
            continue;
          }
          update_filter(after.tripped[level], after.count[level], judge.over & (1u << level),
                        judge.under & (1u << level), settings.filter_m1[level]);
        }
      }
    }
    const int level_now = now.level;
    const int level_new = highest_level(after);
    after.level = level_new;

    // Count trips and residency
    for (int level = 1; level <= kNumLevels; ++level) {
      if (level_now < level && level_new >= level) after.trips[level - 1] = std::min(now.trips[level - 1] + 1, kTripMax);
      if (view.us_tick && level_now >= level && now.residency[level - 1] != kResidencyMax) ++after.residency[level - 1];
    }

    // Follow the event and its merge time
    bool closes = false;
    if (now.phase != EventPhase::kIdle && level_now > 0) after.last_above = view.cycle;
    switch (now.phase) {
      case EventPhase::kIdle:
        if (level_new > 0) {
          after.phase = EventPhase::kActive;
          after.open = true;
          after.start_time = view.now;
          after.peak = level_new;
          after.deepest = judge.deficit;
          after.first_above = view.cycle + 1;
          after.last_above = view.cycle + 1;
        }
        break;
      case EventPhase::kActive:
        if (close) {
          closes = true;
        } else if (level_new == 0) {
          if (settings.merge_time == 0) {
            closes = true;
          } else {
            after.phase = EventPhase::kMerge;
            after.merge_left = settings.merge_time;
          }
        }
        break;
      case EventPhase::kMerge:
        if (close) {
          closes = true;
        } else if (level_new > 0) {
          after.phase = EventPhase::kActive;
        } else {
          after.merge_left = now.merge_left - 1;
          if (after.merge_left == 0) closes = true;
        }
        break;
    }
    if (now.phase != EventPhase::kIdle && !closes) {
      after.peak = std::max(now.peak, level_new);
      if (counted) after.deepest = std::max(now.deepest, judge.deficit);
    }

    // Close the event and request its entry
    if (closes) {
      after.request.valid = true;
      after.request.entry.time_stamp = now.start_time;
      after.request.entry.duration = static_cast<uint32_t>(std::min<uint64_t>(after.last_above - now.first_above + 1, kDurationMax));
      after.request.entry.cause = kCauseDroop;
      after.request.entry.domain = static_cast<uint8_t>(domain);
      after.request.entry.level = static_cast<uint8_t>(now.peak);
      after.request.entry.deficit = static_cast<int16_t>(now.deepest);
      after.phase = EventPhase::kIdle;
      after.open = false;
      after.merge_left = 0;
    }
  }
}

}  // namespace dpc
