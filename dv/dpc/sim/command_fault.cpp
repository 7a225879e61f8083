// Sense, telemetry, log and bus faults

#include <algorithm>
#include <array>
#include <deque>
#include <iostream>
#include <string>
#include <vector>

#include "commands.h"
#include "scenario.h"
#include "stimulus.h"

namespace dpc::sim {

uint32_t power_code_of(double volts, double amperes);

namespace {

constexpr double kBaseDemandA = 40.0;
constexpr double kSettleS = 5e-6;
constexpr double kAfterFaultS = 8e-6;
constexpr uint32_t kSenseTimeout = 400;
constexpr uint32_t kStuckCount = 64;
constexpr uint32_t kTelemTimeout = 400;
constexpr uint32_t kBlindLevel = 2;
constexpr uint32_t kStaleLevel = 1;
constexpr uint32_t kFailsafeCap = 128;
constexpr uint32_t kStaleCurrent = 800;
constexpr int kCauseCapFloor = 4;
constexpr int kCauseSenseLost = 5;
constexpr int kCauseSenseStuck = 6;
constexpr int kCauseTelemLost = 7;
constexpr int kCauseTelemReturned = 8;
constexpr int kLogDepth = 16;
constexpr int kLogEvents = 20;
constexpr uint64_t kDetectMargin = 6;
constexpr double kStaleCapS = 6e-6;

const char* cause_name(int cause) {
  static const char* const kNames[] = {"none",       "droop",      "pkg_power",     "dom_current",        "cap_floor",
                                       "sense_lost", "sense_stuck", "telem_lost", "telem_returned"};
  return cause >= 0 && cause <= 8 ? kNames[cause] : "unknown";
}

// Fast limiter settings, so caps move within a few microseconds
void fast_limiter(Scenario& scenario) {
  scenario.set("LIM_CTL", 0, "PERIOD_M1", 1);
  scenario.set("LIM_CTL", 0, "RAISE_STEP", 64);
  for (int domain = 0; domain < scenario.domains(); ++domain) {
    scenario.set("LIM_CAPS", domain, "FAILSAFE", kFailsafeCap);
    scenario.set("THR_FAULT", domain, "BLIND_LEVEL", kBlindLevel);
    scenario.set("THR_FAULT", domain, "STALE_LEVEL", kStaleLevel);
    scenario.set("DET_TIMING", domain, "SENSE_TIMEOUT", kSenseTimeout);
    scenario.set("DET_STALE", domain, "STUCK_COUNT", kStuckCount);
    scenario.set("DET_STALE", domain, "CURRENT", kStaleCurrent);
    scenario.set("PWR_CTRL", domain, "TELEM_TIMEOUT", kTelemTimeout);
  }
  scenario.flush();
}

// What one domain's outputs did over a window of edges
struct Window {
  uint64_t from = 0;
  uint64_t to = 0;
  int64_t reached_edge = -1;
  uint32_t lowest_level_after = 3;
  uint32_t highest_level = 0;
  uint32_t lowest_cap = 255;
  uint32_t highest_cap = 0;
  bool prochot = false;
};

class WindowWatch {
 public:
  WindowWatch(Bench& bench, int domain, uint64_t from, uint64_t to, uint32_t level)
      : domain_(domain), level_(level) {
    window_.from = from;
    window_.to = to;
    bench.add_monitor([this](const EdgeView& view) { on_edge(view); });
  }
  const Window& window() const { return window_; }

 private:
  int domain_;
  uint32_t level_;
  Window window_;

  void on_edge(const EdgeView& view) {
    if (view.edge < window_.from || view.edge >= window_.to) return;
    const uint32_t level = view.outputs->thr_level[domain_];
    if (window_.reached_edge < 0 && level >= level_) window_.reached_edge = static_cast<int64_t>(view.edge);
    if (window_.reached_edge >= 0) window_.lowest_level_after = std::min(window_.lowest_level_after, level);
    window_.highest_level = std::max(window_.highest_level, level);
    window_.lowest_cap = std::min(window_.lowest_cap, view.outputs->cap_value[domain_]);
    window_.highest_cap = std::max(window_.highest_cap, view.outputs->cap_value[domain_]);
    window_.prochot = window_.prochot || !view.outputs->prochot_n;
  }
};

void bring_up(Scenario& scenario, double demand) {
  Bench& bench = scenario.bench();
  for (int domain = 0; domain < scenario.domains(); ++domain) {
    bench.plant(domain).set_demand(demand, 0.0);
    bench.plant(domain).settle();
  }
  scenario.start();
  scenario.configure_defaults();
  fast_limiter(scenario);
}

void enable_and_settle(Scenario& scenario) {
  scenario.apply_option_settings();
  scenario.commit_all();
  scenario.enable(true);
  scenario.bench().run_edges(Bench::edges_of(kSettleS));
}

// Count the log entries of each cause and domain, reading the log out
std::array<std::array<int, kMaxDomains>, 9> log_counts(Scenario& scenario) {
  std::array<std::array<int, kMaxDomains>, 9> counts{};
  std::string text;
  for (const auto& entry : scenario.drain_log()) {
    if (entry.cause() >= 0 && entry.cause() <= 8) ++counts[entry.cause()][entry.domain()];
    text += format("%s%s/%d", text.empty() ? "" : ", ", cause_name(entry.cause()), entry.domain());
  }
  const uint32_t drops = scenario.read_field("LOG_STATUS", 0, "DROPS");
  scenario.report().note(format("log: %s; %u dropped", text.empty() ? "empty" : text.c_str(), drops));
  return counts;
}

// Sense lost or stuck, and telemetry lost outside the review cases
int run_port_faults(const Options& options) {
  Report report(std::cout);
  Scenario scenario(options, report);
  if (!scenario.ready()) return report.finish();
  Bench& bench = scenario.bench();
  Stimulus stimulus(bench);
  bring_up(scenario, kBaseDemandA);
  enable_and_settle(scenario);

  // Clear the entries of the bring-up, then place each fault at its time or right away
  log_counts(scenario);
  std::vector<FaultSpec> faults = options.faults;
  std::vector<std::unique_ptr<WindowWatch>> watches;
  uint64_t last_end = bench.edge();
  for (auto& fault : faults) {
    if (!fault.has_time || Bench::edges_of(fault.time_s) <= bench.edge() + 16) fault.time_s = bench.now_s() + 1e-6;
    if (fault.duration_s <= 0.0) fault.duration_s = kDefaultFaultSeconds;
    const uint64_t start = Bench::edges_of(fault.time_s);
    const uint64_t end = start + Bench::edges_of(fault.duration_s);
    const bool telemetry = fault.kind == FaultSpec::Kind::kTelemLost;
    watches.emplace_back(new WindowWatch(bench, fault.domain, start, end, telemetry ? kStaleLevel : kBlindLevel));
    last_end = std::max(last_end, end);
  }
  stimulus.schedule(faults);
  bench.run_edges(last_end - bench.edge() + Bench::edges_of(kAfterFaultS));
  const auto counts = log_counts(scenario);

  for (size_t index = 0; index < faults.size(); ++index) {
    const FaultSpec& fault = faults[index];
    const Window& window = watches[index]->window();
    const int domain = fault.domain;
    const uint64_t detect = window.reached_edge >= 0 ? static_cast<uint64_t>(window.reached_edge) - window.from : 0;
    std::string name = fault.text;
    if (fault.kind == FaultSpec::Kind::kTelemLost) {
      const uint64_t bound = kTelemTimeout + 16 + kDetectMargin;
      report.check(name + ": stale level", window.reached_edge >= 0 && detect <= bound && window.lowest_level_after >= kStaleLevel,
                   format("throttle at the stale level %u %llu cycles after the last sample could have come "
                          "(bound %llu), lowest level after %u",
                          kStaleLevel, static_cast<unsigned long long>(detect), static_cast<unsigned long long>(bound),
                          window.lowest_level_after));
      report.check(name + ": fail-safe cap", window.lowest_cap <= kFailsafeCap,
                   format("lowest cap in the outage %u, fail-safe cap %u", window.lowest_cap, kFailsafeCap));
      report.check(name + ": log", counts[kCauseTelemLost][domain] == 1 && counts[kCauseTelemReturned][domain] == 1,
                   format("%d telemetry-lost and %d returned entries for domain %d", counts[kCauseTelemLost][domain],
                          counts[kCauseTelemReturned][domain], domain));
      continue;
    }
    const bool lost = fault.kind == FaultSpec::Kind::kSenseLost;
    const uint64_t bound = (lost ? kSenseTimeout : kStuckCount) + kDetectMargin;
    report.check(name + ": blind level", window.reached_edge >= 0 && detect <= bound && window.lowest_level_after >= kBlindLevel,
                 format("throttle at the blind level %u %llu cycles into the fault (bound %llu), lowest level after %u",
                        kBlindLevel, static_cast<unsigned long long>(detect), static_cast<unsigned long long>(bound),
                        window.lowest_level_after));
    const int cause = lost ? kCauseSenseLost : kCauseSenseStuck;
    report.check(name + ": log", counts[cause][domain] == 1,
                 format("%d %s entries for domain %d", counts[cause][domain], cause_name(cause), domain));
  }
  std::string levels;
  bool recovered = true;
  for (int domain = 0; domain < scenario.domains(); ++domain) {
    recovered = recovered && bench.outputs().thr_level[domain] == 0;
    levels += format("%s%u", domain ? ", " : "", bench.outputs().thr_level[domain]);
  }
  report.check("recovery", recovered, "throttle levels at the end: " + levels);
  return scenario.finish();
}

// Telemetry lost while current-limited, at high and at low power
int run_d2(const Options& options, const std::string& which) {
  Report report(std::cout);
  Scenario scenario(options, report);
  if (!scenario.ready()) return report.finish();
  Bench& bench = scenario.bench();
  Stimulus stimulus(bench);
  const int domain = options.domain;
  const bool current_limited = which == "d2_current";
  const bool at_high = which == "d2_high";
  const double before_a = current_limited || at_high ? 120.0 : 20.0;
  const double during_a = current_limited || at_high ? 30.0 : 120.0;
  bring_up(scenario, kBaseDemandA);
  bench.plant(domain).set_demand(before_a, 0.0);
  bench.plant(domain).settle();
  if (current_limited) {
    scenario.set("LIM_CUR_LIMIT", domain, "CURRENT", cur_code(70.0));
    scenario.set("LIM_CUR_GAINS", domain, "KP", 2000);
    scenario.set("LIM_CUR_GAINS", domain, "KI", 600);
  }
  scenario.set("PWR_STALE", domain, "POWER", power_code_of(0.8, during_a));
  scenario.flush();
  scenario.set("PWR_CTRL", domain, "CUR_AVG_K", 3);
  scenario.flush();
  enable_and_settle(scenario);
  bench.run_edges(Bench::edges_of(60e-6));
  const uint32_t cap_before = bench.outputs().cap_value[domain];
  const uint64_t energy_before = scenario.read_energy();
  log_counts(scenario);
  if (current_limited) {
    report.check("current-limited before the loss", cap_before < kCapNone,
                 format("cap %u of domain %d with its current limit at 70 A", cap_before, domain));
  }

  // Lose the telemetry, then move the load
  const uint64_t start = bench.edge();
  const uint64_t outage = Bench::edges_of(options.until_s > 0.0 ? options.until_s : 60e-6);
  WindowWatch watch(bench, domain, start + kTelemTimeout + 16 + kDetectMargin, start + outage, kStaleLevel);
  WindowWatch caps(bench, domain, start + Bench::edges_of(kStaleCapS), start + outage, kStaleLevel);
  stimulus.tel_off(domain, outage);
  bench.run_edges(Bench::edges_of(2e-6));
  bench.plant(domain).set_demand(during_a, 1e-6);
  uint32_t pkg_power_read = 0;
  while (bench.edge() < start + outage - 64) {
    bench.run_edges(Bench::edges_of(5e-6));
    scenario.read_energy();
    pkg_power_read = scenario.read("PKG_POWER", 0);
    scenario.read("DOM_STATUS", domain);
  }
  bench.run_edges(start + outage - std::min(start + outage, bench.edge()));
  bench.run_edges(Bench::edges_of(20e-6));
  const uint64_t energy_after = scenario.read_energy();
  const auto counts = log_counts(scenario);
  const Window& window = watch.window();
  const Window& capped = caps.window();

  // The fail-safe cap joins the minimum and the domain's loop is held, so the
  // cap settles at the lower of the two and never walks down
  const uint32_t bound = std::min(cap_before, kFailsafeCap);
  report.check("cap through the outage", capped.lowest_cap == bound && capped.highest_cap == bound,
               format("cap %u before the loss, %u..%u from %.0f us into the outage, fail-safe cap %u", cap_before,
                      capped.lowest_cap, capped.highest_cap, kStaleCapS * 1e6, kFailsafeCap));
  report.check("no floor request from the stale domain", counts[kCauseCapFloor][domain] == 0,
               format("%d cap-floor entries for domain %d, PROCHOT %s in the outage", counts[kCauseCapFloor][domain],
                      domain, window.prochot ? "asserted" : "not asserted"));
  report.check("stale level held", window.reached_edge >= 0 && window.lowest_level_after >= kStaleLevel,
               format("lowest throttle level in the outage %u, stale level %u", window.lowest_level_after, kStaleLevel));
  report.check("energy counts on", energy_after > energy_before,
               format("energy %s before the outage, %s after; every read is scored by the model, the last package "
                      "power read was %u",
                      hex(energy_before).c_str(), hex(energy_after).c_str(), pkg_power_read));
  report.check("outage logged", counts[kCauseTelemLost][domain] == 1 && counts[kCauseTelemReturned][domain] == 1,
               format("%d lost and %d returned entries", counts[kCauseTelemLost][domain],
                      counts[kCauseTelemReturned][domain]));
  return scenario.finish();
}

// Load line while stale: the judged deficit uses the stale current
int run_d3(const Options& options, const std::string& which) {
  Report report(std::cout);
  Scenario scenario(options, report);
  if (!scenario.ready()) return report.finish();
  Bench& bench = scenario.bench();
  Stimulus stimulus(bench);
  const int domain = options.domain;
  const bool falling = which == "d3_fall";
  const double before_a = falling ? 150.0 : 20.0;
  const double during_a = falling ? 40.0 : 140.0;
  bring_up(scenario, kBaseDemandA);
  bench.plant(domain).set_demand(before_a, 0.0);
  bench.plant(domain).settle();
  enable_and_settle(scenario);

  // Keep every registered sample and reference for the deficit check
  std::deque<std::pair<uint32_t, uint32_t>> history;
  const size_t monitor = bench.add_monitor([&](const EdgeView& view) {
    history.emplace_back(view.inputs->sns_volt[domain], view.inputs->vr_ref[domain]);
    if (history.size() > 16) history.pop_front();
  });
  log_counts(scenario);
  const uint64_t start = bench.edge();
  const uint64_t outage = Bench::edges_of(options.until_s > 0.0 ? options.until_s : 30e-6);
  WindowWatch watch(bench, domain, start + kTelemTimeout + 16 + kDetectMargin, start + outage, kStaleLevel);
  stimulus.tel_off(domain, outage);
  bench.run_edges(Bench::edges_of(2e-6));
  bench.plant(domain).set_demand(during_a, 1e-6);
  bench.run_edges(Bench::edges_of(6e-6));

  // Judge reads against the stale current's load line: the read's first access
  // cycle shows the sample registered two edges before it
  const uint32_t rll = rll_code(options.r_ll);
  const int drop = static_cast<int>((rll * kStaleCurrent) >> 10);
  std::vector<std::string> misses;
  int reads = 0;
  for (int index = 0; index < 20; ++index) {
    bench.run_edges(37);
    const uint64_t setup_edge = bench.edge() + 1;
    const uint32_t word = scenario.read("DOM_JUDGE", domain);
    int deficit = static_cast<int>(word & 0x3FFFu);
    if (deficit >= 0x2000) deficit -= 0x4000;
    const size_t back = static_cast<size_t>(bench.edge() - setup_edge) + 1;
    bool matched = false;
    std::string candidates;
    for (size_t offset = back; offset <= back + 2 && offset <= history.size(); ++offset) {
      const auto& entry = history[history.size() - offset];
      const int expected = std::max(static_cast<int>(entry.second) - drop, 0) - static_cast<int>(entry.first);
      matched = matched || expected == deficit;
      candidates += format(" %d", expected);
    }
    ++reads;
    if (!matched) misses.push_back(format("DOM_JUDGE.DEFICIT read %d, the stale current's load line gives%s", deficit,
                                          candidates.c_str()));
  }
  bench.remove_monitor(monitor);
  report.check("deficit uses the stale current", misses.empty() && reads > 0,
               format("%d reads, drop %d codes from %u stale-current codes at R_LL code %u", reads, drop, kStaleCurrent,
                      rll),
               misses);

  // A load step inside the outage must still be seen as a droop
  if (falling) bench.plant(domain).set_demand(120.0, options.ramp_s);
  bench.run_edges(start + outage > bench.edge() ? start + outage - bench.edge() : 0);
  bench.run_edges(Bench::edges_of(10e-6));
  const Window& window = watch.window();
  report.check("stale level held", window.reached_edge >= 0 && window.lowest_level_after >= kStaleLevel,
               format("lowest throttle level in the outage %u, highest %u", window.reached_edge >= 0 ? window.lowest_level_after : 0,
                      window.highest_level));
  if (falling) {
    report.check("droop seen while stale", window.highest_level >= 2,
                 format("highest throttle level in the outage %u after a step to 120 A", window.highest_level));
  }
  const auto counts = log_counts(scenario);
  report.check("outage logged", counts[kCauseTelemLost][domain] == 1 && counts[kCauseTelemReturned][domain] == 1,
               format("%d lost and %d returned entries", counts[kCauseTelemLost][domain],
                      counts[kCauseTelemReturned][domain]));
  return scenario.finish();
}

// More events than the log holds, with the interrupt on both causes
int run_log_full(const Options& options) {
  Report report(std::cout);
  Scenario scenario(options, report);
  if (!scenario.ready()) return report.finish();
  Bench& bench = scenario.bench();
  Stimulus stimulus(bench);
  const int domain = options.domain;
  bring_up(scenario, kBaseDemandA);
  scenario.set("DET_TIMING", domain, "MERGE_TIME", 8);
  scenario.set("DET_LOAD_LINE", domain, "RLL", 0);
  scenario.set("DET_REF", domain, "SEL_REG", 1);
  scenario.set("DET_REF", domain, "OVERRIDE", 1700);
  scenario.flush();
  scenario.write("IRQ_ENABLE", 0, 3);
  enable_and_settle(scenario);
  stimulus.sense_code(domain, 1700);
  bench.run_edges(64);
  const int before = static_cast<int>(scenario.read_field("LOG_STATUS", 0, "COUNT"));

  bool irq_at_full = false;
  int events = 0;
  for (int index = 0; index < kLogEvents; ++index) {
    stimulus.sense_code(domain, 1700 - 130, 1);
    bench.run_edges(1);
    stimulus.sense_code(domain, 1700);
    bench.run_edges(40);
    ++events;
    if (before + events == kLogDepth) irq_at_full = bench.outputs().irq;
  }
  bench.run_edges(64);
  const uint32_t status = scenario.read("LOG_STATUS", 0);
  const int count = static_cast<int>(status & 0x1Fu);
  const int drops = static_cast<int>(status >> 16);
  const int expected_drops = std::max(0, before + events - kLogDepth);
  report.check("log full", count == kLogDepth && drops == expected_drops,
               format("%d events made with %d entries held before: %d entries, %d drops (the depth of %d gives %d)",
                      events, before, count, drops, kLogDepth, expected_drops));
  report.check("interrupt while full", bench.outputs().irq && irq_at_full,
               format("irq %s when the log filled, %s after the drops", irq_at_full ? "high" : "low",
                      bench.outputs().irq ? "high" : "low"));

  const auto entries = scenario.drain_log();
  bool ordered = true;
  for (size_t index = 1; index < entries.size(); ++index) ordered = ordered && entries[index].time_stamp >= entries[index - 1].time_stamp;
  report.check("log read-out", static_cast<int>(entries.size()) == kLogDepth && ordered,
               format("%zu entries popped, time stamps in order: %s", entries.size(), ordered ? "yes" : "no"));
  scenario.write("IRQ_STATUS", 0, 3);
  bench.run_edges(4);
  report.check("interrupt cleared", !bench.outputs().irq, format("irq %s after the W1C write", bench.outputs().irq ? "high" : "low"));
  return scenario.finish();
}

// Every word address, with the answer the register map gives
int run_apb_unmapped(const Options& options) {
  Report report(std::cout);
  Scenario scenario(options, report);
  if (!scenario.ready()) return report.finish();
  Bench& bench = scenario.bench();
  scenario.start();
  const RegisterMap& map = RegisterMap::instance();
  std::vector<std::string> misses;
  int transfers = 0;
  auto judge = [&](const ApbTransfer& result, bool expect_error, const std::string& what) {
    ++transfers;
    if (result.timed_out || result.slverr != expect_error) {
      misses.push_back(format("%s: %s", what.c_str(), result.timed_out ? "timed out"
                                                      : result.slverr   ? "PSLVERR, the map gives none"
                                                                        : "no PSLVERR, the map gives one"));
    }
  };
  for (uint32_t address = 0; address < 0x1000; address += 4) {
    const bool mapped = map.mapped(address, scenario.domains());
    judge(bench.apb_read(address), !mapped, format("read 0x%03x", address));
    RegisterRef ref;
    map.resolve(format("@0x%x", address), ref);
    if (!mapped || (ref.info != nullptr && ref.info->read_only())) {
      judge(bench.apb_write(address, 0xFFFFFFFFu), true, format("write 0x%03x", address));
    }
  }
  for (uint32_t address : {0x001u, 0x002u, 0x003u, 0x105u, 0x1C2u}) {
    judge(bench.apb_read(address), true, format("read 0x%03x", address));
    judge(bench.apb_write(address, 0), true, format("write 0x%03x", address));
  }
  report.check("unmapped and refused accesses", misses.empty(),
               format("%d transfers over the whole 4 KiB space", transfers), misses);
  return scenario.finish();
}

}  // namespace

uint32_t power_code_of(double volts, double amperes) {
  return static_cast<uint32_t>(volt_code(volts)) * cur_code(amperes);
}

int run_fault(const Options& options) {
  const std::string which = options.scenario;
  if (which == "d2_current" || which == "d2_high" || which == "d2_low") return run_d2(options, which);
  if (which == "d3_fall" || which == "d3_rise") return run_d3(options, which);
  bool log_full = false;
  bool apb = false;
  bool port = false;
  for (const auto& fault : options.faults) {
    log_full = log_full || fault.kind == FaultSpec::Kind::kLogFull;
    apb = apb || fault.kind == FaultSpec::Kind::kApbUnmapped;
    port = port || (fault.kind != FaultSpec::Kind::kLogFull && fault.kind != FaultSpec::Kind::kApbUnmapped);
  }
  if (log_full && !port && !apb) return run_log_full(options);
  if (apb && !port && !log_full) return run_apb_unmapped(options);
  if (port && !log_full && !apb) return run_port_faults(options);
  std::cout << "mrt_dpc_sim: fault needs --inject with port faults, log_full or apb_unmapped alone, or --case "
               "d2_current|d2_high|d2_low|d3_fall|d3_rise\nTEST FAILED"
            << std::endl;
  return 1;
}

}  // namespace dpc::sim
