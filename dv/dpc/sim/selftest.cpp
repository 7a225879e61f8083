// Plant checks without the design

#include <cmath>
#include <iostream>
#include <vector>

#include "bench.h"
#include "commands.h"
#include "plant.h"
#include "report.h"

namespace dpc::sim {

namespace {

constexpr double kCycleS = kClockPeriodPs * 1e-12;

struct StepRun {
  double first_min_v = 0.0;
  double overall_min_v = 0.0;
  double final_v = 0.0;
  double peak_current_a = 0.0;
  double final_current_a = 0.0;
  double ring_hz = 0.0;
};

// Step the demand and optionally stretch the clock a fixed delay after it
StepRun run_step(const PlantParams& params, double from_a, double to_a, int stretch_level, int stretch_delay) {
  DomainPlant plant(params, 1);
  plant.set_demand(from_a, 0.0);
  plant.settle();
  for (int cycle = 0; cycle < 400; ++cycle) plant.step_cycle(0, 255, false);
  plant.set_demand(to_a, 2e-9);

  StepRun run;
  run.first_min_v = run.overall_min_v = plant.die_voltage();
  std::vector<double> fine;
  plant.set_fine_trace(&fine);
  const int cycles = 4000;
  for (int cycle = 0; cycle < cycles; ++cycle) {
    if (cycle == 40) plant.set_fine_trace(nullptr);
    const uint32_t level = cycle >= stretch_delay ? static_cast<uint32_t>(stretch_level) : 0u;
    plant.step_cycle(level, 255, false);
    if (cycle < 20) run.first_min_v = std::min(run.first_min_v, plant.die_voltage());
    run.overall_min_v = std::min(run.overall_min_v, plant.die_voltage());
    run.peak_current_a = std::max(run.peak_current_a, plant.regulator_current());
  }
  run.final_v = plant.die_voltage();
  run.final_current_a = plant.regulator_current();

  // Ringing frequency from the local minima of the die voltage in the first 100 ns
  std::vector<size_t> minima;
  for (size_t index = 1; index + 1 < fine.size(); ++index) {
    if (fine[index] < fine[index - 1] && fine[index] <= fine[index + 1]) minima.push_back(index);
  }
  if (minima.size() >= 2) {
    const double spacing = static_cast<double>(minima.back() - minima.front()) / (minima.size() - 1);
    run.ring_hz = 1.0 / (spacing * kCycleS / kSubSteps);
  }
  return run;
}

}  // namespace

int run_selftest(const Options& options) {
  Report report(std::cout);
  const PlantParams params = plant_params(options);

  // DC point on the load line
  {
    DomainPlant plant(params, 1);
    plant.set_demand(100.0, 0.0);
    plant.settle();
    for (int cycle = 0; cycle < 4000; ++cycle) plant.step_cycle(0, 255, false);
    const double current = plant.load_current();
    const double expected = params.vid - (params.r_ll + params.pkg_r) * current;
    report.check("plant load line", std::fabs(plant.die_voltage() - expected) < 0.5e-3,
                 format("die %.4f V at %.1f A, load line gives %.4f V", plant.die_voltage(), current, expected));
  }

  // Stretch levels scale the switching current
  {
    DomainPlant plant(params, 1);
    plant.set_demand(100.0, 0.0);
    plant.settle();
    for (int cycle = 0; cycle < 8000; ++cycle) plant.step_cycle(2, 255, false);
    const double dynamic = plant.load_current() / (plant.die_voltage() / params.vid) - params.leak_a;
    report.check("plant stretch level 2", std::fabs(dynamic - 50.0) < 0.5, format("switching current %.2f A", dynamic));
  }

  // Cap applied after the processor's delay
  {
    DomainPlant plant(params, 1);
    plant.set_demand(100.0, 0.0);
    plant.settle();
    plant.step_cycle(0, 128, true);
    int applied_at = -1;
    for (int cycle = 1; cycle < 1000 && applied_at < 0; ++cycle) {
      plant.step_cycle(0, 0, false);
      if (plant.applied_cap() == 128) applied_at = cycle;
    }
    report.check("plant cap delay", applied_at == params.cap_delay_cycles - 1,
                 format("cap taken %d cycles after the strobe's cycle", applied_at + 1));
  }

  // Telemetry spacing and scaling
  {
    DomainPlant plant(params, 1);
    plant.set_demand(60.0, 0.0);
    plant.settle();
    int samples = 0;
    int last = -1;
    int worst_gap = 1 << 30;
    int worst_error = 0;
    for (int cycle = 0; cycle < 2000; ++cycle) {
      plant.step_cycle(0, 255, false);
      if (!plant.tel_valid()) continue;
      if (last >= 0) worst_gap = std::min(worst_gap, cycle - last);
      last = cycle;
      ++samples;
      const int volt_error = std::abs(static_cast<int>(plant.tel_volt_code()) - static_cast<int>(volt_code(plant.regulator_voltage())));
      const int cur_error = std::abs(static_cast<int>(plant.tel_cur_code()) - static_cast<int>(cur_code(plant.regulator_current())));
      worst_error = std::max(worst_error, std::max(volt_error, cur_error));
    }
    report.check("plant telemetry", worst_gap >= 16 && samples > 0 && worst_error <= 1,
                 format("%d samples, smallest gap %d cycles, largest code error %d", samples, worst_gap, worst_error));
  }

  // First droop resonance near 100 MHz, and the response to a stretch
  {
    const StepRun open = run_step(params, 20.0, 120.0, 0, 0);
    const StepRun stretched = run_step(params, 20.0, 120.0, 2, 6);
    report.check("plant first droop resonance", open.ring_hz > 70e6 && open.ring_hz < 130e6,
                 format("ringing at %.1f MHz", open.ring_hz * 1e-6));
    const double base = params.vid - (params.r_ll + params.pkg_r) * 20.0;
    report.note(format("100 A step: first droop %.1f mV, deepest %.1f mV below the 20 A level, final %.4f V, "
                       "current peak %.1f A over a final %.1f A",
                       (base - open.first_min_v) * 1e3, (base - open.overall_min_v) * 1e3, open.final_v,
                       open.peak_current_a, open.final_current_a));
    report.note(format("with level 2 after 6 cycles: deepest %.1f mV, current peak %.1f A",
                       (base - stretched.overall_min_v) * 1e3, stretched.peak_current_a));
    report.check("plant response lowers the droop", stretched.overall_min_v > open.overall_min_v,
                 format("%.1f mV against %.1f mV", (base - stretched.overall_min_v) * 1e3,
                        (base - open.overall_min_v) * 1e3));
  }
  return report.finish();
}

}  // namespace dpc::sim
