// Murter-COT reference model
#pragma once

#include <cstdint>
#include <functional>
#include <iosfwd>
#include <memory>
#include <string>

#include "mrt_ports.h"

namespace mrt {

// Delay of one line from a launch at launch_ps to its end of pulse, in
// picoseconds; infinite when no end of pulse comes
using EopDelayFunction = std::function<double(int phase, int tap, int trim, uint64_t launch_ps)>;

struct ModelOptions {
  bool enable_tracking = true;
  bool enable_shedding = true;

  // Cycles between a port sample and the model's step for that edge; the
  // model looks this far ahead for values that the ports show late
  int lookahead = 4;

  // Cycles from the edge that registers the fourth Vin sample of a block to
  // the cycle that shows the new VIN_AVG
  int vin_avg_lag = 1;

  // Progress lines on this stream (rail transitions, resynchronizations)
  std::ostream* progress = nullptr;

  // Per-cycle loop and sequencer state on the progress stream, for cycles in [trace_from, trace_to]
  uint64_t trace_from = 1;
  uint64_t trace_to = 0;

  // Line timing from the bench, for the measured PWM width of fine pulses
  EopDelayFunction eop_delay_ps;
  double width_tolerance_ps = 2.0;

  // Error-sample-to-PWM limit in cycles after the edge that registers the sample
  int latency_limit = 8;
};

// Rail states as the model tracks them
enum class RailState { kOff = 0, kCalibrate, kSoftstart, kRegulate, kFaultOff, kHiccupWait, kLatched, kFault };

const char* rail_state_name(RailState state);

class ReferenceModel : public PortObserver {
 public:
  // Prints every check as PASS or FAIL with counts and first misses;
  // returns the number of misses, a required check with nothing scored
  // counting as one
  virtual int report(std::ostream& out) = 0;

  // Line timing, when the bench knows it after construction
  virtual void set_eop_delay(EopDelayFunction function) = 0;

  // Predicted on-time of the latest pulse of a phase, in fine LSBs
  virtual int predicted_ton(int phase) const = 0;

  // Values the model tracks
  virtual RailState rail_state() const = 0;
  virtual uint32_t predicted_dac_code() const = 0;
  virtual uint32_t vin_avg() const = 0;
  virtual uint64_t pulses_scored() const = 0;
  virtual int max_sample_latency() const = 0;
  virtual uint64_t latency_events() const = 0;

  // Whether a cycle under boost had a request, the pending flag or a trigger
  virtual bool boost_request(uint64_t cycle) const = 0;

  // Whether a trigger was registered at an edge, after any resynchronization
  virtual bool trigger(uint64_t edge) const = 0;
};

std::unique_ptr<ReferenceModel> make_reference_model(const ModelOptions& options);

}  // namespace mrt
