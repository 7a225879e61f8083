// Event-driven bench around mrt_top

#include "bench.h"

#include <algorithm>
#include <stdexcept>

namespace mrt::sim {

namespace {

constexpr int kMaxSettleEvaluations = 4;
constexpr uint64_t kRmisSeedSalt = 0x726D6973ULL;
constexpr uint64_t kBoundarySeedSalt = 0x626F756E64ULL;
constexpr int kBoundaryCodeMin = 2;
constexpr int kBoundaryCodeMax = 61;

}  // namespace

PlantParams plant_params(const SimOptions& options) {
  PlantParams params;
  params.phases = kMaxPhases;
  params.vin = options.vin;
  params.inductance = options.inductance;
  params.capacitance = options.capacitance;
  params.esr = options.esr;

  // Spread each phase's resistance uniformly by +/- rmis
  Random random(Random::mix(options.seed ^ kRmisSeedSalt));
  for (int phase = 0; phase < kMaxPhases; ++phase) {
    const double factor = options.rmis > 0.0 ? random.uniform(1.0 - options.rmis, 1.0 + options.rmis) : 1.0;
    params.resistance[phase] = options.resistance * factor;
  }
  return params;
}

LoadProfile load_profile(const SimOptions& options) {
  return LoadProfile(options.load.from, options.load.to, options.step_at_s, options.slew_a_per_s,
                     options.load_knee * options.vout);
}

SamplerParams sampler_params(const SimOptions& options) {
  SamplerParams params;
  params.adc_noise_lsb = options.adc_noise_lsb;
  for (int phase = 0; phase < kMaxPhases; ++phase) {
    params.isns_gain[phase] = 1.0;
    params.isns_offset_a[phase] = 0.0;
  }
  for (size_t phase = 0; phase < options.isns_gain.size(); ++phase) params.isns_gain[phase] = options.isns_gain[phase];
  for (size_t phase = 0; phase < options.isns_offset.size(); ++phase) {
    params.isns_offset_a[phase] = options.isns_offset[phase];
  }
  return params;
}

// Put each line's ideal code at a ring count drawn from the boundary range,
// keeping one code of margin from either rail so that k + 1 can be verified
void Bench::place_lines(const SimOptions& options) {
  Random random(Random::mix(options.seed ^ kBoundarySeedSalt));
  const double temp = options.temp.from;
  for (auto& line : lines_) {
    const int code = std::clamp(line->ideal_trim(temp), kBoundaryCodeMin, kBoundaryCodeMax);
    line->place(code, random.uniform(options.boundary.from, options.boundary.to), temp);
    placed_codes_.push_back(code);
  }
}

Bench::Bench(const SimOptions& options, std::unique_ptr<Dut> dut)
    : options_(options),
      dut_(std::move(dut)),
      plant_(plant_params(options), load_profile(options)),
      samplers_(sampler_params(options), options.seed),
      temperature_(options.temp.from, options.temp.to, options.ramp_at_s, options.temp.is_step ? options.over_s : 0.0) {
  if (!dut_) throw std::runtime_error("bench needs a design to drive");

  // Lines and their faults
  const DelayLineParams line_params = delay_line_params(options);
  for (int index = 0; index < kNumLines; ++index) {
    lines_.emplace_back(new DelayLine(index, options.seed, line_params));
  }
  if (options.boundary_given) place_lines(options);
  for (const auto& delay : options.line_delays) {
    if (delay.has_time) {
      timed_delays_.push_back(delay);
    } else {
      lines_[delay.line]->set_process_factor(delay.factor);
    }
  }
  for (const auto& fault : options.faults) {
    if (fault.kind == FaultSpec::Kind::kTrimNonmono) lines_[fault.line]->set_nonmono(fault.code, kNonmonoFactor);
  }
  for (int index = 0; index < kNumLines; ++index) {
    drivers_.emplace_back(new LineDriver(lines_[index].get(), options.seed));
  }
  for (const auto& fault : options.faults) drivers_[fault.line]->add_fault(fault);

  // Start with rst_ni high and pull it low at once, so that the falling edge
  // resets every flop before the first clock edge, random initial state too.
  // The first outputs are no events.
  inputs_.clk = false;
  inputs_.rst_n = true;
  dut_->eval(inputs_, outputs_, 0);
  inputs_.rst_n = false;
  dut_->eval(inputs_, outputs_, 0);
  evaluations_ += 2;
  for (int phase = 0; phase < kNumPhases; ++phase) {
    plant_.set_drive(phase, (outputs_.pwm >> phase) & 1u, (outputs_.ps_en >> phase) & 1u);
  }
}

Bench::~Bench() { dut_->finish(); }

double Bench::temperature_c() const { return temperature_.at(now_ps_ * 1e-12); }

void Bench::reset(uint64_t edges) {
  reset_active_ = true;
  run_edges(edges);
  reset_active_ = false;

  // Release lands with the next falling-edge drive; wait out the core's reset synchronizer
  run_edges(1);
  reset_release_edge_ = edge_;
  run_edges(kResetSyncEdges);
}

void Bench::run_edges(uint64_t edges) {
  const uint64_t target = edge_ + edges;
  while (edge_ < target) half_cycle();
}

void Bench::run_until_ps(uint64_t time_ps) {
  while ((clock_high_ ? edge_ * kClockPeriodPs + kHalfPeriodPs : (edge_ + 1) * kClockPeriodPs) <= time_ps) {
    half_cycle();
  }
}

void Bench::half_cycle() {
  if (!clock_high_) {
    const uint64_t rise_ps = (edge_ + 1) * kClockPeriodPs;

    // Change a line's delay at its time, which a running ring takes from its next toggle
    for (auto& delay : timed_delays_) {
      if (delay.has_time && static_cast<double>(rise_ps) * 1e-12 >= delay.time_s) {
        lines_[delay.line]->set_process_factor(delay.factor);
        delay.has_time = false;
      }
    }
    process_line_events(rise_ps);
    plant_.advance_to(rise_ps);
    now_ps_ = rise_ps;

    // Sampling point: inputs as this edge registers them
    const PortSample sample = build_sample(edge_ + 1);
    for (auto* observer : observers_) observer->on_edge(sample);
    if (outputs_reset_) {
      pulses_.on_edge(sample);
      rail_.on_edge(rise_ps, plant_, outputs_.dac_code * kDacLsbV, outputs_.pgood);
    }
    apb_.sample(outputs_, edge_ + 1);

    inputs_.clk = true;
    ++edge_;
    clock_high_ = true;
    evaluate(rise_ps);

    // A flop reset through the core's synchronized reset only takes it at a
    // clock edge when that reset starts low, as it can from a random state
    if (!inputs_.rst_n) outputs_reset_ = true;
    return;
  }

  const uint64_t fall_ps = edge_ * kClockPeriodPs + kHalfPeriodPs;
  process_line_events(fall_ps);
  plant_.advance_to(fall_ps);
  now_ps_ = fall_ps;

  // Drive everything for the next rising edge
  inputs_.clk = false;
  inputs_.rst_n = !reset_active_;
  samplers_.drive(edge_ + 1, plant_, outputs_.dac_code, temperature_c(), inputs_);

  // Hold back temperature samples until --temp-start
  if (static_cast<double>((edge_ + 1) * kClockPeriodPs) * 1e-12 < options_.temp_start_s) inputs_.temp_valid = false;

  apb_.drive(inputs_, edge_ + 1);
  clock_high_ = false;
  evaluate(fall_ps);
}

void Bench::process_line_events(uint64_t limit_ps) {
  for (;;) {
    uint64_t next = kNever;
    for (const auto& driver : drivers_) next = std::min(next, driver->next_event_ps());
    if (next > limit_ps) return;
    if (next < now_ps_) next = now_ps_;

    plant_.advance_to(next);
    now_ps_ = next;
    const double temp = temperature_c();
    for (int index = 0; index < kNumLines; ++index) {
      if (drivers_[index]->next_event_ps() <= next) {
        drivers_[index]->fire(next, static_cast<int>(outputs_.trim[index]), temp);
      }
    }
    if (sync_line_inputs()) evaluate(next);
  }
}

bool Bench::sync_line_inputs() {
  uint32_t eop = 0;
  uint32_t ring = 0;
  for (int index = 0; index < kNumLines; ++index) {
    if (drivers_[index]->ring_level()) ring |= 1u << index;
    if (index < kNumPhases && drivers_[index]->eop_level()) eop |= 1u << index;
  }
  const bool changed = eop != inputs_.eop || ring != inputs_.ring_clk;
  inputs_.eop = eop;
  inputs_.ring_clk = ring;
  return changed;
}

void Bench::evaluate(uint64_t time_ps) {
  for (int round = 0; round < kMaxSettleEvaluations; ++round) {
    const DutOutputs before = outputs_;
    dut_->eval(inputs_, outputs_, time_ps);
    ++evaluations_;
    if (dut_->stopped()) {
      throw DesignStopped("the design stopped the run (assertion, $stop or $finish) at " +
                          std::to_string(ps_to_us(time_ps)) + " us");
    }
    react(time_ps, before);
    if (!sync_line_inputs()) return;
  }
}

void Bench::react(uint64_t time_ps, const DutOutputs& before) {
  const uint64_t edge_now = time_ps / kClockPeriodPs;
  const double temp = temperature_c();

  // Ring enables and trims first, so launches see the new state
  const uint32_t ring_changed = before.ring_en ^ outputs_.ring_en;
  for (int index = 0; index < kNumLines; ++index) {
    if (before.trim[index] != outputs_.trim[index] && reset_release_edge_ != 0) {
      const bool stage = index < kNumPhases && ((outputs_.ps_en >> index) & 1u);
      pulses_.on_trim(index, static_cast<int>(before.trim[index]), static_cast<int>(outputs_.trim[index]), time_ps,
                      edge_now, stage);
    }
    if ((ring_changed >> index) & 1u) {
      const bool enable = (outputs_.ring_en >> index) & 1u;
      drivers_[index]->set_ring_enable(enable, time_ps, static_cast<int>(outputs_.trim[index]), temp);
      pulses_.on_ring_enable(index, enable, edge_now);
    }
  }

  // Launches schedule end of pulse
  const uint32_t launch_changed = before.launch ^ outputs_.launch;
  for (int phase = 0; phase < kNumPhases; ++phase) {
    if (!((launch_changed >> phase) & 1u)) continue;
    const bool rising = (outputs_.launch >> phase) & 1u;
    drivers_[phase]->launch_edge(rising, time_ps, static_cast<int>(outputs_.tap[phase]),
                                 static_cast<int>(outputs_.trim[phase]), temp);
    pulses_.on_launch(phase, rising, edge_now, static_cast<int>(outputs_.tap[phase]),
                      static_cast<int>(outputs_.trim[phase]));
  }

  // Power stages
  const uint32_t drive_changed = (before.pwm ^ outputs_.pwm) | (before.ps_en ^ outputs_.ps_en);
  for (int phase = 0; phase < kNumPhases; ++phase) {
    if (!((drive_changed >> phase) & 1u)) continue;
    plant_.set_drive(phase, (outputs_.pwm >> phase) & 1u, (outputs_.ps_en >> phase) & 1u);
  }
  const uint32_t pwm_changed = before.pwm ^ outputs_.pwm;
  for (int phase = 0; phase < kNumPhases; ++phase) {
    if (!((pwm_changed >> phase) & 1u)) continue;
    PwmEdge pwm_edge;
    pwm_edge.phase = phase;
    pwm_edge.rising = (outputs_.pwm >> phase) & 1u;
    pwm_edge.time_ps = time_ps;
    pwm_edge.cycle = edge_now;
    for (auto* observer : observers_) observer->on_pwm(pwm_edge);
    if (!outputs_reset_) continue;
    pulses_.on_pwm(phase, pwm_edge.rising, time_ps, edge_now, outputs_.trim, outputs_.dac_code,
                   (outputs_.ps_en >> phase) & 1u, drivers_[phase]->ring_running(), temp);
  }
}

PortSample Bench::build_sample(uint64_t edge) const {
  PortSample sample;
  sample.cycle = edge;
  sample.time_ps = edge * kClockPeriodPs;
  sample.rst_n = inputs_.rst_n;
  sample.psel = inputs_.psel;
  sample.penable = inputs_.penable;
  sample.pwrite = inputs_.pwrite;
  sample.paddr = inputs_.paddr;
  sample.pwdata = inputs_.pwdata;
  sample.pstrb = inputs_.pstrb;
  sample.prdata = outputs_.prdata;
  sample.pready = outputs_.pready;
  sample.pslverr = outputs_.pslverr;
  sample.adc_valid = inputs_.adc_valid;
  sample.adc_sample = inputs_.adc_sample;
  sample.isns_valid = inputs_.isns_valid;
  sample.isns_sample = inputs_.isns_sample;
  sample.vin_valid = inputs_.vin_valid;
  sample.vin_sample = inputs_.vin_sample;
  sample.temp_valid = inputs_.temp_valid;
  sample.temp_sample = inputs_.temp_sample;
  sample.dac_code = outputs_.dac_code;
  sample.pwm = outputs_.pwm;
  sample.ps_en = outputs_.ps_en;
  sample.trim = outputs_.trim;
  sample.tap = outputs_.tap;
  sample.launch = outputs_.launch;
  sample.eop = inputs_.eop;
  sample.ring_en = outputs_.ring_en;
  sample.pgood = outputs_.pgood;
  sample.fault_alert = outputs_.fault_alert;
  sample.irq = outputs_.irq;
  return sample;
}

ApbTransfer Bench::apb_transfer(const ApbTransfer& request) {
  apb_.start(request);
  const uint64_t deadline = edge_ + kApbTimeoutEdges;
  while (!apb_.finished()) {
    if (edge_ >= deadline && clock_high_) {
      apb_.abort(inputs_);
      ++apb_timeouts_;
      break;
    }
    half_cycle();
  }

  // Leave on a rising edge so the next transfer can follow back to back
  while (!clock_high_) half_cycle();
  return apb_.result();
}

ApbTransfer Bench::apb_read(uint32_t address) {
  ApbTransfer request;
  request.write = false;
  request.address = address;
  return apb_transfer(request);
}

ApbTransfer Bench::apb_write(uint32_t address, uint32_t data, uint32_t strobe) {
  ApbTransfer request;
  request.write = true;
  request.address = address;
  request.data = data;
  request.strobe = strobe;
  return apb_transfer(request);
}

}  // namespace mrt::sim
