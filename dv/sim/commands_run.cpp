// Startup, step, drift and fault commands

#include <algorithm>
#include <cmath>
#include <iostream>
#include <limits>
#include <string>
#include <vector>

#include "commands.h"
#include "session.h"

namespace mrt::sim {

namespace {

constexpr uint64_t kPsPerUs = 1000000;
constexpr uint64_t kStartupRunPs = 1000 * kPsPerUs;
constexpr uint64_t kCalibrationBudgetPs = 1000 * kPsPerUs;
constexpr uint64_t kStartupFailureBudgetPs = 50 * kPsPerUs;
constexpr uint64_t kStartupPollPs = 1 * kPsPerUs;
constexpr uint64_t kFaultPollPs = 250000;
constexpr uint64_t kStepPollPs = 2 * kPsPerUs;
constexpr uint64_t kStepAfterPs = 300 * kPsPerUs;
constexpr uint64_t kShareSpanPs = 100 * kPsPerUs;
constexpr uint64_t kDriftTailPs = 200 * kPsPerUs;
constexpr uint64_t kFaultTailPs = 500 * kPsPerUs;

// A measurement window and its gap, and the slack of a give-up after the
// fallback: four stopped-ring attempts of a health check each, and the poll
constexpr uint64_t kRetryWindowPs = (4096 + 64) * kClockPeriodPs;
constexpr uint64_t kGiveUpSlackPs = 4 * (256 + 64) * kClockPeriodPs + 2 * kPsPerUs;
constexpr uint64_t kRecoveredHoldPs = 10 * kPsPerUs;
constexpr int kFallbackPeriods = 3;
constexpr double kFaultRailLimitV = 20e-3;
constexpr int kDriftBuckets = 10;
constexpr int kReplicaLine = 8;
constexpr int kCauseRingStopped = 1;
constexpr int kCauseRunaway = 2;
constexpr int kCauseGlitch = 3;
constexpr int kCauseEopMissing = 7;
constexpr int kCauseEopEarly = 8;
constexpr int kActionLogged = 0;
constexpr int kActionCoarseOnly = 2;
constexpr int kCauseTrimLimit = 15;
constexpr int kLastCode = 63;
constexpr int kActionTrackFreeze = 3;
constexpr int kSourceLine = 0;
constexpr int kSourcePhase = 1;

uint64_t to_ps(double seconds) { return static_cast<uint64_t>(std::llround(seconds * 1e12)); }

int field_lsb(const std::string& reg, const std::string& field) {
  const RegisterMap& map = RegisterMap::instance();
  return map.field(map.at(reg), field)->lsb;
}

// Bit positions of per-line flags in the polled registers
const int kPassedLsb = field_lsb("CAL_RESULT", "PASSED");
const int kFineLsb = field_lsb("PHASE_STATE", "FINE");

const char* kind_name(FaultSpec::Kind kind) {
  switch (kind) {
    case FaultSpec::Kind::kRingStop:
      return "ring_stop";
    case FaultSpec::Kind::kRunaway:
      return "runaway";
    case FaultSpec::Kind::kTrimNonmono:
      return "trim_nonmono";
    case FaultSpec::Kind::kMeasGlitch:
      return "meas_glitch";
  }
  return "?";
}

std::string line_name(int line) { return line == kReplicaLine ? "replica" : "phase " + std::to_string(line); }

void print_header(Session& session, const std::string& command) {
  const SimOptions& options = session.options();
  std::ostream& out = session.report().out();
  out << "mrt_sim " << command << ": " << options.phases << " phases, " << options.vin << " V in, " << options.vout
      << " V out, " << options.fsw / 1e3 << " kHz, spread " << options.spread << ", mismatch " << options.mismatch
      << ", seed " << options.seed << "\n";
  out << "design: " << dut_build_info() << "\n";
  if (!session.ready()) return;

  // Line model figures
  const double temp = session.bench().temperature_c();
  out << "line  process  insertion   ideal trim at " << temp << " C\n";
  for (int line = 0; line < kNumLines; ++line) {
    const DelayLine& model = session.bench().line(line);
    out << format("%-8s %6.3f  %6.1f ps   %2d\n", line_name(line).c_str(), model.process_factor(), model.insertion_ps(temp),
                  model.ideal_trim(temp));
  }
  for (const auto& fault : options.faults) out << "inject " << fault.text << "\n";
  out.flush();
}

// Reset, configure and optionally enable the rail
bool begin(Session& session, const std::string& command, bool sharing_off, bool enable_rail) {
  print_header(session, command);
  if (!session.ready()) {
    session.report().fail("design", session.not_ready_reason());
    return false;
  }
  session.report().out() << "reset for " << kResetEdges << " cycles\n";
  session.bench().reset(kResetEdges);
  const bool configured = session.configure(session.settings(sharing_off));
  if (enable_rail) session.enable_rail();
  return configured;
}

int trim_at(Session& session, int line, uint64_t time_ps) {
  int value = kTrimMid;
  for (const auto& change : session.bench().pulses().trim_changes()) {
    if (change.line != line) continue;
    if (change.time_ps > time_ps) break;
    value = change.to;
  }
  return value;
}

uint64_t first_fine_pulse(Session& session, int phase, uint64_t after_ps) {
  for (const auto& pulse : session.bench().pulses().pulses()) {
    if (pulse.phase == phase && pulse.launched && pulse.rise_ps >= after_ps) return pulse.rise_ps;
  }
  return 0;
}

uint64_t first_coarse_pulse(Session& session, int phase, uint64_t after_ps) {
  for (const auto& pulse : session.bench().pulses().pulses()) {
    if (pulse.phase == phase && !pulse.launched && pulse.fell && pulse.rise_ps >= after_ps) return pulse.rise_ps;
  }
  return 0;
}

bool fine_at(Session& session, int phase, uint64_t time_ps) {
  bool fine = false;
  for (const auto& pulse : session.bench().pulses().pulses()) {
    if (pulse.phase != phase) continue;
    if (pulse.rise_ps > time_ps) break;
    if (pulse.fell) fine = pulse.launched;
  }
  return fine;
}

std::array<double, kMaxPhases> charges(Session& session) {
  std::array<double, kMaxPhases> result{};
  for (int phase = 0; phase < kMaxPhases; ++phase) result[phase] = session.bench().plant().charge(phase);
  return result;
}

// Largest deviation of a phase's average current from the mean, in percent
// Only phases whose stage was enabled at both ends of the span share the load,
// so a shed phase is shown but left out of the figure.
double share_deviation(Session& session, const std::array<double, kMaxPhases>& start,
                       const std::array<double, kMaxPhases>& end, uint32_t stages, double span_s,
                       std::string& figures) {
  const int phases = session.enabled_phases();
  std::array<double, kMaxPhases> average{};
  double mean = 0.0;
  int sharing = 0;
  for (int phase = 0; phase < phases; ++phase) {
    average[phase] = (end[phase] - start[phase]) / span_s;
    if ((stages >> phase) & 1u) {
      mean += average[phase];
      ++sharing;
    }
  }
  if (sharing == 0) return std::numeric_limits<double>::infinity();
  mean /= sharing;
  double worst = 0.0;
  figures.clear();
  for (int phase = 0; phase < phases; ++phase) {
    const bool counted = (stages >> phase) & 1u;
    if (counted) worst = std::max(worst, std::fabs(average[phase] - mean));
    figures += format("%s%.2f%s", phase == 0 ? "" : " ", average[phase], counted ? "" : " (shed)");
  }
  figures += " A";
  return mean != 0.0 ? 100.0 * worst / std::fabs(mean) : std::numeric_limits<double>::infinity();
}

void on_time_check(Session& session, const std::string& name, uint64_t from_ps, uint64_t to_ps, bool print_table) {
  Report& report = session.report();
  std::vector<std::string> misses;
  double worst = 0.0;
  double worst_beyond_gap = 0.0;
  if (print_table) {
    report.out() << "phase trim ideal tap_ps  fine coarse  error_lsb mean [min, max]  raw_mean residual balance  "
                    "ins_gap beyond_gap\n";
  }
  for (int phase = 0; phase < session.enabled_phases(); ++phase) {
    const OnTimeStats stats = session.score_on_time(phase, from_ps, to_ps);
    const int trim = static_cast<int>(session.bench().outputs().trim[phase]);
    const double temp = session.bench().temperature_c();
    const double tap_ps = session.bench().line(phase).pass_ps(trim, temp) / kTaps;
    if (print_table) {
      report.out() << format("%5d %4d %5d %6.1f %5d %6d  %+6.3f [%+6.3f, %+6.3f]  %+7.3f %+8.3f  %d..%d  %+7.3f %10.3f\n",
                             phase, trim, session.bench().line(phase).ideal_trim(temp), tap_ps, stats.count,
                             stats.coarse_pulses, stats.mean_error, stats.min_error, stats.max_error,
                             stats.mean_raw_error, stats.mean_residual, stats.min_balance, stats.max_balance,
                             stats.mean_insertion_gap, stats.worst_beyond_gap);
    }
    worst_beyond_gap = std::max(worst_beyond_gap, stats.worst_beyond_gap);
    worst = std::max({worst, std::fabs(stats.min_error), std::fabs(stats.max_error)});
    if (stats.count < kMinScoredPulses) {
      misses.push_back(format("phase %d has %d fine pulses to score (at least %d needed), %d coarse", phase,
                              stats.count, kMinScoredPulses, stats.coarse_pulses));
    }
    for (const auto& miss : stats.misses) misses.push_back(miss);
  }
  report.out() << format("worst error beyond the insertion gap (line's insertion delay less INS_OFFSET): %.3f fine LSB\n",
                         worst_beyond_gap);
  report.check(name, misses.empty(),
               format("worst %.3f fine LSB against +/-%.0f, from %.1f us to %.1f us", worst, kOnTimeLimitLsb,
                      ps_to_us(from_ps), ps_to_us(to_ps)),
               misses);
}

void power_good_check(Session& session) {
  const uint64_t rise = session.bench().rail().pgood_rise_ps();
  const uint64_t falls = session.bench().rail().pgood_fall_count();
  std::vector<std::string> misses;
  if (rise == 0) misses.push_back("pgood_o never rose");
  if (falls > 0) misses.push_back(format("pgood_o fell %llu times", static_cast<unsigned long long>(falls)));
  session.report().check("power good", misses.empty(),
                         rise == 0 ? "never"
                                   : format("rose %.1f us after rail enable",
                                            ps_to_us(rise - session.rail_enable_ps())),
                         misses);
}

uint64_t run_end(const SimOptions& options, uint64_t fallback_ps) {
  return options.until_given ? to_ps(options.until_s) : fallback_ps;
}

}  // namespace

int run_startup(const SimOptions& options) {
  Report report(std::cout);
  Session session(options, report);
  if (begin(session, "startup", true, true)) {
    const uint64_t end = run_end(options, kStartupRunPs);
    session.run_until(end, kStartupPollPs);
    Bench& bench = session.bench();

    // Calibration of every enabled line and the replica
    std::vector<std::string> misses;
    std::string figures;
    uint64_t slowest = 0;
    const bool tracking = dut_tracking_enabled();
    for (int line = 0; line < kNumLines; ++line) {
      const bool wanted = line == kReplicaLine ? tracking : ((session.phase_mask() >> line) & 1u) != 0;
      if (!wanted) continue;
      uint32_t entry = 0;
      session.read("CAL_TABLE[" + std::to_string(line) + "]", entry);
      const std::string table = "CAL_TABLE[" + std::to_string(line) + "]";
      const uint64_t passed = session.first_bit_set(session.cal_results(), kPassedLsb + line, session.rail_enable_ps());
      const uint64_t fine = line < kNumPhases ? first_fine_pulse(session, line, session.rail_enable_ps()) : 0;
      report.out() << format("%-8s code %2u retries %u passed %u gave_up %u, CAL_RESULT.PASSED at %s, first fine "
                             "pulse at %s\n",
                             line_name(line).c_str(), session.field_of(table, "CODE", entry),
                             session.field_of(table, "RETRIES", entry), session.field_of(table, "PASSED", entry),
                             session.field_of(table, "GAVE_UP", entry),
                             passed ? format("%.1f us", ps_to_us(passed - session.rail_enable_ps())).c_str() : "never",
                             fine ? format("%.1f us", ps_to_us(fine - session.rail_enable_ps())).c_str() : "never");
      if (passed == 0) {
        misses.push_back(line_name(line) + " never showed CAL_RESULT.PASSED");
        continue;
      }
      slowest = std::max(slowest, passed - session.rail_enable_ps());
      if (line < kNumPhases && passed - session.rail_enable_ps() > kCalibrationBudgetPs) {
        misses.push_back(format("%s calibrated %.1f us after rail enable, over 1 ms", line_name(line).c_str(),
                                ps_to_us(passed - session.rail_enable_ps())));
      }
      if (line < kNumPhases && fine == 0) misses.push_back(line_name(line) + " never switched in fine mode");
    }
    report.check("calibration", misses.empty(),
                 format("slowest line passed %.1f us after rail enable (limit 1000 us)", ps_to_us(slowest)), misses);

    power_good_check(session);
    const uint64_t pgood = bench.rail().pgood_rise_ps();
    if (pgood == 0) {
      report.fail("on-time", "power good never rose, so no regulated pulse to score");
    } else {
      on_time_check(session, "on-time", pgood, bench.now_ps(), true);
    }
    session.common_checks(pgood);
  }
  return report.finish();
}

int run_step(const SimOptions& options_in) {
  SimOptions options = options_in;
  Report report(std::cout);
  if (!options.load.is_step) {
    report.fail("load step", "--load gives no step (use --load A:B)");
    return report.finish();
  }
  Session session(options, report);
  if (begin(session, "step", false, true)) {
    Bench& bench = session.bench();
    const uint64_t at = to_ps(options.step_at_s);
    const uint64_t end = run_end(options, at + kStepAfterPs);
    if (at < kShareSpanPs || end < at + kShareSpanPs) {
      report.fail("load step", "the run needs 100 us before the step and 100 us after it");
      return report.finish();
    }

    // Share before the step
    session.run_until(at - kShareSpanPs, kStepPollPs);
    const auto before_start = charges(session);
    uint32_t stages_before = bench.outputs().ps_en;
    session.run_until(at, kStepPollPs);
    const auto before_end = charges(session);
    stages_before &= bench.outputs().ps_en;
    const double vref = bench.outputs().dac_code * kDacLsbV;
    report.out() << format("load %.1f A -> %.1f A at %.1f us, reference %.4f V\n", options.load.from, options.load.to,
                           ps_to_us(at), vref);

    // Step and share over the last 100 us
    session.run_until(end - kShareSpanPs, kStepPollPs);
    const auto after_start = charges(session);
    uint32_t stages_after = bench.outputs().ps_en;
    session.run_until(end, kStepPollPs);
    const auto after_end = charges(session);
    stages_after &= bench.outputs().ps_en;

    const double lowest = bench.rail().min_vout(at, end);
    const double highest = bench.rail().max_vout(at, end);
    const double undershoot = vref - lowest;
    const double band = options.recovery_band * options.vout;
    const uint64_t outside = bench.rail().last_outside(at, end, options.vout, band);
    const bool recovered = outside + kRecoveredHoldPs < end;
    const double recovery_us = outside > at ? ps_to_us(outside - at) : 0.0;
    const double uv = session.window_v();

    std::vector<std::string> step_misses;
    if (bench.rail().pgood_fall_count() > 0) step_misses.push_back("power good fell");
    if (undershoot >= uv) step_misses.push_back(format("undershoot %.1f mV reaches the UV threshold", undershoot * 1e3));
    report.check("undershoot", step_misses.empty(),
                 format("%.1f mV (min %.4f V), overshoot %.1f mV", undershoot * 1e3, lowest, (highest - vref) * 1e3),
                 step_misses);
    report.check("recovery", recovered,
                 format("%.1f us to stay within %.1f mV (1%% of %.3f V)", recovery_us, band * 1e3, options.vout),
                 recovered ? std::vector<std::string>{}
                           : std::vector<std::string>{format("still outside the band at %.1f us", ps_to_us(outside))});

    std::string figures;
    const double span_s = kShareSpanPs * 1e-12;
    const double share_before = share_deviation(session, before_start, before_end, stages_before, span_s, figures);
    report.check("current share before", share_before <= options.share_limit_pct,
                 format("%.2f %% (bench limit %.1f %%): %s", share_before, options.share_limit_pct, figures.c_str()));
    const double share_after = share_deviation(session, after_start, after_end, stages_after, span_s, figures);
    report.check("current share after", share_after <= options.share_limit_pct,
                 format("%.2f %% (bench limit %.1f %%): %s", share_after, options.share_limit_pct, figures.c_str()));

    power_good_check(session);
    session.common_checks(bench.rail().pgood_rise_ps());
  }
  return report.finish();
}

// Steps of the code that the phases follow, as (time, direction), from one
// time to another: each tracking step taken while CAL_RESULT shows the
// replica passed, and at each later pass the difference to its code
std::vector<std::pair<uint64_t, int>> followed_steps(Session& session, uint64_t from, uint64_t to) {
  Bench& bench = session.bench();
  const auto& results = session.cal_results();
  auto passed_in = [&](const Sampled& result) { return ((result.word >> (kPassedLsb + kReplicaLine)) & 1u) != 0; };
  auto replica_passed = [&](uint64_t time_ps) {
    bool passed = false;
    for (const auto& result : results) {
      if (result.time_ps <= time_ps) passed = passed_in(result);
    }
    return passed;
  };
  std::vector<std::pair<uint64_t, int>> steps;
  int followed = trim_at(session, kReplicaLine, from);
  bool was_passed = replica_passed(from);
  uint64_t last_ps = from;
  auto take_passes = [&](uint64_t until_ps) {
    for (const auto& result : results) {
      if (result.time_ps <= last_ps || result.time_ps > until_ps) continue;
      if (passed_in(result) && !was_passed) {
        const int code = trim_at(session, kReplicaLine, result.time_ps);
        for (; followed != code; followed += code > followed ? 1 : -1) {
          steps.push_back({result.time_ps, code > followed ? 1 : -1});
        }
      }
      was_passed = passed_in(result);
    }
  };
  for (const auto& change : bench.pulses().trim_changes()) {
    if (change.line != kReplicaLine || change.time_ps < from || change.time_ps > to) continue;
    take_passes(change.time_ps);
    last_ps = change.time_ps;
    if (was_passed && replica_passed(change.time_ps) && std::abs(change.to - change.from) == 1) {
      steps.push_back({change.time_ps, change.to - change.from});
      followed = change.to;
    }
  }
  take_passes(to);
  return steps;
}

// A phase whose trim sits at 0 or 63 when the replica's followed code steps
// on past it is logged once, against its line, with cause 15 and action
// logged
void trim_limit_check(Session& session, uint64_t pgood, uint64_t end) {
  Report& report = session.report();
  const std::vector<std::pair<uint64_t, int>> steps = followed_steps(session, pgood, end);

  std::vector<std::string> misses;
  std::string listed;
  for (int phase = 0; phase < session.enabled_phases(); ++phase) {
    // Follow the phase's trim through the steps, counting those past an end code
    int clipped = 0;
    uint64_t first_clip = 0;
    int trim = trim_at(session, phase, pgood);
    uint64_t previous_ps = pgood;
    for (const auto& step : steps) {
      if (step.first != previous_ps) trim = trim_at(session, phase, step.first);
      previous_ps = step.first;
      if ((step.second > 0 && trim == kLastCode) || (step.second < 0 && trim == 0)) {
        if (clipped++ == 0) first_clip = step.first;
      } else {
        trim += step.second;
      }
    }
    std::vector<const LogEntry*> entries;
    for (const auto& entry : session.log()) {
      if (entry.source == kSourceLine && entry.index == phase && entry.cause == kCauseTrimLimit) entries.push_back(&entry);
    }
    if (clipped > 0) listed += format(" phase %d at its end code from %.3f us (%d steps past it)", phase, ps_to_us(first_clip), clipped);
    if (clipped > 0 && entries.size() != 1) {
      misses.push_back(format("phase %d held at its end code by %d replica steps from %.3f us, %zu trim-limit entries",
                              phase, clipped, ps_to_us(first_clip), entries.size()));
    } else if (clipped == 0 && !entries.empty()) {
      misses.push_back(format("phase %d logged a trim limit at %.3f us with no replica step past its end code", phase,
                              ps_to_us(entries.front()->seen_ps)));
    } else if (clipped > 0 && (entries.front()->seen_ps < first_clip || entries.front()->action != kActionLogged ||
                               entries.front()->repeats != 1)) {
      misses.push_back(format("phase %d trim-limit entry at %.3f us: action %d, repeats %d, first step past its end "
                              "code at %.3f us",
                              phase, ps_to_us(entries.front()->seen_ps), entries.front()->action,
                              entries.front()->repeats, ps_to_us(first_clip)));
    }
  }
  report.check("trim limit", misses.empty(),
               format("%zu steps of the followed replica code;%s", steps.size(),
                      listed.empty() ? " no phase at an end code" : listed.c_str()),
               misses);
}

int run_drift(const SimOptions& options) {
  Report report(std::cout);
  Session session(options, report);
  if (begin(session, "drift", true, true)) {
    Bench& bench = session.bench();
    const uint64_t end =
        run_end(options, to_ps(options.temp.is_step ? options.ramp_at_s + options.over_s : 0.0) + kDriftTailPs);

    // Take one phase out by its PHASE_EN bit and bring it back, if asked
    if (options.phase_out >= 0) {
      const RegisterMap& map = RegisterMap::instance();
      const uint32_t control = map.field(map.at("CTRL"), "RAIL_EN")->insert(0, 1) |
                               map.field(map.at("CTRL"), "COMMIT")->insert(0, 1);
      const uint32_t all = session.phase_mask();
      const uint32_t out = all & ~(1u << options.phase_out);
      std::vector<std::string> misses;
      session.run_until(to_ps(options.phase_out_from_s), kStepPollPs);
      if (!session.write("PHASE_EN", out) || !session.write("CTRL", control)) misses.push_back("take-out write failed");
      report.out() << format("PHASE_EN 0x%02x at %.1f us\n", out, ps_to_us(bench.now_ps()));
      session.run_until(to_ps(options.phase_out_to_s), kStepPollPs);
      if (!session.write("PHASE_EN", all) || !session.write("CTRL", control)) misses.push_back("return write failed");
      report.out() << format("PHASE_EN 0x%02x at %.1f us\n", all, ps_to_us(bench.now_ps()));
      report.check("phase take-out", misses.empty(),
                   format("phase %d out from %.1f us to %.1f us", options.phase_out,
                          options.phase_out_from_s * 1e6, options.phase_out_to_s * 1e6),
                   misses);
    }

    session.run_until(end, kStepPollPs);
    power_good_check(session);
    const uint64_t pgood = bench.rail().pgood_rise_ps();
    if (pgood == 0) {
      report.fail("trim tracking", "power good never rose");
      report.fail("on-time over time", "power good never rose");
      session.common_checks(0);
      return report.finish();
    }

    // Trim movement against the replica's ideal movement
    const double temp_start = bench.temperature_at(pgood);
    const double temp_end = bench.temperature_at(end);
    const int replica_from = trim_at(session, kReplicaLine, pgood);
    const int replica_to = trim_at(session, kReplicaLine, end);
    const int ideal_to = bench.line(kReplicaLine).ideal_trim(temp_end);
    report.out() << format("temperature %.1f C at power good, %.1f C at the end\n", temp_start, temp_end);
    report.out() << "line     trim at pgood  at end  steps\n";
    std::vector<std::string> misses;
    for (int line = 0; line < kNumLines; ++line) {
      if (line < kNumPhases && !((session.phase_mask() >> line) & 1u)) continue;
      int steps = 0;
      for (const auto& change : bench.pulses().trim_changes()) {
        if (change.line == line && change.time_ps >= pgood) ++steps;
      }
      const int from = trim_at(session, line, pgood);
      const int to = trim_at(session, line, end);
      report.out() << format("%-8s %8d %8d %6d\n", line_name(line).c_str(), from, to, steps);
      const int followed = std::clamp(from + replica_to - replica_from, 0, kLastCode) - from;
      if (line < kNumPhases && std::abs((to - from) - followed) > 1) {
        misses.push_back(format("%s moved %+d, replica moved %+d", line_name(line).c_str(), to - from,
                                replica_to - replica_from));
      }
    }
    if (!dut_tracking_enabled()) {
      report.fail("trim tracking", "the design is built without tracking");
    } else {
      if (std::abs(replica_to - ideal_to) > 1) {
        misses.push_back(format("replica ends at %d, the model's ideal at %.1f C is %d", replica_to, temp_end, ideal_to));
      }
      report.check("trim tracking", misses.empty(),
                   format("replica %d -> %d, ideal at the end %d", replica_from, replica_to, ideal_to), misses);
    }

    // On-time error in time buckets
    const uint64_t span = (end - pgood) / kDriftBuckets;
    report.out() << "on-time error by interval\n";
    for (int bucket = 0; bucket < kDriftBuckets; ++bucket) {
      const uint64_t from = pgood + bucket * span;
      const uint64_t to = bucket + 1 == kDriftBuckets ? end : from + span;
      double worst = 0.0;
      int count = 0;
      for (int phase = 0; phase < session.enabled_phases(); ++phase) {
        const OnTimeStats stats = session.score_on_time(phase, from, to);
        count += stats.count;
        worst = std::max({worst, std::fabs(stats.min_error), std::fabs(stats.max_error)});
      }
      report.out() << format("  %7.1f..%7.1f us  %5.1f C  %6d pulses  worst %.3f LSB\n", ps_to_us(from), ps_to_us(to),
                             bench.temperature_at(to), count, worst);
    }
    on_time_check(session, "on-time over time", pgood, end, false);
    trim_limit_check(session, pgood, end);
    retry_pass_check(session, end);
    ramp_tracking_check(session);
    session.common_checks(pgood);
  }
  return report.finish();
}

int run_fault(const SimOptions& options) {
  Report report(std::cout);
  if (options.faults.empty()) {
    report.fail("fault", "no --inject given");
    return report.finish();
  }
  Session session(options, report);
  if (!begin(session, "fault", true, true)) return report.finish();
  Bench& bench = session.bench();

  uint64_t latest = 0;
  for (const auto& fault : options.faults) latest = std::max(latest, to_ps(fault.time_s));
  const uint64_t end = run_end(options, std::max(kStartupRunPs, latest + kFaultTailPs));
  session.set_check_empty_log(true);
  session.run_until(end, kFaultPollPs);
  session.print_log();

  // Every entry against the cause-log rules, and the empty log reading 0
  std::vector<std::string> log_misses = session.cause_log_misses();
  if (session.empty_log_reads() == 0) log_misses.push_back("the log was never seen empty, so its empty reads were not checked");
  report.check("cause log", log_misses.empty(),
               format("%zu entries, %llu reads of the empty log", session.log().size(),
                      static_cast<unsigned long long>(session.empty_log_reads())),
               log_misses);
  const uint64_t pgood = bench.rail().pgood_rise_ps();
  const double tsw_ps = session.tsw_ps();

  for (const auto& fault : options.faults) {
    const int line = fault.line;
    const std::string name = std::string(kind_name(fault.kind)) + " " + line_name(line);
    uint64_t inject = to_ps(fault.time_s);
    if (fault.kind == FaultSpec::Kind::kMeasGlitch && !fault.has_time) inject = bench.driver(line).glitch_start_ps();
    if (inject == kNever) {
      report.fail(name, "the line's ring never ran, so the fault never acted");
      continue;
    }

    // Log entries for this line or phase after the injection
    std::vector<LogEntry> entries;
    for (const auto& entry : session.log()) {
      const bool about_line = entry.source == kSourceLine && entry.index == line;
      const bool about_phase = entry.source == kSourcePhase && entry.index == line && line < kNumPhases;
      if ((about_line || about_phase) && entry.seen_ps >= inject) entries.push_back(entry);
    }
    auto first_entry = [&](int cause, int action) -> const LogEntry* {
      for (const auto& entry : entries) {
        if ((cause < 0 || entry.cause == cause) && (action < 0 || entry.action == action)) return &entry;
      }
      return nullptr;
    };

    uint32_t table = 0;
    const std::string table_name = "CAL_TABLE[" + std::to_string(line) + "]";
    session.read(table_name, table);
    report.out() << format("%s: %s code %u cause %u retries %u passed %u gave_up %u\n", name.c_str(),
                           table_name.c_str(), session.field_of(table_name, "CODE", table),
                           session.field_of(table_name, "CAUSE", table), session.field_of(table_name, "RETRIES", table),
                           session.field_of(table_name, "PASSED", table), session.field_of(table_name, "GAVE_UP", table));

    switch (fault.kind) {
      case FaultSpec::Kind::kRingStop:
      case FaultSpec::Kind::kRunaway: {
        // A line that has passed is in operation from its phase's first pulse after the stop
        const uint64_t passed = session.first_bit_set(session.cal_results(), kPassedLsb + line, 0);
        const bool in_operation =
            line < kNumPhases && (fine_at(session, line, inject) || (passed != 0 && passed <= inject));
        if (in_operation) {
          uint64_t reference = inject;
          if (!fine_at(session, line, inject)) {
            for (const auto& pulse : bench.pulses().pulses()) {
              if (pulse.phase == line && pulse.rise_ps >= inject) {
                reference = pulse.rise_ps;
                break;
              }
            }
          }

          // Fallback within three switching periods of the stop
          const uint64_t state_drop = session.first_bit_clear(session.phase_states(), kFineLsb + line, reference);
          const uint64_t coarse = first_coarse_pulse(session, line, reference);
          const LogEntry* fallback = first_entry(-1, kActionCoarseOnly);
          uint64_t seen = 0;
          for (uint64_t time : {state_drop, coarse, fallback ? fallback->seen_ps : 0}) {
            if (time != 0) seen = seen == 0 ? time : std::min(seen, time);
          }
          const double budget = kFallbackPeriods * tsw_ps;
          std::vector<std::string> misses;
          if (fault.kind == FaultSpec::Kind::kRunaway) {
            misses.push_back("a phase ring runs only while calibrating, so a runaway in operation has no effect here");
          } else if (seen == 0) {
            misses.push_back("the phase never left fine mode");
          } else if (static_cast<double>(seen - reference) > budget) {
            misses.push_back(format("left fine mode %.3f us after the stop took effect, budget %.3f us",
                                    ps_to_us(seen - reference), budget * 1e-6));
          }
          if (fault.kind == FaultSpec::Kind::kRingStop && !first_entry(fault.stuck_high ? kCauseEopEarly : kCauseEopMissing, -1)) {
            misses.push_back(std::string("no ") + (fault.stuck_high ? "early" : "missing") +
                             " end-of-pulse cause logged for the phase");
          }

          // The fallback starts an attempt on the line: a lasting stop gives
          // up as a stopped ring, one that ends lets the attempt pass and the
          // phase return to fine mode
          if (fault.kind == FaultSpec::Kind::kRingStop && seen != 0) {
            const LogEntry* stopped = first_entry(kCauseRingStopped, -1);
            const LogEntry* gave_up = nullptr;
            for (const auto& entry : entries) {
              if (entry.source == kSourceLine && entry.action == kActionCoarseOnly) gave_up = &entry;
            }
            const uint32_t passed_bit = session.field_of(table_name, "PASSED", table);
            if (fault.duration_s > 0.0) {
              const uint64_t stop_end = inject + to_ps(fault.duration_s);
              const uint64_t back = first_fine_pulse(session, line, stop_end);
              if (back == 0) misses.push_back("the phase did not return to fine mode after the stop ended");
              if (gave_up) misses.push_back("the line gave up although the stop ended");
              if (passed_bit != 1) misses.push_back("CAL_TABLE does not show a pass after the stop ended");
              report.out() << format("%s: stop ended at %.3f us, first fine pulse again at %s\n", name.c_str(),
                                     ps_to_us(stop_end),
                                     back ? format("%.3f us", ps_to_us(back)).c_str() : "never");
            } else {
              if (!stopped) misses.push_back("no ring-stopped cause logged for the line after the fallback");
              if (!gave_up || gave_up->cause != kCauseRingStopped) {
                misses.push_back("the line did not give up as a stopped ring");
              }

              // Outside CALIBRATE each of the three retries waits one to two windows
              if (gave_up && gave_up->seen_ps > seen) {
                const uint64_t after = gave_up->seen_ps - seen;
                const uint64_t least = 3 * kRetryWindowPs;
                const uint64_t most = 6 * kRetryWindowPs + kGiveUpSlackPs;
                if (after < least || after > most) {
                  misses.push_back(format("gave up %.2f us after the fallback, expected %.2f to %.2f us",
                                          ps_to_us(after), ps_to_us(least), ps_to_us(most)));
                }
                report.out() << format("%s: gave up %.2f us after the fallback\n", name.c_str(), ps_to_us(after));
              }
              if (first_fine_pulse(session, line, seen) != 0) {
                misses.push_back("the phase switched in fine mode again on the stopped line");
              }
            }
          }
          report.check(name + " fallback", misses.empty(),
                       seen ? format("left fine mode %.3f us after the stop took effect at %.3f us (PHASE_STATE %s, "
                                     "first coarse pulse %s), budget 3 periods = %.3f us",
                                     ps_to_us(seen - reference), ps_to_us(reference),
                                     state_drop ? format("%.3f us", ps_to_us(state_drop - reference)).c_str() : "-",
                                     coarse ? format("%.3f us", ps_to_us(coarse - reference)).c_str() : "-",
                                     budget * 1e-6)
                            : "no fallback seen",
                       misses);
        } else {
          // Startup failure: give-up within 50 us of the first attempt
          const int expected = fault.kind == FaultSpec::Kind::kRingStop ? kCauseRingStopped : kCauseRunaway;
          const int action = line == kReplicaLine ? kActionTrackFreeze : kActionCoarseOnly;
          const LogEntry* cause = first_entry(expected, -1);
          const LogEntry* gave_up = first_entry(-1, action);
          const uint64_t start = std::max(bench.driver(line).first_enable_ps() == kNever
                                              ? session.rail_enable_ps()
                                              : bench.driver(line).first_enable_ps(),
                                          inject);
          std::vector<std::string> misses;
          if (!cause) misses.push_back(format("no cause %d logged for the line", expected));
          if (!gave_up) {
            misses.push_back("no give-up logged for the line");
          } else if (gave_up->seen_ps - start > kStartupFailureBudgetPs) {
            misses.push_back(format("gave up %.1f us after the first attempt, over 50 us", ps_to_us(gave_up->seen_ps - start)));
          }
          if (line < kNumPhases && first_fine_pulse(session, line, 0) != 0) {
            misses.push_back("the phase switched in fine mode on the failed line");
          }
          if (line < kNumPhases && pgood != 0 && first_coarse_pulse(session, line, pgood) == 0) {
            misses.push_back("the phase did not keep switching in coarse-only mode");
          }
          report.check(name + " startup failure", misses.empty(),
                       gave_up ? format("cause logged %.2f us, give-up %.2f us after the first attempt",
                                        cause ? ps_to_us(cause->seen_ps - start) : -1.0, ps_to_us(gave_up->seen_ps - start))
                               : "no give-up seen",
                       misses);
        }
        break;
      }
      case FaultSpec::Kind::kTrimNonmono: {
        // Either fine mode on a correct trim, or coarse-only with a cause
        std::vector<std::string> misses;
        const OnTimeStats stats = session.score_on_time(line, pgood ? pgood : session.rail_enable_ps(), end);
        for (const auto& miss : stats.misses) misses.push_back(miss);
        const bool fine = stats.count > 0;
        if (!fine && entries.empty()) misses.push_back("the phase never ran in fine mode and no cause was logged");
        if (!fine && stats.coarse_pulses == 0) misses.push_back("the phase did not switch at all");
        report.check(name, misses.empty(),
                     format("%d fine pulses (worst %.3f LSB), %d coarse, %zu log entries, final code %u (ideal %d)",
                            stats.count, std::max(std::fabs(stats.min_error), std::fabs(stats.max_error)),
                            stats.coarse_pulses, entries.size(), session.field_of(table_name, "CODE", table),
                            bench.line(line).ideal_trim(bench.temperature_c())),
                     misses);
        break;
      }
      case FaultSpec::Kind::kMeasGlitch: {
        const LogEntry* glitch = first_entry(kCauseGlitch, -1);
        const int action = line == kReplicaLine ? kActionTrackFreeze : kActionCoarseOnly;
        const LogEntry* gave_up = first_entry(-1, action);
        const uint64_t extra = bench.driver(line).glitch_edges();
        std::vector<std::string> misses;
        if (extra == 0) misses.push_back("no extra edge met a running ring, so the burst never acted");
        if (fault.persistent && !gave_up) misses.push_back("a persistent glitch did not end in give-up");
        if (!fault.persistent && gave_up) misses.push_back("a single burst ended in give-up");

        if (line == kReplicaLine) {
          // Tracking compares every window with its partner, so the glitch must be seen
          if (!glitch) misses.push_back("no measurement-glitch cause logged for the replica");
          // A bad window moves no phase. A retry that passes hands its code
          // to the phases, so from then on they follow the replica's code.
          if (!options.temp.is_step) {
            const auto steps = followed_steps(session, inject, end);
            const uint64_t allowed = steps.empty() ? end : steps.front().first - std::min(steps.front().first, kPsPerUs);
            int moved = 0;
            for (const auto& step : steps) moved += step.second;
            for (const auto& change : bench.pulses().trim_changes()) {
              if (change.line < kNumPhases && change.phase_fine && change.time_ps >= inject && change.time_ps < allowed) {
                misses.push_back(format("phase %d trim %d->%d at %.3f us after the burst, before the replica passed",
                                        change.line, change.from, change.to, ps_to_us(change.time_ps)));
              }
            }
            for (int phase = 0; phase < session.enabled_phases(); ++phase) {
              const int before = trim_at(session, phase, inject);
              const int after = trim_at(session, phase, end);
              if (after - before != std::clamp(before + moved, 0, kLastCode) - before) {
                misses.push_back(format("phase %d trim %d after the burst and %d at the end, the replica's passes "
                                        "moved its code by %+d",
                                        phase, before, after, moved));
              }
            }
          }
        } else {
          // A glitch in a SAR window may show as any cause, but never as a bad trim in use
          const OnTimeStats stats = session.score_on_time(line, pgood ? pgood : session.rail_enable_ps(), end);
          for (const auto& miss : stats.misses) misses.push_back(miss);
          if (stats.count == 0 && entries.empty()) misses.push_back("the phase never ran in fine mode and no cause was logged");
        }
        std::string causes;
        for (const auto& entry : entries) causes += format("%s%d", causes.empty() ? "" : ",", entry.cause);
        report.check(name, misses.empty(),
                     format("burst from %.1f us, %llu extra edges, causes logged [%s], glitch cause %s", ps_to_us(inject),
                            static_cast<unsigned long long>(extra), causes.c_str(),
                            glitch ? format("%.2f us after the burst began", ps_to_us(glitch->seen_ps - inject)).c_str()
                                   : "never"),
                     misses);
        break;
      }
    }

    // Rail deviation through the event
    const uint64_t from = std::max(inject, pgood);
    if (pgood == 0) {
      report.fail(name + " rail", "power good never rose");
    } else {
      const double deviation = bench.rail().max_deviation(from, end);
      const double band = options.recovery_band * options.vout;
      const uint64_t outside = bench.rail().last_outside(from, end, options.vout, band);
      report.check(name + " rail", deviation <= kFaultRailLimitV,
                   format("max |Vout - Vref| %.2f mV from %.1f us to %.1f us at %.0f A (limit 20 mV), within 1%% "
                          "from %.1f us",
                          deviation * 1e3, ps_to_us(from), ps_to_us(end), options.load.to,
                          ps_to_us(std::max(outside, from))));
    }
  }

  power_good_check(session);
  session.common_checks(pgood);
  return report.finish();
}

}  // namespace mrt::sim
