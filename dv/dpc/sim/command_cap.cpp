// Package power capping, instant trips and the energy counter

#include <algorithm>
#include <array>
#include <cmath>
#include <iostream>
#include <string>
#include <vector>

#include "commands.h"
#include "random.h"
#include "scenario.h"
#include "stimulus.h"

namespace dpc::sim {

using mrt::bench::Random;


namespace {

constexpr double kPowerLsbW = 62.5e-6;
constexpr double kLowDemandA = 30.0;
constexpr double kHighDemandA = 100.0;
constexpr double kSettleS = 20e-6;
constexpr double kDefaultRunS = 1.2e-3;
constexpr double kSteadyShare = 0.3;
constexpr double kAverageLimit = 0.02;
constexpr double kOvershootLimit = 0.05;
constexpr uint32_t kCapSwingLimit = 2;
constexpr int kTripLatencyLimit = 10;
constexpr uint32_t kTickDiv = 399;
constexpr uint32_t kLongK = 6;
constexpr uint32_t kShortK = 3;
constexpr double kShortLimitRatio = 1.04;
constexpr double kEnergyReadS = 100e-6;
constexpr double kEnergyTolerance = 0.01;
constexpr int kCauseCapFloor = 4;

// Loop settings of the bench; --set overrides any of them
struct LoopSettings {
  uint32_t long_kp = 300;
  uint32_t long_ki = 40;
  uint32_t short_kp = 1000;
  uint32_t short_ki = 200;
  uint32_t err_shift = 8;
  uint32_t period_m1 = 4;
  uint32_t raise_step = 4;
  uint32_t floor_ticks = 16;
  uint32_t cap_floor = 16;
};

uint32_t power_code(double watts) { return static_cast<uint32_t>(std::min(watts / kPowerLsbW, 67108863.0)); }

// Package power of the plant with every domain at the demand and no cap
double uncapped_power(const Options& options, double demand, int domains) {
  DomainPlant plant(plant_params(options), 1);
  plant.set_demand(demand, 0.0);
  plant.settle();
  return plant.power() * domains;
}

// Running package power, averaged per microsecond as the meter's long window does it
class PowerWatch {
 public:
  PowerWatch(Bench& bench, uint32_t long_k) : bench_(bench), long_k_(long_k) {
    bench_.add_monitor([this](const EdgeView& view) { on_edge(view); });
  }

  void arm(double limit_w) {
    limit_w_ = limit_w;
    armed_ = true;
  }

  double average_w() const { return average_w_; }
  double peak_average_w() const { return peak_average_w_; }
  const std::vector<double>& history() const { return history_; }
  const std::vector<std::array<uint32_t, kMaxDomains>>& caps() const { return caps_; }
  double telemetry_energy() const { return telemetry_energy_; }
  void start_energy(uint64_t first_tick_edge) {
    energy_on_ = true;
    next_tick_edge_ = first_tick_edge;
  }

 private:
  Bench& bench_;
  uint32_t long_k_;
  double limit_w_ = 0.0;
  bool armed_ = false;
  double sum_w_ = 0.0;
  int count_ = 0;
  double average_w_ = 0.0;
  bool started_ = false;
  double peak_average_w_ = 0.0;
  std::vector<double> history_;
  std::vector<std::array<uint32_t, kMaxDomains>> caps_;
  std::array<uint64_t, kMaxDomains> tel_power_{};
  double telemetry_energy_ = 0.0;
  bool energy_on_ = false;
  uint64_t next_tick_edge_ = 0;

  void on_edge(const EdgeView& view) {
    double power = 0.0;
    for (int domain = 0; domain < bench_.domains(); ++domain) {
      power += bench_.plant(domain).power();
      if (view.inputs->tel_valid[domain]) {
        tel_power_[domain] = static_cast<uint64_t>(view.inputs->tel_volt[domain]) * view.inputs->tel_cur[domain];
      }
    }
    if (energy_on_ && view.edge >= next_tick_edge_) {
      next_tick_edge_ += kTickDiv + 1;
      for (int domain = 0; domain < bench_.domains(); ++domain) telemetry_energy_ += static_cast<double>(tel_power_[domain]);
    }
    sum_w_ += power;
    if (++count_ < static_cast<int>(kTickDiv + 1)) return;
    const double microsecond = sum_w_ / count_;
    sum_w_ = 0.0;
    count_ = 0;
    if (!started_) {
      average_w_ = microsecond;
      started_ = true;
    }
    average_w_ += (microsecond - average_w_) / static_cast<double>(1u << long_k_);
    if (!armed_) return;
    peak_average_w_ = std::max(peak_average_w_, average_w_);
    history_.push_back(average_w_);
    std::array<uint32_t, kMaxDomains> caps{};
    for (int domain = 0; domain < bench_.domains(); ++domain) caps[domain] = view.outputs->cap_value[domain];
    caps_.push_back(caps);
  }
};

void configure_loops(Scenario& scenario, const LoopSettings& loops, double limit_w) {
  scenario.set("LIM_LONG_LIMIT", 0, "POWER", power_code(limit_w));
  scenario.set("LIM_SHORT_LIMIT", 0, "POWER", power_code(limit_w * kShortLimitRatio));
  scenario.set("LIM_LONG_GAINS", 0, "KP", loops.long_kp);
  scenario.set("LIM_LONG_GAINS", 0, "KI", loops.long_ki);
  scenario.set("LIM_SHORT_GAINS", 0, "KP", loops.short_kp);
  scenario.set("LIM_SHORT_GAINS", 0, "KI", loops.short_ki);
  scenario.set("LIM_ERR_SHIFT", 0, "LONG", loops.err_shift);
  scenario.set("LIM_ERR_SHIFT", 0, "SHORT", loops.err_shift);
  scenario.set("LIM_CTL", 0, "PERIOD_M1", loops.period_m1);
  scenario.set("LIM_CTL", 0, "RAISE_STEP", loops.raise_step);
  scenario.set("LIM_CTL", 0, "FLOOR_TICKS", loops.floor_ticks);
  scenario.set("PKG_AVG_K", 0, "LONG_K", kLongK);
  scenario.set("PKG_AVG_K", 0, "SHORT_K", kShortK);
  scenario.set("TICK", 0, "DIV", kTickDiv);
  for (int domain = 0; domain < scenario.domains(); ++domain) scenario.set("LIM_CAPS", domain, "FLOOR", loops.cap_floor);
  scenario.flush();
}

// Latest package power from the telemetry at the ports, as the meter sums it
struct TelemetrySum {
  std::array<uint64_t, kMaxDomains> power{};
  std::array<uint32_t, kMaxDomains> current{};
  uint64_t total() const {
    uint64_t sum = 0;
    for (auto value : power) sum += value;
    return sum;
  }
};

// Ramp domain 0 slowly over an instant limit and time the throttle and PROCHOT
void measure_trip(Scenario& scenario, bool package, double ramp_to_a) {
  Bench& bench = scenario.bench();
  Report& report = scenario.report();
  const std::string name = package ? "package peak-power trip latency" : "domain peak-current trip latency";
  const int domains = scenario.domains();
  TelemetrySum sum;
  for (int domain = 0; domain < domains; ++domain) {
    sum.current[domain] = bench.inputs().tel_cur[domain];
    sum.power[domain] = static_cast<uint64_t>(bench.inputs().tel_volt[domain]) * bench.inputs().tel_cur[domain];
  }

  // Set the limit halfway up the ramp
  const double start_a = bench.plant(0).demand();
  const uint32_t peak_current = cur_code(bench.plant(0).regulator_current() + (ramp_to_a - start_a) / 2.0);
  const uint64_t peak_power = sum.total() + sum.power[0] / 4;
  if (package) {
    scenario.write("PKG_PEAK_POWER", 0, static_cast<uint32_t>(peak_power));
  } else {
    scenario.set("PWR_PEAK", 0, "CURRENT", peak_current);
    scenario.flush();
  }
  if (bench.outputs().thr_level[0] != 0 || !bench.outputs().prochot_n) {
    report.fail(name, "the throttle or PROCHOT was already raised before the ramp");
    return;
  }

  int64_t sample_edge = -1;
  int64_t level_edge = -1;
  int64_t prochot_edge = -1;
  const size_t monitor = bench.add_monitor([&](const EdgeView& view) {
    if (sample_edge < 0) {
      for (int domain = 0; domain < domains; ++domain) {
        if (!view.inputs->tel_valid[domain]) continue;
        sum.current[domain] = view.inputs->tel_cur[domain];
        sum.power[domain] = static_cast<uint64_t>(view.inputs->tel_volt[domain]) * view.inputs->tel_cur[domain];
        const bool over = package ? sum.total() > peak_power : domain == 0 && sum.current[0] > peak_current;
        if (over) sample_edge = static_cast<int64_t>(view.edge);
      }
      return;
    }
    if (level_edge < 0 && view.outputs->thr_level[0] != 0) level_edge = static_cast<int64_t>(view.edge);
    if (prochot_edge < 0 && !view.outputs->prochot_n) prochot_edge = static_cast<int64_t>(view.edge);
  });
  bench.plant(0).set_demand(ramp_to_a, 2e-6);
  bench.run_until([&]() { return level_edge >= 0 && prochot_edge >= 0; }, Bench::edges_of(4e-6));
  const int level_latency = sample_edge >= 0 && level_edge >= 0 ? static_cast<int>(level_edge - sample_edge) + 1 : -1;
  const int prochot_latency = sample_edge >= 0 && prochot_edge >= 0 ? static_cast<int>(prochot_edge - sample_edge) + 1 : -1;
  report.check(name,
               level_latency >= 0 && prochot_latency >= 0 && level_latency <= kTripLatencyLimit &&
                   prochot_latency <= kTripLatencyLimit,
               format("sample over the limit registered at edge %lld; throttle after %d cycles, PROCHOT after %d, limit %d",
                      static_cast<long long>(sample_edge), level_latency, prochot_latency, kTripLatencyLimit));

  // Take the limit away and come back down
  if (package) {
    scenario.write("PKG_PEAK_POWER", 0, 0x3FFFFFF);
  } else {
    scenario.set("PWR_PEAK", 0, "CURRENT", 4095);
    scenario.flush();
  }
  bench.plant(0).set_demand(start_a, 2e-6);
  bench.remove_monitor(monitor);
  bench.run_edges(Bench::edges_of(6e-6));
}

void check_energy(Scenario& scenario, const PowerWatch& watch, const std::vector<uint64_t>& reads) {
  Report& report = scenario.report();
  bool rising = true;
  for (size_t index = 1; index < reads.size(); ++index) rising = rising && reads[index] >= reads[index - 1];
  const double read = reads.empty() ? 0.0 : static_cast<double>(reads.back());
  const double expected = watch.telemetry_energy();
  const double error = expected > 0.0 ? std::fabs(read - expected) / expected : 1.0;
  report.check("energy counter", rising && reads.size() > 2 && error < kEnergyTolerance,
               format("%zu reads, never falling: %s; last %.0f units against %.0f summed from the telemetry at the ports "
                      "(%.3f %%); every read is scored exactly by the model",
                      reads.size(), rising ? "yes" : "no", read, expected, error * 100.0));
}

int run_loop(const Options& options, const std::string& scenario_case) {
  Report report(std::cout);
  Scenario scenario(options, report);
  if (!scenario.ready()) return report.finish();
  Bench& bench = scenario.bench();
  Stimulus stimulus(bench);
  const int domains = scenario.domains();
  LoopSettings loops;
  const bool floor_case = scenario_case == "floor";
  const bool current_case = scenario_case == "cur_limited";
  const double ratio = floor_case ? 8.0 : options.ratio;
  const double high = options.load_given ? options.load.to : kHighDemandA;
  const double low = options.load_given ? options.load.from : kLowDemandA;
  const double limit_w = uncapped_power(options, high, domains) / ratio;
  if (floor_case) loops.floor_ticks = 4;

  // Keep the loop gain as the domain count changes the power per cap code
  const uint32_t scale = static_cast<uint32_t>(kMaxDomains / domains);
  loops.long_kp *= scale;
  loops.long_ki *= scale;
  loops.short_kp *= scale;
  loops.short_ki *= scale;
  report.note(format("case %s: uncapped package power %.1f W, long limit %.1f W (load %.0f %% of it)",
                     scenario_case.c_str(), uncapped_power(options, high, domains), limit_w, ratio * 100.0));

  for (int domain = 0; domain < domains; ++domain) {
    bench.plant(domain).set_demand(low, 0.0);
    bench.plant(domain).settle();
  }
  PowerWatch watch(bench, kLongK);
  scenario.start();
  scenario.configure_defaults();
  configure_loops(scenario, loops, limit_w);
  if (current_case) {
    scenario.set("LIM_CUR_LIMIT", 0, "CURRENT", cur_code(high * 0.55));
    scenario.set("LIM_CUR_LIMIT", 0, "ERR_SHIFT", 0);
    scenario.set("LIM_CUR_GAINS", 0, "KP", 2000);
    scenario.set("LIM_CUR_GAINS", 0, "KI", 600);
    scenario.flush();
  }
  scenario.apply_option_settings();
  scenario.commit_all();
  scenario.enable(true);
  watch.start_energy(bench.edge() + kTickDiv + 1);
  bench.run_edges(Bench::edges_of(kSettleS));

  // Instant trips, with the load below the long limit
  if (scenario_case == "default") {
    measure_trip(scenario, false, low + 20.0);
    measure_trip(scenario, true, low + 20.0);
  }

  // Step every domain to the high load and hold it
  watch.arm(limit_w);
  for (int domain = 0; domain < domains; ++domain) bench.plant(domain).set_demand(high, 1e-6);
  const double run_s = options.until_s > 0.0 ? options.until_s : kDefaultRunS;
  const uint64_t end = Bench::edges_of(run_s);
  const uint64_t release_edge = current_case ? bench.edge() + (end - bench.edge()) / 2 : 0;
  std::vector<uint64_t> energy_reads;
  uint64_t next_read = bench.edge();
  bool released = false;
  int64_t released_edge = -1;
  int64_t caught_up_edge = -1;
  bool prochot_seen = false;
  while (bench.edge() < end) {
    if (bench.edge() >= next_read) {
      next_read = bench.edge() + Bench::edges_of(kEnergyReadS);
      energy_reads.push_back(scenario.read_energy());
      scenario.read("PKG_LONG_AVG", 0);
      scenario.read("PKG_SHORT_AVG", 0);
      for (int domain = 0; domain < domains; ++domain) scenario.read("DOM_CUR_AVG", domain);
    }
    if (current_case && !released && bench.edge() >= release_edge) {
      released = true;
      scenario.set("LIM_CUR_LIMIT", 0, "CURRENT", 4095);
      scenario.flush();
      scenario.write("COMMIT", 0, 1u << 16);
      released_edge = static_cast<int64_t>(bench.edge());
    }
    bench.run_edges(16);
    prochot_seen = prochot_seen || !bench.outputs().prochot_n;
    if (released && caught_up_edge < 0 && domains > 1 &&
        bench.outputs().cap_value[0] + kCapSwingLimit >= bench.outputs().cap_value[1]) {
      caught_up_edge = static_cast<int64_t>(bench.edge());
    }
  }
  energy_reads.push_back(scenario.read_energy());

  // Judge the loop from the bench's own average of the plant's power
  const auto& history = watch.history();
  const size_t steady_from = static_cast<size_t>(history.size() * (1.0 - kSteadyShare));
  double steady_sum = 0.0;
  std::array<uint32_t, kMaxDomains> low_cap{255, 255, 255, 255};
  std::array<uint32_t, kMaxDomains> high_cap{};
  const size_t cap_from = current_case ? history.size() / 4 : steady_from;
  const size_t cap_to = current_case ? history.size() / 2 : history.size();
  for (size_t index = steady_from; index < history.size(); ++index) steady_sum += history[index];
  for (size_t index = cap_from; index < cap_to; ++index) {
    for (int domain = 0; domain < domains; ++domain) {
      low_cap[domain] = std::min(low_cap[domain], watch.caps()[index][domain]);
      high_cap[domain] = std::max(high_cap[domain], watch.caps()[index][domain]);
    }
  }
  const size_t steady_count = history.size() - steady_from;
  const double steady_w = steady_count > 0 ? steady_sum / steady_count : 0.0;
  uint32_t swing = 0;
  std::string caps_text;
  for (int domain = 0; domain < domains; ++domain) {
    swing = std::max(swing, high_cap[domain] - low_cap[domain]);
    caps_text += format("%s%u..%u", domain ? ", " : "", low_cap[domain], high_cap[domain]);
  }

  if (floor_case) {
    int floor_entries = 0;
    for (const auto& entry : scenario.drain_log()) floor_entries += entry.cause() == kCauseCapFloor ? 1 : 0;
    report.check("cap at floor", low_cap[0] == loops.cap_floor && high_cap[0] == loops.cap_floor,
                 format("caps in the last %.0f %% of the run: %s, floor %u", kSteadyShare * 100.0, caps_text.c_str(),
                        loops.cap_floor));
    report.check("floor PROCHOT and log", prochot_seen && floor_entries > 0,
                 format("PROCHOT %s, %d cap-floor entries", prochot_seen ? "asserted" : "never asserted", floor_entries));
  } else {
    const double error = std::fabs(steady_w - limit_w) / limit_w;
    const double overshoot = watch.peak_average_w() / limit_w - 1.0;
    report.check("steady-state average", error <= kAverageLimit,
                 format("%.2f W against a limit of %.2f W (%+.2f %%, limit %.0f %%), over the last %.0f %% of the run",
                        steady_w, limit_w, (steady_w / limit_w - 1.0) * 100.0, kAverageLimit * 100.0,
                        kSteadyShare * 100.0));
    report.check("average overshoot", overshoot <= kOvershootLimit,
                 format("peak of the long-window average %.2f W, %+.2f %% of the limit (limit %.0f %%)",
                        watch.peak_average_w(), overshoot * 100.0, kOvershootLimit * 100.0));
    if (current_case) {
      report.note(format("caps before the release, from a quarter to half of the run: %s (the current loop is still "
                         "settling there, so no swing limit is applied)", caps_text.c_str()));
    } else {
      report.check("cap oscillation", swing <= kCapSwingLimit,
                   format("cap range per domain %s (largest swing %u codes, limit %u)", caps_text.c_str(), swing,
                          kCapSwingLimit));
    }
  }
  if (current_case) {
    const int64_t ticks = caught_up_edge >= 0 ? (caught_up_edge - released_edge) / (kTickDiv + 1) / (loops.period_m1 + 1) : -1;
    const int64_t bound = (255 / loops.raise_step) + 4;
    report.check("no windup on release", caught_up_edge >= 0 && ticks <= bound,
                 format("domain 0's cap came within %u codes of domain 1's %lld control ticks after its current limit "
                        "was lifted (bound %lld, from the raise step)",
                        kCapSwingLimit, static_cast<long long>(ticks), static_cast<long long>(bound)));
  }
  check_energy(scenario, watch, energy_reads);
  return scenario.finish();
}

// Torn-read check: reads of the energy placed at every cycle around updates
// that carry into the high word
int run_energy_carry(const Options& options) {
  Report report(std::cout);
  Scenario scenario(options, report);
  if (!scenario.ready()) return report.finish();
  Bench& bench = scenario.bench();
  Stimulus stimulus(bench);
  const int domains = scenario.domains();
  for (int domain = 0; domain < domains; ++domain) stimulus.tel_codes(domain, kVoltMax, kVoltMax);
  scenario.start();
  scenario.configure_defaults();
  scenario.set("TICK", 0, "DIV", static_cast<uint32_t>(domains + 7));
  scenario.flush();
  scenario.apply_option_settings();
  scenario.commit_all();
  scenario.enable(true);

  Random random(Random::mix(options.seed));
  std::vector<uint64_t> reads;
  std::vector<uint64_t> read_edges;
  uint32_t carries = 0;
  uint64_t gap = 0;
  const uint64_t period = static_cast<uint64_t>(domains + 8);
  std::vector<bool> phases(period, false);
  std::vector<bool> carry_phases(period, false);
  const uint64_t end = bench.edge() + Bench::edges_of(options.until_s > 0.0 ? options.until_s : 60e-6);
  while (bench.edge() < end) {
    const uint64_t start = bench.edge();
    const uint64_t value = scenario.read_energy();
    phases[start % period] = true;
    if (!reads.empty() && (value >> 32) != (reads.back() >> 32)) {
      ++carries;
      carry_phases[start % period] = true;
      carry_phases[read_edges.back() % period] = true;
    }
    reads.push_back(value);
    read_edges.push_back(start);
    bench.run_edges(gap);
    gap = random.next() % period;
  }
  bool rising = true;
  for (size_t index = 1; index < reads.size(); ++index) rising = rising && reads[index] >= reads[index - 1];
  size_t phases_hit = 0;
  size_t carry_hit = 0;
  for (uint64_t phase = 0; phase < period; ++phase) {
    phases_hit += phases[phase] ? 1 : 0;
    carry_hit += carry_phases[phase] ? 1 : 0;
  }
  report.check("energy reads never torn", rising && carries >= 3 && phases_hit == period,
               format("%zu low-then-high reads, starting at %zu of the %llu phases of the update period, %u carries "
                      "into the high word with reads at %zu phases just before or after one; never falling: %s",
                      reads.size(), phases_hit, static_cast<unsigned long long>(period), carries, carry_hit,
                      rising ? "yes" : "no"));
  return scenario.finish();
}

}  // namespace

int run_cap(const Options& options) {
  const std::string scenario_case = options.scenario.empty() ? "default" : options.scenario;
  if (scenario_case == "energy_carry") return run_energy_carry(options);
  if (scenario_case == "default" || scenario_case == "floor" || scenario_case == "cur_limited") {
    return run_loop(options, scenario_case);
  }
  std::cout << "mrt_dpc_sim: unknown cap case '" << scenario_case << "'\nTEST FAILED" << std::endl;
  return 1;
}

}  // namespace dpc::sim
