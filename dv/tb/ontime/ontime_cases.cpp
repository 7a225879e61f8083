// On-time testbench cases

#include "ontime_cases.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include <random>

#include "ontime_ton_exact.h"

namespace mrt::tb {

namespace {

constexpr uint64_t kResetCycles = 8;
constexpr uint64_t kSettleCycles = kBaseTonWindow + 16;
constexpr uint32_t kAllPhases = 0xFF;
constexpr uint32_t kCodeDefault = 1600;
constexpr uint32_t kTswDefault = 21333;
constexpr uint32_t kVin12V = 3000;
constexpr uint32_t kVinFloorCode = 1024;
constexpr double kCoreHz = 400e6;

// Same sequence on every library, so a seed names one run
class Generator {
 public:
  explicit Generator(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  double uniform() { return static_cast<double>(engine_() >> 11) * (1.0 / 9007199254740992.0); }
  double uniform(double low, double high) { return low + (high - low) * uniform(); }

 private:
  std::mt19937_64 engine_;
};

uint32_t tsw_for(double fsw) { return static_cast<uint32_t>(std::lround(kCoreHz / fsw * (1 << kTswFraction))); }
uint32_t code_for(double volts) { return static_cast<uint32_t>(std::lround(volts / kRefLsbVolts)); }

LineSetup normal_line(double insertion_ps, double clock_to_out_ps) {
  LineSetup line;
  line.insertion_ps = insertion_ps;
  line.clock_to_out_ps = clock_to_out_ps;
  return line;
}

void set_lines(Driver& driver, const LineSetup& line) {
  for (int phase = 0; phase < kPhases; ++phase) driver.bench().set_line(phase, line);
}

void begin(Driver& driver, uint32_t fine_mask) {
  set_lines(driver, normal_line(500.0, 60.0));
  driver.next().fine_mode = fine_mask;
  driver.reset(kResetCycles);
  driver.settle();
}

// Fine codes 0..15 through the balance, then through the reference code
void fine_codes(Driver& driver, uint64_t) {
  begin(driver, kAllPhases);
  const int base = exact_base_ton(kCodeDefault, kTswDefault, kVin12V, 8);
  std::printf("fine codes by balance, BASE_TON %d\n", base);
  for (int code = 0; code < kFinePerCycle; ++code) {
    const int phase = code % kPhases;
    driver.next().correction[phase] = code - (base & (kFinePerCycle - 1));
    driver.step();
    driver.start(1u << phase);
    driver.wait_idle();
    driver.print_pulses();
  }
  driver.next().correction.fill(0);

  std::printf("fine codes by reference code\n");
  for (int code = 0; code < kFinePerCycle; ++code) {
    uint32_t ref = kCodeDefault;
    while ((exact_base_ton(ref, kTswDefault, kVin12V, 8) & (kFinePerCycle - 1)) != code) ++ref;
    driver.next().ref_code = ref;
    driver.settle();
    driver.start(1u << ((code + 3) % kPhases));
    driver.wait_idle();
    driver.print_pulses();
  }
}

// Codes 14 and 15 behind the slowest line
void late_eop(Driver& driver, uint64_t) {
  begin(driver, kAllPhases);
  set_lines(driver, normal_line(800.0, 100.0));
  const int base = exact_base_ton(kCodeDefault, kTswDefault, kVin12V, 8);
  for (int code : {14, 15}) {
    for (int phase = 0; phase < kPhases; ++phase) driver.next().correction[phase] = code - (base & 15);
    driver.step();
    for (int round = 0; round < 2; ++round) {
      driver.start(kAllPhases);
      driver.wait_idle();
      driver.print_pulses();
    }
  }
}

// End of pulse stuck low (missing) and stuck high (early)
void stuck_eop(Driver& driver, uint64_t) {
  begin(driver, kAllPhases);
  LineSetup stuck_low = normal_line(500.0, 60.0);
  stuck_low.mode = LineMode::kStuckLow;
  LineSetup stuck_high = stuck_low;
  stuck_high.mode = LineMode::kStuckHigh;
  driver.bench().set_line(1, stuck_low);
  driver.bench().set_line(2, stuck_high);
  driver.run(8);
  for (int round = 0; round < 2; ++round) {
    driver.start(0x7);
    driver.wait_idle();
    driver.print_pulses();
  }

  std::printf("lines restored\n");
  set_lines(driver, normal_line(500.0, 60.0));
  driver.run(8);
  driver.start(0x7);
  driver.wait_idle();
  driver.print_pulses();
}

// Coarse-only rounding, with an insertion offset that must not apply
void coarse_rounding(Driver& driver, uint64_t) {
  begin(driver, 0);
  driver.next().ins_offset.fill(9);
  const int base = exact_base_ton(kCodeDefault, kTswDefault, kVin12V, 8);
  std::printf("coarse rounding around BASE_TON %d\n", base);
  for (int balance = -9; balance <= 9; ++balance) {
    const int phase = (balance + 9) % kPhases;
    driver.next().correction[phase] = balance;
    driver.step();
    driver.start(1u << phase);
    driver.wait_idle();
    driver.print_pulses();
  }
  driver.next().correction.fill(0);

  std::printf("coarse count at the 8191 clamp\n");
  driver.next().ref_code = 4095;
  driver.next().tsw = 65535;
  driver.set_vin(kVinFloorCode);
  driver.run(4 * 64 + 8);
  driver.settle();
  driver.start(0x1);
  driver.wait_idle();
  driver.print_pulses();
}

// BASE_TON over the operating range and at its clamps
void ton_range(Driver& driver, uint64_t) {
  begin(driver, 0x0F);
  struct Point {
    double fsw;
    double vout;
    uint32_t vin;
  };
  const Point points[] = {{300e3, 0.5, kVin12V},  {300e3, 1.52, kVin12V}, {1.5e6, 0.5, kVin12V},
                          {1.5e6, 1.52, kVin12V}, {600e3, 0.8, kVin12V},  {1.5e6, 1.52, 2700},
                          {300e3, 0.5, 3300}};
  for (const auto& point : points) {
    driver.next().tsw = tsw_for(point.fsw);
    driver.next().ref_code = code_for(point.vout);
    driver.set_vin(point.vin);
    driver.run(4 * 64 + 8);
    driver.settle();
    std::printf("%.0f kHz, %.2f V from VIN_AVG %u\n", point.fsw / 1e3, point.vout, point.vin);
    driver.start(0x11);
    driver.wait_idle();
    driver.print_pulses();
  }

  std::printf("MIN_ON clamp\n");
  driver.next().tsw = tsw_for(1.5e6);
  driver.next().ref_code = code_for(0.5);
  driver.set_vin(kVin12V);
  driver.next().min_on = 20;
  driver.run(4 * 64 + 8);
  driver.settle();
  driver.start(0x22);
  driver.wait_idle();
  driver.print_pulses();

  std::printf("8191 clamp\n");
  driver.next().min_on = 8;
  driver.next().ref_code = 4095;
  driver.next().tsw = 65535;
  driver.set_vin(kVinFloorCode);
  driver.run(4 * 64 + 8);
  driver.settle();
  driver.start(0x44);
  driver.wait_idle();
  driver.print_pulses();
}

// BASE_TON on and next to an exact half, and at the register extremes
void ton_rounding(Driver& driver, uint64_t) {
  begin(driver, 0x0F);
  struct Point {
    uint32_t ref_code;
    uint32_t tsw;
    uint32_t vin;
  };
  const Point points[] = {{3026, 39347, kVin12V}, {1500, 16016, kVin12V}, {3037, 14027, kVin12V},
                          {3082, 64766, 2666},    {3040, 42240, 1024},    {4095, 65535, 4095},
                          {4095, 65535, kVinFloorCode}, {1000, 8533, 500}};
  for (const auto& point : points) {
    driver.next().ref_code = point.ref_code;
    driver.next().tsw = point.tsw;
    driver.set_vin(point.vin);
    while (driver.bench().outputs_at(driver.bench().edge()).vin_avg != point.vin) driver.step();
    driver.settle();

    // Score the settled value against integer rounding
    const uint32_t min_on = driver.next().min_on;
    const int expected = exact_base_ton(point.ref_code, point.tsw, point.vin, min_on);
    const auto seen = static_cast<int>(driver.bench().outputs_at(driver.bench().edge()).base_ton);
    driver.checker().checks().base_ton_formula.score(
        seen == expected, "R=" + std::to_string(point.ref_code) + " TSW=" + std::to_string(point.tsw) +
                              " VIN_AVG=" + std::to_string(point.vin) + ": BASE_TON " + std::to_string(seen) +
                              ", exact rounding gives " + std::to_string(expected));
    std::printf("R=%u TSW=%u VIN_AVG=%u: BASE_TON %d, exact rounding %d (%.5f)\n", point.ref_code, point.tsw,
                point.vin, seen, expected, base_ton_ideal(point.ref_code, point.tsw, point.vin));
    driver.start(0x11);
    driver.wait_idle();
    driver.print_pulses();
  }
}

// Balance correction and insertion offset, with the offset matched to the line
void balance_offset(Driver& driver, uint64_t) {
  begin(driver, kAllPhases);
  const LineSetup line = normal_line(700.0, 80.0);
  set_lines(driver, line);
  const int matched = static_cast<int>(std::lround((line.insertion_ps + line.clock_to_out_ps) / kFineLsbPicoseconds));
  driver.next().ins_offset.fill(static_cast<uint32_t>(matched));
  driver.checker().set_offset_matched(true);
  driver.step();
  std::printf("insertion offset %d LSB against %.0f ps\n", matched, line.insertion_ps + line.clock_to_out_ps);
  for (int balance : {-31, -12, -1, 0, 1, 12, 31}) {
    driver.next().correction.fill(balance);
    driver.step();
    driver.start(kAllPhases);
    driver.wait_idle();
    driver.print_pulses();
  }
  driver.checker().set_offset_matched(false);

  std::printf("offset sweep\n");
  for (uint32_t offset : {0u, 1u, 17u, 31u}) {
    driver.next().ins_offset.fill(offset);
    driver.next().correction.fill(3);
    driver.step();
    driver.start(0x81);
    driver.wait_idle();
    driver.print_pulses();
  }

  std::printf("MIN_ON clamp through balance and offset\n");
  driver.next().ref_code = 200;
  driver.next().correction.fill(-31);
  driver.next().ins_offset.fill(31);
  driver.settle();
  driver.start(0x3);
  driver.wait_idle();
  driver.print_pulses();
}

// Several starts in one cycle, as under boost
void boost(Driver& driver, uint64_t) {
  begin(driver, kAllPhases);
  for (int phase = 0; phase < kPhases; ++phase) driver.next().correction[phase] = phase * 3 - 10;
  driver.step();
  driver.start(kAllPhases);
  driver.wait_idle();
  driver.print_pulses();
  driver.next().fine_mode = 0;
  driver.start(kAllPhases);
  driver.wait_idle();
  driver.print_pulses();
  driver.next().fine_mode = 0x55;
  driver.start(0x0F);
  driver.start(0xF0);
  driver.wait_idle();
  driver.print_pulses();
}

// Stages disabled while pulses are in flight
void stages_drop(Driver& driver, uint64_t) {
  begin(driver, 0x3);
  const int count = exact_base_ton(kCodeDefault, kTswDefault, kVin12V, 8) >> kFineBits;
  driver.start(0xF);
  driver.run(10);
  driver.next().stages_enable = false;
  driver.run(3);
  driver.next().stages_enable = true;
  driver.wait_idle();
  driver.print_pulses();

  std::printf("stages dropped at the launch\n");
  driver.start(0x1);
  driver.run(static_cast<uint64_t>(count));
  driver.next().stages_enable = false;
  driver.run(2);
  driver.next().stages_enable = true;
  driver.wait_idle();
  driver.print_pulses();

  std::printf("normal pulses after the drops\n");
  driver.run(40);
  driver.start(0xF);
  driver.wait_idle();
  driver.print_pulses();
}

// Stage disables around the clear of the pulse flop, and a start the disable refuses
void cut_after_pulse(Driver& driver, uint64_t) {
  constexpr uint32_t kMask = 0x2A;
  begin(driver, kAllPhases);
  LineSetup stuck_low = normal_line(500.0, 60.0);
  stuck_low.mode = LineMode::kStuckLow;
  LineSetup stuck_high = stuck_low;
  stuck_high.mode = LineMode::kStuckHigh;
  driver.bench().set_line(1, stuck_low);
  driver.bench().set_line(5, stuck_high);
  driver.run(8);
  const int base = exact_base_ton(kCodeDefault, kTswDefault, kVin12V, 8);
  const int count = phase_on_time(base, 0, 0, 8, true).count;
  std::printf("phase 1 stuck low, phase 3 normal, phase 5 stuck high, C=%d\n", count);

  // Disable the stages from cycle S+C+after for a number of cycles
  for (int after : {1, 2, 3}) {
    for (int hold : {1, 4}) {
      std::printf("stages disabled from cycle S+C+%d for %d cycles\n", after, hold);
      driver.start(kMask);
      driver.run(static_cast<uint64_t>(count + after));
      driver.next().stages_enable = false;
      driver.run(static_cast<uint64_t>(hold));
      driver.next().stages_enable = true;
      driver.wait_idle();
      driver.print_pulses();
    }
  }

  // Strobe starts with the stages disabled and a balance that moves the tap
  std::printf("start strobes with the stages disabled\n");
  driver.next().correction.fill(5);
  driver.next().stages_enable = false;
  driver.start(kMask);
  driver.next().stages_enable = true;
  driver.run(static_cast<uint64_t>(count + 8));
  driver.print_pulses();

  std::printf("pulses after the refused starts\n");
  driver.next().correction.fill(0);
  driver.run(2);
  driver.start(kMask);
  driver.wait_idle();
  driver.print_pulses();
}

// Reset in mid-pulse, then a start in the first cycle after release
void reset_pulse(Driver& driver, uint64_t) {
  begin(driver, 0x0F);
  driver.start(kAllPhases);
  driver.run(20);
  std::printf("reset 700 ps into cycle %llu\n", (unsigned long long)driver.bench().edge());
  driver.bench().assert_reset_after(700);
  driver.run(6);
  driver.next().rst_n = true;
  driver.start_now(0x8);
  driver.wait_idle();
  driver.print_pulses();
  driver.settle();
  driver.start(kAllPhases);
  driver.wait_idle();
  driver.print_pulses();
}

// Random traffic from a seed
void random_traffic(Driver& driver, uint64_t seed) {
  constexpr uint64_t kCycles = 200000;
  Generator generator(seed);
  begin(driver, static_cast<uint32_t>(generator.next() & kAllPhases));
  uint64_t stage_hold = 0;
  uint64_t printed = 0;
  for (uint64_t cycle = 0; cycle < kCycles; ++cycle) {
    Inputs& next = driver.next();
    bool timing_change = false;

    // Slow inputs
    if (generator.uniform() < 0.02) next.correction[generator.next() % kPhases] = static_cast<int>(generator.next() % 63) - 31;
    if (generator.uniform() < 0.003) {
      const int step = static_cast<int>(generator.next() % 101) - 50;
      next.ref_code = static_cast<uint32_t>(std::clamp(static_cast<int>(next.ref_code) + step, 200, 3500));
    }
    if (generator.uniform() < 0.0005) driver.set_vin(2500 + static_cast<uint32_t>(generator.next() % 1001));
    if (generator.uniform() < 0.001) next.fine_mode ^= 1u << (generator.next() % kPhases);
    if (generator.uniform() < 0.0005) {
      next.tsw = tsw_for(generator.uniform(300e3, 1.5e6));
      timing_change = true;
    }
    if (generator.uniform() < 0.0005) {
      next.ins_offset[generator.next() % kPhases] = static_cast<uint32_t>(generator.next() % 32);
      timing_change = true;
    }
    if (generator.uniform() < 0.0003) {
      next.min_on = 1 + static_cast<uint32_t>(generator.next() % 16);
      next.min_off = static_cast<uint32_t>(generator.next() % 41);
      timing_change = true;
    }

    // Line behaviour changes only on an idle phase
    const int line_phase = static_cast<int>(generator.next() % kPhases);
    if (generator.uniform() < 0.002 && driver.checker().phase_free(line_phase)) {
      LineSetup line = normal_line(generator.uniform(300.0, 800.0), generator.uniform(30.0, 100.0));
      const double pick = generator.uniform();
      if (pick < 0.1) line.mode = LineMode::kStuckLow;
      if (pick >= 0.1 && pick < 0.2) line.mode = LineMode::kStuckHigh;
      driver.bench().set_line(line_phase, line);
    }

    // Stage drops
    if (stage_hold > 0 && --stage_hold == 0) next.stages_enable = true;
    if (stage_hold == 0 && generator.uniform() < 0.0002) {
      next.stages_enable = false;
      stage_hold = 1 + generator.next() % 5;
    }

    // Starts on free phases, never with a timing change or on disabled stages
    uint32_t starts = 0;
    if (!timing_change && next.stages_enable && stage_hold == 0) {
      for (int phase = 0; phase < kPhases; ++phase) {
        if (driver.checker().phase_free(phase) && generator.uniform() < 0.01) starts |= 1u << phase;
      }
    }
    next.start = starts;
    driver.step();
    next.start = 0;

    // Rare asynchronous reset
    if (generator.uniform() < 0.00005) {
      const uint64_t offset = 1 + generator.next() % (kPeriodPs - 2);
      std::printf("random: reset %llu ps into cycle %llu\n", (unsigned long long)offset,
                  (unsigned long long)driver.bench().edge());
      driver.bench().assert_reset_after(offset);
      driver.run(3 + generator.next() % 4);
      driver.next().rst_n = true;
      driver.step();
    }
    if (driver.checker().pulses_scored() >= printed + 500) {
      printed = driver.checker().pulses_scored();
      std::printf("random: cycle %llu, %llu pulses scored\n", (unsigned long long)driver.bench().edge(),
                  (unsigned long long)printed);
    }
    driver.checker().take_closed();
  }
  driver.wait_idle();
}

}  // namespace

Driver::Driver(OntimeBench& bench, OntimeChecker& checker, uint64_t cycle_budget)
    : bench_(bench), checker_(checker), limit_(cycle_budget) {}

void Driver::step() {
  if (bench_.edge() >= limit_) {
    throw WatchdogExpired("cycle watchdog expired at cycle " + std::to_string(bench_.edge()));
  }
  Inputs& next = bench_.next();
  next.vin_valid = (bench_.edge() + 1) % kVinInterval == 0;
  next.vin_sample = vin_code_;
  bench_.cycle();
  checker_.after_cycle();
}

void Driver::run(uint64_t cycles) {
  for (uint64_t index = 0; index < cycles; ++index) step();
}

void Driver::reset(uint64_t cycles) {
  bench_.next().rst_n = false;
  run(cycles);
  bench_.next().rst_n = true;
  step();
}

void Driver::start(uint32_t mask) {
  auto all_free = [&]() {
    for (int phase = 0; phase < kPhases; ++phase) {
      if (((mask >> phase) & 1u) && !checker_.phase_free(phase)) return false;
    }
    return true;
  };
  while (!all_free()) step();
  start_now(mask);
}

void Driver::start_now(uint32_t mask) {
  bench_.next().start = mask;
  step();
  bench_.next().start = 0;
}

void Driver::wait_idle() {
  step();
  step();
  while (!checker_.all_idle()) step();
}

void Driver::settle() { run(kSettleCycles); }

void Driver::print_pulses() {
  for (const auto& pulse : checker_.take_closed()) std::printf("  %s\n", describe_pulse(pulse).c_str());
}

const std::vector<Case>& cases() {
  static const std::vector<std::string> kCore = {"pulse_count",    "pulse_signals",   "pwm_edges", "pwm_bound",
                                                 "idle_quiet",     "base_ton_window", "vin_avg",   "eop_level",
                                                 "reset_values"};
  auto with = [](std::vector<std::string> extra) {
    std::vector<std::string> list = kCore;
    list.insert(list.end(), extra.begin(), extra.end());
    return list;
  };
  static const std::vector<Case> kCases = {
      {"fine_codes", 20000, with({"pulse_tap", "verdict", "pwm_width", "pwm_command", "base_ton_formula"}), fine_codes},
      {"late_eop", 20000, with({"pulse_tap", "verdict", "pwm_width", "pwm_command"}), late_eop},
      {"stuck_eop", 20000, with({"verdict"}), stuck_eop},
      {"coarse_rounding", 40000, with({"pwm_width"}), coarse_rounding},
      {"ton_range", 60000, with({"base_ton_formula", "pulse_tap"}), ton_range},
      {"ton_rounding", 20000, with({"base_ton_formula", "pulse_tap"}), ton_rounding},
      {"balance_offset", 30000, with({"offset_residual", "pwm_command", "pulse_tap"}), balance_offset},
      {"boost", 20000, with({"pulse_tap", "verdict"}), boost},
      {"stages_drop", 20000, with({"stage_cut"}), stages_drop},
      {"cut_after_pulse", 20000, with({"stage_cut", "verdict", "pulse_tap"}), cut_after_pulse},
      {"reset_pulse", 20000, with({"reset_cut"}), reset_pulse},
      {"random", 260000, with({"verdict", "pulse_tap"}), random_traffic},
  };
  return kCases;
}

}  // namespace mrt::tb
