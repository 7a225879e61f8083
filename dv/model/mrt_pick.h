// Sequencer pick and boost flags
#pragma once

#include <cstdint>

#include "mrt_ports.h"

namespace mrt {

struct PickCycle {
  uint32_t pickable = 0;
  bool request = false;
  bool boost = false;
};

struct Pick {
  uint32_t phases = 0;
  // Picked for their boost flags; the request, if any, is served by them
  bool flagged = false;
};

// Rotation point and the per-phase boost flags. Each phase's flag is set at
// every edge after a cycle without boost and cleared at the edge that
// registers its start under boost, so a boost episode picks a phase for its
// flag at most once.
class PhasePicker {
 public:
  Pick pick(const PickCycle& cycle) const;

  // Registers the starts of a pick cycle at the following edge
  void advance(bool boost, uint32_t starts);

  void reset();
  int rotation() const { return rotation_; }
  uint32_t flags() const { return flags_; }

 private:
  static constexpr uint32_t kAllPhases = (1u << kNumPhases) - 1;
  int rotation_ = kNumPhases - 1;
  uint32_t flags_ = kAllPhases;
};

}  // namespace mrt
