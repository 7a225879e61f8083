// Add and shed decisions
#pragma once

#include <cstdint>
#include <string>

#include "mrt_check.h"

namespace mrt {

class RegisterFile;

struct ShedConfig {
  bool enable = false;
  int shed_threshold = 50;
  int add_threshold = 100;
  uint32_t dwell_us = 50;
  int min_phases = 2;
  uint32_t phase_en = 0xFF;
};

ShedConfig shed_config(const RegisterFile& registers);

// What the shed logic sees in one cycle
struct ShedCycle {
  uint64_t cycle = 0;
  bool tick_known = false;
  bool tick = false;
  bool boost = false;

  // Every mark cleared at the edge that ends this cycle by an error sample above BOOST_CFG.ON
  bool cancel = false;
  int total = 0;
  uint32_t active = 0;
  uint32_t active_next = 0;
};

// Follows the add and shed conditions and scores every change of the stage
// enables while the rail runs against them. The decision itself is not
// visible, so a shed is allowed within a drain window after its condition and
// an add within a readiness window.
class ShedWatch {
 public:
  static constexpr uint64_t kDrainWindowCycles = 4000;
  static constexpr uint64_t kAddWindowCycles = 8000;
  static constexpr uint64_t kMissedAddCycles = 12000;

  // A phase without a pulse leaves at the edge after its mark, so a drop this
  // close to a cancel can still come from a shed decided before it
  static constexpr uint64_t kCancelSlack = 2;

  void reset();
  void step(const ShedCycle& now, const ShedConfig& config, Check& decisions);

 private:
  uint32_t dwell_ = 0;
  bool dwell_known_ = false;
  uint64_t shed_due_ = 0;
  uint64_t shed_due_until_ = 0;
  bool shed_due_seen_ = false;
  uint32_t returning_ = 0;
  uint64_t cancel_cycle_ = 0;
  uint64_t add_due_ = 0;
  bool add_due_seen_ = false;
  uint64_t add_since_ = 0;
  bool add_waiting_ = false;
  uint32_t phase_en_before_ = 0xFF;
  uint32_t phase_en_joining_ = 0;
  uint64_t phase_en_change_ = 0;
};

}  // namespace mrt
