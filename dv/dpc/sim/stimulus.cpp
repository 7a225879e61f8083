// Sample and telemetry overrides on top of the plant

#include "stimulus.h"

namespace dpc::sim {

Stimulus::Stimulus(Bench& bench) : bench_(bench) {
  bench_.set_input_hook([this](uint64_t edge, DutInputs& inputs) { apply(edge, inputs); });
}

uint64_t Stimulus::end_of(uint64_t cycles) const { return cycles == kForever ? kForever : bench_.edge() + 1 + cycles; }

void Stimulus::sense_code(int domain, uint32_t code, uint64_t cycles) {
  Override& entry = sense_[domain];
  entry.mode = Mode::kCode;
  entry.code = code & kVoltMax;
  entry.until = end_of(cycles);
}

void Stimulus::sense_off(int domain, uint64_t cycles) {
  Override& entry = sense_[domain];
  entry.mode = Mode::kOff;
  entry.until = end_of(cycles);
}

void Stimulus::tel_codes(int domain, uint32_t volt, uint32_t current, uint64_t cycles) {
  Override& entry = tel_[domain];
  entry.mode = Mode::kCode;
  entry.code = volt & kVoltMax;
  entry.second = current & kVoltMax;
  entry.until = end_of(cycles);
}

void Stimulus::tel_off(int domain, uint64_t cycles) {
  Override& entry = tel_[domain];
  entry.mode = Mode::kOff;
  entry.until = end_of(cycles);
}

void Stimulus::schedule_sense(int domain, uint64_t start_edge, bool off, uint32_t code, uint64_t cycles) {
  Planned planned;
  planned.domain = domain;
  planned.start = start_edge;
  planned.off = off;
  planned.code = code & kVoltMax;
  planned.cycles = cycles;
  planned_.push_back(planned);
}

void Stimulus::schedule(const std::vector<FaultSpec>& faults) {
  for (const auto& fault : faults) {
    if (fault.kind == FaultSpec::Kind::kLogFull || fault.kind == FaultSpec::Kind::kApbUnmapped) continue;
    Timed timed;
    timed.fault = fault;
    timed.edge = Bench::edges_of(fault.time_s);
    timed_.push_back(timed);
  }
}

void Stimulus::start_fault(const FaultSpec& fault) {
  const double seconds = fault.duration_s > 0.0 ? fault.duration_s : kDefaultFaultSeconds;
  const uint64_t cycles = Bench::edges_of(seconds);
  switch (fault.kind) {
    case FaultSpec::Kind::kSenseLost:
      sense_off(fault.domain, cycles);
      break;
    case FaultSpec::Kind::kSenseStuckHigh:
      sense_code(fault.domain, kVoltMax, cycles);
      break;
    case FaultSpec::Kind::kSenseStuckLow:
      sense_code(fault.domain, 0, cycles);
      break;
    case FaultSpec::Kind::kTelemLost:
      tel_off(fault.domain, cycles);
      break;
    default:
      break;
  }
}

void Stimulus::apply(uint64_t edge, DutInputs& inputs) {
  for (auto& timed : timed_) {
    if (!timed.started && edge >= timed.edge) {
      timed.started = true;
      start_fault(timed.fault);
    }
  }
  for (auto planned = planned_.begin(); planned != planned_.end();) {
    if (edge < planned->start) {
      ++planned;
      continue;
    }
    Override& entry = sense_[planned->domain];
    entry.mode = planned->off ? Mode::kOff : Mode::kCode;
    entry.code = planned->code;
    entry.until = planned->cycles == kForever ? kForever : planned->start + planned->cycles;
    planned = planned_.erase(planned);
  }
  for (int domain = 0; domain < bench_.domains(); ++domain) {
    Override& sense = sense_[domain];
    if (sense.mode != Mode::kPlant && edge >= sense.until) sense.mode = Mode::kPlant;
    if (sense.mode == Mode::kCode) {
      inputs.sns_valid[domain] = true;
      inputs.sns_volt[domain] = sense.code;
      sense.last_edge = edge;
    } else if (sense.mode == Mode::kOff) {
      inputs.sns_valid[domain] = false;
    }

    // Forced telemetry keeps the plant's sample times
    Override& tel = tel_[domain];
    if (tel.mode != Mode::kPlant && edge >= tel.until) tel.mode = Mode::kPlant;
    if (tel.mode == Mode::kCode) {
      inputs.tel_volt[domain] = tel.code;
      inputs.tel_cur[domain] = tel.second;
    } else if (tel.mode == Mode::kOff) {
      inputs.tel_valid[domain] = false;
    }
  }
}

}  // namespace dpc::sim
