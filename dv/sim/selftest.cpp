// Unit checks of the plant, delay-line model, samplers and APB master

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <regex>
#include <string>
#include <vector>

#include "apb_master.h"
#include "buck_plant.h"
#include "commands.h"
#include "delay_line.h"
#include "reg_map.h"
#include "report.h"
#include "samplers.h"
#include "session.h"

namespace mrt::sim {

namespace {

constexpr double kWindowPs = 4096.0 * kClockPeriodPs;
constexpr double kTrimStepLimit = 0.0075;

PlantParams nominal_plant(int phases) {
  PlantParams params;
  params.phases = phases;
  params.vin = 12.0;
  params.inductance = 150e-9;
  params.resistance.fill(1.3e-3);
  params.capacitance = 3e-3;
  params.esr = 0.3e-3;
  return params;
}

// Eight phases switched open loop at a fixed duty
void check_plant_steady_state(Report& report) {
  const int phases = 8;
  const double vin = 12.0;
  const double load = 20.0;
  const double fsw = 600e3;
  const double duty = 0.8 / vin;
  const PlantParams params = nominal_plant(phases);
  const double period_s = 1.0 / fsw;
  const double per_phase = load / phases;
  const double expected = duty * vin - params.resistance[0] * per_phase;
  const double ripple = (vin - expected) * duty * period_s / params.inductance;

  // Start every phase on its own steady triangle
  BuckPlant run(params, LoadProfile(load, load, 0.0, 1e9, 0.0));
  run.set_state(expected, per_phase);
  const double low = per_phase - ripple / 2.0;
  const double up_slope = ripple / (duty * period_s);
  const double down_slope = ripple / ((1.0 - duty) * period_s);
  for (int phase = 0; phase < phases; ++phase) {
    const double position = std::fmod(1.0 - static_cast<double>(phase) / phases, 1.0) * period_s;
    const double current =
        position < duty * period_s ? low + up_slope * position : low + ripple - down_slope * (position - duty * period_s);
    run.set_phase_current(phase, current);
    run.set_drive(phase, false, true);
  }

  // Switch on exact edges, sample the output every 10 ns
  const int periods = 150;
  const int measured = 60;
  const uint64_t period_ps = static_cast<uint64_t>(std::llround(period_s * 1e12));
  const uint64_t on_ps = static_cast<uint64_t>(std::llround(duty * period_s * 1e12));
  struct Edge {
    uint64_t time;
    int phase;
    bool on;
  };
  std::vector<Edge> edges;
  for (int cycle = 0; cycle < periods; ++cycle) {
    for (int phase = 0; phase < phases; ++phase) {
      const uint64_t start = cycle * period_ps + phase * period_ps / phases;
      edges.push_back({start, phase, true});
      edges.push_back({start + on_ps, phase, false});
    }
  }
  std::sort(edges.begin(), edges.end(), [](const Edge& a, const Edge& b) { return a.time < b.time; });

  const uint64_t sample_ps = 10000;
  const uint64_t measure_from = (periods - measured) * period_ps;
  double sum = 0.0;
  int count = 0;
  double phase_min = 1e9;
  double phase_max = -1e9;
  uint64_t next_sample = sample_ps;
  for (const auto& edge : edges) {
    while (next_sample < edge.time) {
      run.advance_to(next_sample);
      if (next_sample >= measure_from) {
        sum += run.vout();
        ++count;
      }
      next_sample += sample_ps;
    }
    run.advance_to(edge.time);
    if (edge.time >= measure_from && edge.phase == 0) {
      phase_min = std::min(phase_min, run.phase_current(0));
      phase_max = std::max(phase_max, run.phase_current(0));
    }
    run.set_drive(edge.phase, edge.on, true);
  }
  const double average = sum / count;
  const double seen_ripple = phase_max - phase_min;
  const bool average_ok = std::fabs(average - expected) < 0.5e-3;
  const bool ripple_ok = std::fabs(seen_ripple - ripple) < 0.01 * ripple;
  report.check("plant steady state", average_ok && ripple_ok,
               format("Vout %.5f V against D x Vin - I x R = %.5f V, ripple %.3f A against %.3f A", average, expected,
                      seen_ripple, ripple));
}

// Body-diode decay with the stage disabled
void check_plant_diode(Report& report) {
  PlantParams params = nominal_plant(1);
  BuckPlant plant(params, LoadProfile(0.0, 0.0, 0.0, 1e9, 0.0));
  const double vout = 0.8;
  const double start = 10.0;
  plant.set_state(vout, start);
  plant.set_drive(0, false, false);
  uint64_t zero_at = 0;
  for (uint64_t time = 1000; time <= 3000000; time += 1000) {
    plant.advance_to(time);
    if (zero_at == 0 && plant.phase_current(0) == 0.0) zero_at = time;
  }
  const double expected_ps = params.inductance * start / (kDiodeDrop + vout) * 1e12;
  const bool decay_ok = zero_at != 0 && std::fabs(zero_at - expected_ps) < 0.02 * expected_ps;
  const bool held = plant.phase_current(0) == 0.0;

  BuckPlant reverse(params, LoadProfile(0.0, 0.0, 0.0, 1e9, 0.0));
  reverse.set_state(vout, -5.0);
  reverse.set_drive(0, false, false);
  reverse.advance_to(1000000);
  const bool reverse_ok = reverse.phase_current(0) == 0.0;
  report.check("plant body diodes", decay_ok && held && reverse_ok,
               format("10 A reaches zero at %.1f ns (L x I / (Vd + Vout) = %.1f ns), held %d, reverse clamps %d",
                      zero_at / 1e3, expected_ps / 1e3, held ? 1 : 0, reverse_ok ? 1 : 0));
}

uint64_t ring_count(const DelayLine& line, int trim, double temp, const std::vector<FaultSpec>& faults,
                    double window_ps, uint64_t* extra = nullptr) {
  LineDriver driver(&line, 1);
  for (const auto& fault : faults) driver.add_fault(fault);
  driver.set_ring_enable(true, 0, trim, temp);
  const uint64_t start = 1000000;
  const uint64_t end = start + static_cast<uint64_t>(window_ps);
  uint64_t at_start = 0;
  bool started = false;
  for (;;) {
    const uint64_t next = driver.next_event_ps();
    if (!started && next > start) {
      at_start = driver.ring_edges();
      started = true;
    }
    if (next > end) break;
    driver.fire(next, trim, temp);
  }
  if (extra != nullptr) *extra = driver.glitch_edges();
  return driver.ring_edges() - at_start;
}

void check_delay_line(Report& report) {
  std::vector<std::string> misses;

  // Nominal line: 16 taps of 156.25 ps at trim 32 and 25 C
  DelayLineParams ideal;
  ideal.spread = 0.0;
  ideal.mismatch = 0.0;
  DelayLine nominal(0, 1, ideal);
  if (std::fabs(nominal.pass_ps(kTrimMid, 25.0) - 2500.0) > 1e-9) misses.push_back("nominal pass is not 2500 ps");
  if (std::fabs(nominal.insertion_ps(25.0) - kNominalInsertionPs) > 1e-9) misses.push_back("nominal insertion is not 625 ps");
  for (int tap = 0; tap < kTaps; ++tap) {
    const double expected = kNominalInsertionPs + tap * kNominalTapPs;
    if (std::fabs(nominal.eop_delay_ps(tap, kTrimMid, 25.0) - expected) > 1e-9) {
      misses.push_back(format("nominal tap %d delay wrong", tap));
    }
  }

  // Insertion follows process, mismatch and temperature like the taps
  DelayLineParams spread_params;
  for (int index = 0; index < kNumLines; ++index) {
    DelayLine drawn(index, 5, spread_params);
    const double mismatch = drawn.insertion_mismatch();
    const double expected = kNominalInsertionPs * drawn.process_factor() * mismatch * (1.0 + spread_params.tc * 80.0);
    if (std::fabs(drawn.insertion_ps(105.0) - expected) > 1e-9) {
      misses.push_back(format("line %d insertion at 105 C is %.3f ps, law gives %.3f", index, drawn.insertion_ps(105.0), expected));
    }
    if (std::fabs(mismatch - 1.0) > 3.0 * spread_params.mismatch + 1e-12) {
      misses.push_back(format("line %d insertion mismatch %.4f beyond three sigma", index, mismatch));
    }
    drawn.set_process_factor(1.2);
    if (std::fabs(drawn.insertion_ps(25.0) - kNominalInsertionPs * 1.2 * mismatch) > 1e-9) {
      misses.push_back(format("line %d insertion does not follow a new process factor", index));
    }
  }

  // Fixed per-line draw stays inside its range at every corner and temperature
  DelayLineParams fixed_params;
  fixed_params.insertion_drawn = true;
  fixed_params.ins_min_ps = 700.0;
  fixed_params.ins_max_ps = 800.0;
  DelayLine fixed(2, 5, fixed_params);
  const DelayLine same_taps(2, 5, spread_params);
  if (fixed.insertion_ps(25.0) < 700.0 || fixed.insertion_ps(25.0) > 800.0 ||
      fixed.insertion_ps(105.0) != fixed.insertion_ps(-40.0)) {
    misses.push_back("fixed insertion draw is outside its range or moves with temperature");
  }
  if (fixed.pass_ps(kTrimMid, 25.0) != same_taps.pass_ps(kTrimMid, 25.0)) misses.push_back("a seed gives other taps with a fixed insertion");
  if (characterized_insertion_ps(fixed_params) != 750.0 || characterized_insertion_ps(spread_params) != kNominalInsertionPs) {
    misses.push_back("characterized insertion is not the nominal value or the middle of the fixed range");
  }
  const uint64_t nominal_count = ring_count(nominal, kTrimMid, 25.0, {}, kWindowPs);
  if (nominal_count < 2047 || nominal_count > 2049) {
    misses.push_back(format("nominal ring counts %llu in 4096 cycles, expected 2048", (unsigned long long)nominal_count));
  }

  // Spread line: counts follow window / (2 x pass)
  DelayLineParams spread;
  DelayLine line(3, 11, spread);
  for (int trim : {5, 20, 32, 47, 60}) {
    const double expected = kWindowPs / (2.0 * line.pass_ps(trim, 25.0));
    const double seen = static_cast<double>(ring_count(line, trim, 25.0, {}, kWindowPs));
    if (std::fabs(seen - expected) > 1.0) misses.push_back(format("trim %d counts %.0f, formula %.2f", trim, seen, expected));
  }

  // Trim law and temperature coefficient
  for (int code = 0; code + 1 < kTrimCodes; ++code) {
    const double ratio = line.pass_ps(code + 1, 25.0) / line.pass_ps(code, 25.0);
    if (std::fabs(ratio - kTrimStep) > 1e-9) misses.push_back(format("trim %d to %d ratio %.6f", code, code + 1, ratio));
  }
  const double temp_ratio = line.pass_ps(kTrimMid, 105.0) / line.pass_ps(kTrimMid, 25.0);
  if (std::fabs(temp_ratio - 1.08) > 1e-9) misses.push_back(format("105 C over 25 C is %.6f, expected 1.08", temp_ratio));

  // Every line of many seeds can be trimmed to within half a step with codes to spare
  int worst_low = kTrimCodes;
  int worst_high = 0;
  for (uint64_t seed = 0; seed < 2000; ++seed) {
    DelayLine sample(static_cast<int>(seed % kNumLines), seed, spread);
    for (double temp : {25.0, 105.0}) {
      const int code = sample.ideal_trim(temp);
      worst_low = std::min(worst_low, code);
      worst_high = std::max(worst_high, code);
      const double error = sample.pass_ps(code, temp) / 2500.0 - 1.0;
      if (code <= 0 || code >= kTrimCodes - 1 || std::fabs(error) > kTrimStepLimit + 1e-9) {
        if (misses.size() < 20) misses.push_back(format("seed %llu at %.0f C needs code %d (error %.4f)",
                                                        (unsigned long long)seed, temp, code, error));
      }
    }
  }

  report.check("delay-line model", misses.empty(),
               format("nominal ring %llu counts, trims needed %d..%d over 2000 lines at 25 and 105 C",
                      (unsigned long long)nominal_count, worst_low, worst_high),
               misses);
}

void check_line_events(Report& report) {
  std::vector<std::string> misses;
  DelayLineParams spread;
  DelayLine line(2, 11, spread);

  // Launch edges come back after insertion plus k taps
  LineDriver driver(&line, 11);
  const int tap = 9;
  const int trim = 40;
  driver.launch_edge(true, 10000, tap, trim, 25.0);
  driver.launch_edge(false, 15000, 0, trim, 25.0);
  const double delay = line.eop_delay_ps(tap, trim, 25.0);
  const uint64_t rise = driver.next_event_ps();
  driver.fire(rise, trim, 25.0);
  const bool high = driver.eop_level();
  const uint64_t fall = driver.next_event_ps();
  driver.fire(fall, trim, 25.0);
  if (std::llabs(static_cast<long long>(rise) - std::llround(10000 + delay)) > 0) misses.push_back("end-of-pulse rise time");
  if (std::llabs(static_cast<long long>(fall) - std::llround(15000 + delay)) > 0) misses.push_back("end-of-pulse fall time");
  if (!high || driver.eop_level()) misses.push_back("end-of-pulse levels");

  // Faults
  DelayLine short_line(2, 11, spread);
  short_line.set_nonmono(kTrimMid, kNonmonoFactor);
  if (!(short_line.pass_ps(kTrimMid, 25.0) < short_line.pass_ps(kTrimMid - 1, 25.0))) {
    misses.push_back("trim_nonmono does not break monotonicity");
  }
  const uint64_t stopped = ring_count(line, kTrimMid, 25.0, {parse_fault("ring_stop:phase=2")}, kWindowPs);
  if (stopped != 0) misses.push_back(format("stopped ring still counts %llu", (unsigned long long)stopped));
  const double until_stop = 4e6 / (2.0 * line.pass_ps(kTrimMid, 25.0));
  const double partial = static_cast<double>(ring_count(line, kTrimMid, 25.0, {parse_fault("ring_stop:phase=2@5us")}, kWindowPs));
  if (std::fabs(partial - until_stop) > 1.0) {
    misses.push_back(format("ring stopped at 5 us counts %.0f from 1 us, expected %.1f", partial, until_stop));
  }
  FaultSpec runaway = parse_fault("runaway:phase=2");
  const uint64_t fast = ring_count(line, kTrimMid, 25.0, {runaway}, 1e6);
  if (fast < 1999 || fast > 2001) misses.push_back(format("runaway ring counts %llu in 1 us, expected 2000", (unsigned long long)fast));
  FaultSpec glitch = parse_fault("meas_glitch:phase=2@1us");
  uint64_t extra = 0;
  const uint64_t glitched = ring_count(line, kTrimMid, 25.0, {glitch}, kWindowPs, &extra);
  const uint64_t clean = ring_count(line, kTrimMid, 25.0, {}, kWindowPs);
  if (extra < 25 || glitched - clean < 25 || glitched - clean != extra) {
    misses.push_back(format("glitch added %llu edges (%llu applied)", (unsigned long long)(glitched - clean), (unsigned long long)extra));
  }
  report.check("delay-line events and faults", misses.empty(),
               format("tap %d at trim %d: %.1f ps, glitch burst +%llu edges, runaway %llu per us", tap, trim, delay,
                      (unsigned long long)extra, (unsigned long long)fast),
               misses);
}

void check_samplers(Report& report) {
  std::vector<std::string> misses;
  if (Samplers::adc_code(0.8, 0.799, 0.0) != 2) misses.push_back("ADC 1 mV below is not +2");
  if (Samplers::adc_code(0.8, 0.0, 0.0) != kAdcMax) misses.push_back("ADC does not clamp high");
  if (Samplers::adc_code(0.0, 0.8, 0.0) != kAdcMin) misses.push_back("ADC does not clamp low");
  if (Samplers::isns_code(0.0, 1.0, 0.0) != 128) misses.push_back("zero current is not 128");
  if (Samplers::isns_code(10.0, 1.0, 0.0) != 228) misses.push_back("10 A is not 228");
  if (Samplers::isns_code(-20.0, 1.0, 0.0) != 0) misses.push_back("current code does not clamp at 0");
  if (Samplers::isns_code(10.0, 1.02, 0.5) != 235) misses.push_back("gain and offset errors");
  if (Samplers::vin_code(12.0) != 3000) misses.push_back("12 V is not 3000");
  if (Samplers::temp_code(105.0) != 840) misses.push_back("105 C is not 840");
  if (Samplers::temp_code(-40.0) != -320) misses.push_back("-40 C is not -320");
  report.check("sampler codes", misses.empty(), "ADC, current, Vin and temperature scaling", misses);
}

void check_base_ton(Report& report) {
  std::vector<std::string> misses;
  double worst = 0.0;

  // Every result within half an LSB of the double formula
  for (uint32_t reference : {1000u, 1600u, 2200u, 3026u, 3040u, 3082u}) {
    for (uint32_t tsw : {8533u, 21333u, 39347u, 42667u, 64766u}) {
      for (uint32_t vin : {2500u, 2666u, 3000u, 3500u}) {
        const double exact = static_cast<double>(reference) * tsw / (16.0 * vin);
        const uint32_t base = Session::base_ton(reference, tsw, vin, 0);
        const double error = base - exact;
        if (exact < 8191) worst = std::max(worst, std::fabs(error));
        if (exact < 8191 && std::fabs(error) > 0.5) misses.push_back(format("R %u TSW %u V %u: %u against %.5f", reference, tsw, vin, base, exact));
      }
    }
  }

  // Just above a half LSB, a tie and the clamps
  struct Case {
    uint32_t reference, tsw, vin, min_on, expected;
  };
  const Case cases[] = {{3026, 39347, 3000, 0, 2481}, {3082, 64766, 2666, 0, 4680}, {3000, 40008, 3000, 0, 2501},
                        {1000, 8533, 3000, 20, 320},  {4095, 65535, 1024, 8, 8191}};
  for (const Case& item : cases) {
    const uint32_t base = Session::base_ton(item.reference, item.tsw, item.vin, item.min_on);
    if (base != item.expected) {
      misses.push_back(format("R %u TSW %u V %u MIN_ON %u: %u, expected %u", item.reference, item.tsw, item.vin,
                              item.min_on, base, item.expected));
    }
  }
  report.check("on-time formula", misses.empty(),
               format("worst %.5f fine LSB from the double formula, %zu rounding cases", worst, std::size(cases)), misses);
}

std::string snake_upper(const std::string& camel) {
  std::string result;
  for (size_t index = 0; index < camel.size(); ++index) {
    const char character = camel[index];
    if (index > 0 && std::isupper(static_cast<unsigned char>(character))) result += '_';
    result += static_cast<char>(std::toupper(static_cast<unsigned char>(character)));
  }
  return result;
}

void check_register_map(Report& report) {
  const char* root = std::getenv("MRT_RTL_ROOT");
  const std::string path = std::string(root != nullptr ? root : "rtl") + "/pkg/mrt_reg_pkg.sv";
  std::ifstream file(path);
  if (!file) {
    report.fail("register map", "cannot open " + path);
    return;
  }
  const std::regex pattern(R"(Addr(\w+)\s*=\s*12'h([0-9A-Fa-f]+))");
  const RegisterMap& map = RegisterMap::instance();
  std::vector<std::string> misses;
  std::string text;
  int compared = 0;
  while (std::getline(file, text)) {
    std::smatch match;
    if (!std::regex_search(text, match, pattern)) continue;
    std::string name = snake_upper(match[1]);
    const uint32_t address = static_cast<uint32_t>(std::stoul(match[2], nullptr, 16));
    if (!name.empty() && name.back() == '0' && map.find(name.substr(0, name.size() - 1) + "[0]") != nullptr) {
      name = name.substr(0, name.size() - 1) + "[0]";
    }
    const RegisterInfo* reg = map.find(name);
    ++compared;
    if (reg == nullptr) {
      misses.push_back("package register " + name + " is not in the bench table");
    } else if (reg->address != address) {
      misses.push_back(format("%s at 0x%03x in the package, 0x%03x in the bench", name.c_str(), address, reg->address));
    }
  }
  if (compared == 0) misses.push_back("no addresses found in the register package");
  report.check("register map", misses.empty(), format("%d package addresses compared", compared), misses);
}

// APB master against a slave model with a programmable number of wait states
void check_apb_master(Report& report) {
  std::vector<std::string> misses;
  for (int waits : {0, 1, 5}) {
    ApbMaster master;
    DutInputs inputs;
    DutOutputs outputs;
    ApbTransfer request;
    request.write = false;
    request.address = 0x104;
    master.start(request);
    int access_cycles = 0;
    bool setup_seen = false;
    uint64_t edge = 0;
    for (; edge < 20 && !master.finished(); ++edge) {
      master.drive(inputs, edge);

      // Slave view at the rising edge
      if (inputs.psel && !inputs.penable) setup_seen = true;
      if (inputs.psel && inputs.penable) {
        if (!setup_seen) misses.push_back("access without setup");
        ++access_cycles;
      }
      outputs.pready = inputs.psel && inputs.penable && access_cycles > waits;
      outputs.prdata = outputs.pready ? 0xCAFE0000u + request.address : 0;
      master.sample(outputs, edge);
    }
    if (!master.finished()) misses.push_back(format("%d wait states: never finished", waits));
    if (access_cycles != waits + 1) misses.push_back(format("%d wait states: %d access cycles", waits, access_cycles));
    if (master.result().read_data != 0xCAFE0104u) misses.push_back(format("%d wait states: read data", waits));
  }
  report.check("APB master", misses.empty(), "setup then access held until PREADY, 0, 1 and 5 wait states", misses);
}

// Boundary placement reads back in the ring count, and a moved load slews from
// wherever it stood
void check_placement_and_load(Report& report) {
  std::vector<std::string> misses;
  DelayLine line(5, 7, DelayLineParams());
  for (const double count : {2047.05, 2047.5, 2047.95}) {
    line.place(40, count, 25.0);
    if (std::fabs(line.ring_count(40, 25.0) - count) > 1e-6) {
      misses.push_back(format("placed at %.2f, formula gives %.4f", count, line.ring_count(40, 25.0)));
    }
    const double seen = static_cast<double>(ring_count(line, 40, 25.0, {}, kWindowPs));
    if (std::fabs(seen - count) > 1.0) misses.push_back(format("placed at %.2f, the ring counts %.0f", count, seen));
  }
  if (line.ideal_trim(25.0) != 40) misses.push_back(format("ideal code %d after placing code 40", line.ideal_trim(25.0)));

  LoadProfile load(10.0, 10.0, 0.0, 1e9, 0.0);
  load.move_to(100e-9, 140.0);
  if (std::fabs(load.setpoint(50e-9) - 10.0) > 1e-9 || std::fabs(load.setpoint(150e-9) - 60.0) > 1e-6 ||
      std::fabs(load.setpoint(300e-9) - 140.0) > 1e-9) {
    misses.push_back("a moved load does not slew from 10 A to 140 A at 1 A/ns");
  }
  load.move_to(200e-9, 10.0);
  if (std::fabs(load.setpoint(250e-9) - 60.0) > 1e-6) misses.push_back("a second move does not start from the setpoint");
  report.check("placement and load moves", misses.empty(), "three placed counts, two load moves", misses);
}

}  // namespace

int run_selftest(const SimOptions&) {
  Report report(std::cout);
  std::cout << "mrt_sim selftest: plant, delay-line model, samplers, register table and APB master\n";
  check_plant_steady_state(report);
  check_plant_diode(report);
  check_delay_line(report);
  check_line_events(report);
  check_placement_and_load(report);
  check_samplers(report);
  check_base_ton(report);
  check_register_map(report);
  check_apb_master(report);
  return report.finish();
}

}  // namespace mrt::sim
