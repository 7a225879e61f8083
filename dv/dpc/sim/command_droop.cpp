// Load-step droop with and without the response

#include <algorithm>
#include <iostream>
#include <string>
#include <vector>

#include "commands.h"
#include "scenario.h"
#include "stimulus.h"

namespace dpc::sim {

namespace {

constexpr double kDefaultFromA = 20.0;
constexpr double kDefaultToA = 120.0;
constexpr double kDefaultStepS = 10e-6;
constexpr double kSettleS = 3e-6;
constexpr double kProbeQuietS = 4e-6;
constexpr double kAfterStepS = 8e-6;
constexpr uint32_t kProbeDepth = 170;
constexpr uint64_t kFirstDroopEdges = 20;
constexpr uint64_t kPreStepEdges = 100;
constexpr int kLatencyLimit = 4;
constexpr int kCauseDroop = 1;

struct DroopRun {
  bool ran = false;
  double before_v = 0.0;
  double first_min_v = 0.0;
  double deepest_v = 0.0;
  double final_v = 0.0;
  double before_a = 0.0;
  double peak_a = 0.0;
  double final_a = 0.0;
  double steady_a = 0.0;
  uint32_t max_level = 0;
  int64_t level_edge = -1;
  int latency = -1;
  int droop_entries = 0;
  uint64_t step_edge = 0;

  double first_mv() const { return (before_v - first_min_v) * 1e3; }
  double deepest_mv() const { return (before_v - deepest_v) * 1e3; }
  double below_final_mv() const { return (final_v - deepest_v) * 1e3; }
  // Current peak over the unthrottled steady state, as a share of the step
  double overshoot_pct() const {
    const double step = steady_a - before_a;
    return step > 0.0 ? (peak_a - steady_a) / step * 100.0 : 0.0;
  }
};

// Turn the action map off: the detector still runs and logs, the outputs stay idle
void response_off(Scenario& scenario, int domain) {
  for (const char* field : {"L1_LEVEL", "L2_LEVEL", "L3_LEVEL", "L1_BOOST", "L2_BOOST", "L3_BOOST", "L1_PROCHOT",
                            "L2_PROCHOT", "L3_PROCHOT"}) {
    scenario.set("THR_ACTION", domain, field, 0);
  }
  scenario.flush();
}

// One forced deep sample; the latency runs from the edge that registered it
// to the first edge after which thr_level_o has risen
int probe_latency(Scenario& scenario, Stimulus& stimulus, int domain) {
  Bench& bench = scenario.bench();
  Report& report = scenario.report();
  if (bench.outputs().thr_level[domain] != 0) {
    report.note("latency probe: the throttle is not at level 0 before the probe");
    return -1;
  }
  const uint32_t code = bench.plant(domain).sense_code();
  stimulus.sense_code(domain, code > kProbeDepth ? code - kProbeDepth : 0, 1);
  bench.run_edges(1);
  const uint64_t sample_edge = stimulus.last_forced_edge(domain);
  int latency = -1;
  bench.run_until([&]() {
    if (bench.outputs().thr_level[domain] != 0) latency = static_cast<int>(bench.edge() - sample_edge) + 1;
    return latency >= 0;
  }, 40);
  report.note(format("latency probe: sample %u codes below the sense code registered at edge %llu, level %u at edge %llu",
                     kProbeDepth, static_cast<unsigned long long>(sample_edge), bench.outputs().thr_level[domain],
                     static_cast<unsigned long long>(bench.edge())));
  return latency;
}

DroopRun run_once(const Options& options, bool response, Report& report) {
  DroopRun run;
  const std::string tag = response ? " (response on)" : " (response off)";
  report.note(std::string("run") + tag);
  Scenario scenario(options, report);
  if (!scenario.ready()) return run;
  Bench& bench = scenario.bench();
  Stimulus stimulus(bench);
  const int domain = options.domain;
  const double from = options.load_given ? options.load.from : kDefaultFromA;
  const double to = options.load_given ? options.load.to : kDefaultToA;
  for (int index = 0; index < scenario.domains(); ++index) {
    bench.plant(index).set_demand(from, 0.0);
    bench.plant(index).settle();
  }

  scenario.start();
  scenario.configure_defaults();
  if (!response) response_off(scenario, domain);
  scenario.apply_option_settings();
  scenario.commit_all();
  scenario.enable(true);
  bench.run_edges(Bench::edges_of(kSettleS));
  if (response) {
    run.latency = probe_latency(scenario, stimulus, domain);
    bench.run_edges(Bench::edges_of(kProbeQuietS));
  }

  // Record the step
  const double step_at = options.step_at_given ? options.step_at_s : kDefaultStepS;
  if (bench.now_s() < step_at) bench.run_edges(Bench::edges_of(step_at - bench.now_s()) - kPreStepEdges);
  double before_v = 0.0;
  double before_a = 0.0;
  for (uint64_t edge = 0; edge < kPreStepEdges; ++edge) {
    bench.run_edges(1);
    before_v += bench.plant(domain).die_voltage() / kPreStepEdges;
    before_a += bench.plant(domain).regulator_current() / kPreStepEdges;
  }
  run.before_v = before_v;
  run.before_a = before_a;
  run.first_min_v = run.deepest_v = before_v;
  DomainPlant steady(plant_params(options), 1);
  steady.set_demand(to, 0.0);
  steady.settle();
  run.steady_a = steady.regulator_current();
  run.step_edge = bench.edge();
  bench.plant(domain).set_demand(to, options.ramp_s);
  const uint64_t end = bench.edge() + Bench::edges_of(options.until_s > 0.0 ? options.until_s - bench.now_s() : kAfterStepS);
  while (bench.edge() < end) {
    bench.run_edges(1);
    const DomainPlant& plant = bench.plant(domain);
    if (bench.edge() - run.step_edge <= kFirstDroopEdges) run.first_min_v = std::min(run.first_min_v, plant.die_voltage());
    run.deepest_v = std::min(run.deepest_v, plant.die_voltage());
    run.peak_a = std::max(run.peak_a, plant.regulator_current());
    const uint32_t level = bench.outputs().thr_level[domain];
    if (level > 0 && run.level_edge < 0) run.level_edge = static_cast<int64_t>(bench.edge());
    run.max_level = std::max(run.max_level, level);
  }
  run.final_v = bench.plant(domain).die_voltage();
  run.final_a = bench.plant(domain).regulator_current();

  // Read the log out; every read is scored by the model
  for (const auto& entry : scenario.drain_log()) {
    if (entry.cause() == kCauseDroop && entry.domain() == domain) ++run.droop_entries;
  }
  report.check("droop logged" + tag, run.droop_entries > 0,
               format("%d droop entries of domain %d", run.droop_entries, domain));
  if (response) {
    report.check("response engaged" + tag, run.max_level > 0,
                 format("throttle level %u, first raised %lld cycles after the step", run.max_level,
                        run.level_edge < 0 ? -1LL : static_cast<long long>(run.level_edge - run.step_edge)));
  } else {
    report.check("response held off" + tag, run.max_level == 0,
                 format("throttle level %u with every action level at 0", run.max_level));
  }
  report.note(format("figures%s: first droop %.1f mV, deepest %.1f mV below the %.4f V before the step "
                     "(%.1f mV below the final %.4f V), current peak %.1f A against %.1f A unthrottled (overshoot %.1f %% of "
                     "the step), %.1f A at the end",
                     tag.c_str(), run.first_mv(), run.deepest_mv(), run.before_v, run.below_final_mv(), run.final_v,
                     run.peak_a, run.steady_a, run.overshoot_pct(), run.final_a));
  scenario.finish_checks(tag);
  run.ran = true;
  return run;
}

// Forced commits of the detector group swept, one cycle at a time, across the
// trip, the return to level 0 and the end of the merge time of one-sample
// events; the model scores every cycle
int run_close_sweep(const Options& options) {
  Report report(std::cout);
  Scenario scenario(options, report);
  if (!scenario.ready()) return report.finish();
  Bench& bench = scenario.bench();
  Stimulus stimulus(bench);
  const int domain = options.domain;
  const uint32_t quiet = 1700;
  const uint32_t merge = 40;
  scenario.start();
  scenario.configure_defaults();
  scenario.set("DET_REF", domain, "SEL_REG", 1);
  scenario.set("DET_REF", domain, "OVERRIDE", quiet);
  scenario.set("DET_LOAD_LINE", domain, "RLL", 0);
  scenario.set("DET_TIMING", domain, "MERGE_TIME", merge);
  scenario.flush();
  scenario.apply_option_settings();
  scenario.commit_all();
  scenario.enable(true);
  stimulus.sense_code(domain, quiet);
  bench.run_edges(800);
  scenario.drain_log();

  const RegisterMap& map = RegisterMap::instance();
  int runs = 0;
  std::vector<std::string> misses;
  for (int anchor : {0, 3, 3 + static_cast<int>(merge)}) {
    for (int offset = -4; offset <= 4; ++offset) {
      const uint64_t deep = bench.edge() + 12;
      stimulus.schedule_sense(domain, deep, false, quiet - 130, 1);
      stimulus.schedule_sense(domain, deep + 1, false, quiet, kForever);
      const uint64_t end_edge = static_cast<uint64_t>(static_cast<int64_t>(deep) + anchor + offset);
      if (end_edge > bench.edge() + 3) bench.run_edges(end_edge - 3 - bench.edge());
      ApbTransfer request;
      request.write = true;
      request.address = map.address("FORCE_COMMIT");
      request.data = 1u << domain;
      bench.apb_start(request);
      bench.run_until([&]() { return bench.apb_idle(); }, kApbTimeoutEdges);
      const uint64_t write_end = bench.apb_result().end_edge;
      bench.run_edges(merge + 200);
      int entries = 0;
      for (const auto& entry : scenario.drain_log()) entries += entry.cause() == 1 ? 1 : 0;
      ++runs;
      report.note(format("close at %+d cycles from the %s: write ended at edge %llu for a sample at edge %llu, %d entries",
                         offset, anchor == 0 ? "sample" : anchor == 3 ? "return to 0" : "merge end",
                         static_cast<unsigned long long>(write_end),
                         static_cast<unsigned long long>(deep), entries));
      if (entries > 1) misses.push_back(format("%d entries for one event, close offset %d", entries, offset));
      bench.run_edges(600);
    }
  }
  report.check("one entry at most per event", misses.empty(), format("%d forced closes", runs), misses);
  return scenario.finish();
}

}  // namespace

int run_droop(const Options& options) {
  if (options.scenario == "close_sweep") return run_close_sweep(options);
  Report report(std::cout);
  const DroopRun on = run_once(options, true, report);
  const DroopRun off = run_once(options, false, report);
  if (!on.ran || !off.ran) return report.finish();

  report.check("sample-to-throttle latency", on.latency >= 0 && on.latency <= kLatencyLimit,
               format("%d cycles from the sample's cycle to the throttle level at the port, limit %d", on.latency,
                      kLatencyLimit));
  report.check("response lowers the droop", on.deepest_v > off.deepest_v,
               format("deepest droop %.1f mV with the response, %.1f mV without; first droop %.1f and %.1f mV; "
                      "current overshoot %.1f %% and %.1f %%",
                      on.deepest_mv(), off.deepest_mv(), on.first_mv(), off.first_mv(), on.overshoot_pct(),
                      off.overshoot_pct()));
  return report.finish();
}

}  // namespace dpc::sim
