// Shared steps of the scenario commands

#include "scenario_steps.h"

#include <algorithm>
#include <cmath>
#include <iostream>

#include "dut.h"

namespace mrt::sim {

namespace {

constexpr int kSourceLine = 0;
constexpr int kReplicaLine = 8;

bool bit(uint32_t word, int index) { return ((word >> index) & 1u) != 0; }

}  // namespace

std::vector<LogEntry> line_log_entries(Session& session, int line, uint64_t after_ps) {
  std::vector<LogEntry> entries;
  for (const auto& entry : session.log()) {
    if (entry.source == kSourceLine && entry.index == line && entry.seen_ps >= after_ps) entries.push_back(entry);
  }
  return entries;
}

std::string line_name(int line) { return line == kReplicaLine ? "replica" : "phase " + std::to_string(line); }

std::string describe_log_entry(const LogEntry& entry) {
  return format("source %d index %d cause %d action %d repeats %d, stamp %u us, read at %.3f us", entry.source,
                entry.index, entry.cause, entry.action, entry.repeats, entry.time_us, ps_to_us(entry.seen_ps));
}

void print_scenario_header(Session& session, const std::string& command, const std::string& scenario) {
  const SimOptions& options = session.options();
  std::ostream& out = session.report().out();
  out << "mrt_sim " << command << " " << scenario << ": " << options.phases << " phases, " << options.vin << " V in, "
      << options.vout << " V out, " << options.fsw / 1e3 << " kHz, seed " << options.seed << "\n";
  out << "design: " << dut_build_info() << "\n";
  if (!session.ready()) return;
  const double temp = session.bench().temperature_c();
  out << "line     process  insertion  ideal trim at " << temp << " C\n";
  for (int line = 0; line < kNumLines; ++line) {
    const DelayLine& model = session.bench().line(line);
    out << format("%-8s %6.3f  %6.1f ps   %2d\n", line_name(line).c_str(), model.process_factor(),
                  model.insertion_ps(temp), model.ideal_trim(temp));
  }
  for (const auto& fault : options.faults) out << "inject " << fault.text << "\n";
  for (const auto& delay : options.line_delays) {
    out << format("line %d process factor %.3f%s\n", delay.line, delay.factor,
                  delay.has_time ? format(" from %.1f us", delay.time_s * 1e6).c_str() : "");
  }
  out.flush();
}

bool begin_scenario(Session& session, const std::string& command, const std::string& scenario, bool sharing_off) {
  print_scenario_header(session, command, scenario);
  if (!session.ready()) {
    session.report().fail("design", session.not_ready_reason());
    return false;
  }
  session.report().out() << "reset for " << kResetEdges << " cycles\n";
  session.bench().reset(kResetEdges);
  const bool configured = session.configure(session.settings(sharing_off));
  session.enable_rail();
  return configured;
}

void check_power_good(Session& session, uint64_t budget_ps) {
  const uint64_t rise = session.bench().rail().pgood_rise_ps();
  std::vector<std::string> misses;
  if (rise == 0) {
    misses.push_back("pgood_o never rose");
  } else if (budget_ps > 0 && rise - session.rail_enable_ps() > budget_ps) {
    misses.push_back(format("pgood_o rose %.1f us after rail enable, over %.0f us", ps_to_us(rise - session.rail_enable_ps()),
                            ps_to_us(budget_ps)));
  }
  session.report().check("power good", misses.empty(),
                         rise == 0 ? "never"
                                   : format("rose %.1f us after rail enable%s", ps_to_us(rise - session.rail_enable_ps()),
                                            budget_ps > 0 ? format(" (limit %.0f us)", ps_to_us(budget_ps)).c_str() : ""),
                         misses);
}

void check_all_on_time(Session& session, const std::string& name, uint64_t from_ps, uint64_t to_ps, uint32_t skip) {
  std::vector<std::string> misses;
  double worst = 0.0;
  int count = 0;
  for (int phase = 0; phase < session.enabled_phases(); ++phase) {
    if (bit(skip, phase)) continue;
    const OnTimeStats stats = session.score_on_time(phase, from_ps, to_ps);
    count += stats.count;
    worst = std::max({worst, std::fabs(stats.min_error), std::fabs(stats.max_error)});
    if (stats.count < kMinScoredPulses) {
      misses.push_back(format("phase %d has %d fine pulses to score, %d coarse", phase, stats.count, stats.coarse_pulses));
    }
    for (const auto& miss : stats.misses) misses.push_back(miss);
  }
  session.report().check(name, misses.empty(),
                         format("%d fine pulses, worst %.3f fine LSB against +/-%.0f, from %.1f us to %.1f us", count,
                                worst, kOnTimeLimitLsb, ps_to_us(from_ps), ps_to_us(to_ps)),
                         misses);
}

}  // namespace mrt::sim
