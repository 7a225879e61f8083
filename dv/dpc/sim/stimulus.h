// Sample and telemetry overrides on top of the plant
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "bench.h"
#include "options.h"

namespace dpc::sim {

constexpr uint64_t kForever = ~0ull;
constexpr double kDefaultFaultSeconds = 5e-6;

class Stimulus {
 public:
  explicit Stimulus(Bench& bench);

  // Fast samples: a fixed code, no valid, or the plant's ADC again
  void sense_code(int domain, uint32_t code, uint64_t cycles = kForever);
  void sense_off(int domain, uint64_t cycles = kForever);
  void sense_plant(int domain) { sense_[domain].mode = Mode::kPlant; }

  // Telemetry: fixed codes at the plant's sample rate, silence, or the plant
  void tel_codes(int domain, uint32_t volt, uint32_t current, uint64_t cycles = kForever);
  void tel_off(int domain, uint64_t cycles = kForever);
  void tel_plant(int domain) { tel_[domain].mode = Mode::kPlant; }

  // A fast-sample override that starts at a later edge; valid low when off is set
  void schedule_sense(int domain, uint64_t start_edge, bool off, uint32_t code, uint64_t cycles);

  // Faults from --inject that act on the ports, started at their time
  void schedule(const std::vector<FaultSpec>& faults);

  // Edge that registered the last forced sample of a domain
  uint64_t last_forced_edge(int domain) const { return sense_[domain].last_edge; }

 private:
  enum class Mode { kPlant, kCode, kOff };

  struct Override {
    Mode mode = Mode::kPlant;
    uint32_t code = 0;
    uint32_t second = 0;
    uint64_t until = kForever;
    uint64_t last_edge = 0;
  };

  struct Planned {
    int domain = 0;
    uint64_t start = 0;
    bool off = false;
    uint32_t code = 0;
    uint64_t cycles = 0;
  };

  struct Timed {
    FaultSpec fault;
    uint64_t edge = 0;
    bool started = false;
  };

  Bench& bench_;
  std::array<Override, kMaxDomains> sense_{};
  std::array<Override, kMaxDomains> tel_{};
  std::vector<Timed> timed_;
  std::vector<Planned> planned_;

  void apply(uint64_t edge, DutInputs& inputs);
  void start_fault(const FaultSpec& fault);
  uint64_t end_of(uint64_t cycles) const;
};

}  // namespace dpc::sim
