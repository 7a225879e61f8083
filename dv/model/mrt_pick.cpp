// Sequencer pick and boost flags

#include "mrt_pick.h"

namespace mrt {

Pick PhasePicker::pick(const PickCycle& cycle) const {
  Pick result;

  // Flagged phases under boost, with or without a request
  if (cycle.boost) {
    result.phases = cycle.pickable & flags_;
    result.flagged = result.phases != 0;
    if (result.flagged) return result;
  }

  // First pickable phase after the rotation point
  if (!cycle.request) return result;
  for (int offset = 1; offset <= kNumPhases; ++offset) {
    const int phase = (rotation_ + offset) % kNumPhases;
    if ((cycle.pickable >> phase) & 1u) {
      result.phases = 1u << phase;
      break;
    }
  }
  return result;
}

void PhasePicker::advance(bool boost, uint32_t starts) {
  // Last start in rotation order sets the rotation point
  int last = rotation_;
  for (int offset = 1; offset <= kNumPhases; ++offset) {
    const int phase = (rotation_ + offset) % kNumPhases;
    if ((starts >> phase) & 1u) last = phase;
  }
  rotation_ = last;

  // Re-arm without boost, spend the flag of a start under boost
  flags_ = boost ? flags_ & ~starts & kAllPhases : kAllPhases;
}

void PhasePicker::reset() {
  rotation_ = kNumPhases - 1;
  flags_ = kAllPhases;
}

}  // namespace mrt
