// Ring enable edges of every line
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "mrt_ports.h"

namespace mrt::sim {

// Records the edge R that registers each ring enable high, from the ports of
// every cycle, so that a caller polling at a coarser step still sees the
// true enable edge
class RingWatch : public PortObserver {
 public:
  void on_edge(const PortSample& sample) override {
    if (!sample.rst_n || sample.cycle == 0) {
      before_ = 0;
      return;
    }
    for (int line = 0; line < kNumLines; ++line) {
      const bool on = ((sample.ring_en >> line) & 1u) != 0;
      if (on && !((before_ >> line) & 1u)) rises_[line].push_back(sample.cycle - 1);
    }
    before_ = sample.ring_en;
  }
  void on_pwm(const PwmEdge&) override {}

  // Last enable edge of a line at or before an edge, or 0
  uint64_t last_rise(int line, uint64_t edge) const {
    uint64_t found = 0;
    for (uint64_t rise : rises_[line]) {
      if (rise > edge) break;
      found = rise;
    }
    return found;
  }

 private:
  std::array<std::vector<uint64_t>, kNumLines> rises_{};
  uint32_t before_ = 0;
};

}  // namespace mrt::sim
