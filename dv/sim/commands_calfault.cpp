// Calibration failures and sequencer corners

#include <algorithm>
#include <cmath>
#include <functional>
#include <iostream>
#include <string>
#include <vector>

#include "commands.h"
#include "scenario_steps.h"
#include "session.h"

namespace mrt::sim {

namespace {

constexpr uint64_t kPsPerUs = 1000000;
constexpr uint64_t kPollPs = kPsPerUs / 4;
constexpr uint64_t kStepPs = 50000;
constexpr int kReplicaLine = 8;
constexpr int kAttemptsToGiveUp = 4;
constexpr int kLastCode = 63;
constexpr int kSarBits = 6;

constexpr int kSourceLine = 0;
constexpr int kCauseNone = 0;
constexpr int kCauseRingStopped = 1;
constexpr int kCauseRunaway = 2;
constexpr int kCauseGlitch = 3;
constexpr int kCauseSarRail = 4;
constexpr int kCauseBracket = 5;
constexpr int kCauseDrift = 6;
constexpr int kActionRetry = 1;
constexpr int kActionCoarseOnly = 2;
constexpr int kActionTrackFreeze = 3;

constexpr uint64_t kPgoodBudgetPs = 300 * kPsPerUs;

// Bench figures: an answer is logged within a few cycles of the failure, and
// the bench reads the log every 0.25 us
constexpr uint64_t kLogSlackPs = kPsPerUs;

// On-time is scored after a freeze only while the temperature stays this
// close to its value at the freeze
constexpr double kFreezeBandC = 5.0;

uint64_t to_ps(double seconds) { return static_cast<uint64_t>(std::llround(seconds * 1e12)); }

bool bit(uint32_t word, int index) { return ((word >> index) & 1u) != 0; }

int field_lsb(const std::string& reg, const std::string& field) {
  const RegisterMap& map = RegisterMap::instance();
  return map.field(map.at(reg), field)->lsb;
}

uint32_t read_field(Session& session, const std::string& reg, const std::string& field) {
  uint32_t word = 0;
  session.read(reg, word);
  return session.field_of(reg, field, word);
}

bool run_until_true(Session& session, uint64_t deadline_ps, const std::function<bool()>& done, uint64_t poll_ps = kPollPs) {
  while (!done()) {
    if (session.bench().now_ps() >= deadline_ps) return false;
    session.run_until(std::min(deadline_ps, session.bench().now_ps() + kStepPs), poll_ps);
  }
  return true;
}

// Calibration settings as written, for the attempt prediction
struct CalSettings {
  int target = 2048;
  int bracket_limit = 24;
  int min_count = 1024;
  int max_count = 4096;
  int glitch_tol = 4;
  int track_threshold = 16;
  int drift_bound = 8;
};

CalSettings read_cal_settings(Session& session) {
  CalSettings cal;
  cal.target = static_cast<int>(read_field(session, "CAL_TARGET", "TARGET"));
  cal.bracket_limit = static_cast<int>(read_field(session, "CAL_TARGET", "BRACKET_LIMIT"));
  cal.min_count = static_cast<int>(read_field(session, "CAL_LIMITS", "MIN_COUNT"));
  cal.max_count = static_cast<int>(read_field(session, "CAL_LIMITS", "MAX_COUNT"));
  cal.glitch_tol = static_cast<int>(read_field(session, "CAL_CFG", "GLITCH_TOL"));
  cal.track_threshold = static_cast<int>(read_field(session, "CAL_CFG", "TRACK_THRESHOLD"));
  cal.drift_bound = static_cast<int>(read_field(session, "CAL_CFG", "DRIFT_BOUND"));
  return cal;
}

// Outcome of one attempt on a running line, by the rules of the Attempt
// section applied to the model's ring counts. A count within one of a
// threshold can read either way, which makes the outcome uncertain.
struct Prediction {
  int cause = kCauseNone;
  int code = 0;
  bool certain = true;
};

Prediction predict_attempt(const DelayLine& line, double temp_c, const CalSettings& cal) {
  Prediction result;
  auto count = [&](int code) { return line.ring_count(code, temp_c); };
  auto near = [&](double value, double threshold) { return std::fabs(value - threshold) <= 1.0; };

  // Health check and window limits at the first trial code
  const double first = count(kTrimMid);
  if (first < cal.min_count) {
    result.cause = kCauseRingStopped;
    result.code = kTrimMid;
    return result;
  }
  if (first > cal.max_count) {
    result.cause = kCauseRunaway;
    result.code = kTrimMid;
    return result;
  }

  // Six SAR windows
  int code = 0;
  for (int bit_index = kSarBits - 1; bit_index >= 0; --bit_index) {
    const int trial = code | (1 << bit_index);
    const double value = count(trial);
    if (value < cal.min_count || value > cal.max_count) {
      result.cause = value < cal.min_count ? kCauseRingStopped : kCauseRunaway;
      result.code = trial;
      return result;
    }
    if (near(value, cal.target)) result.certain = false;
    if (value >= cal.target) code = trial;
  }
  result.code = code;
  if (code == 0 || code == kLastCode) {
    result.cause = kCauseSarRail;
    return result;
  }

  // Verify windows and bracket
  const double at_k = count(code);
  const double above = count(code + 1);
  if (near(at_k, cal.target - 1) || near(above, cal.target)) result.certain = false;
  if (at_k < cal.target - 1 || above > cal.target) {
    result.cause = kCauseBracket;
    return result;
  }
  const double distance = std::min(std::fabs(at_k - cal.target), std::fabs(above - cal.target));
  if (std::fabs(distance - cal.bracket_limit) <= 1.0) result.certain = false;
  if (distance > cal.bracket_limit) result.cause = kCauseBracket;
  return result;
}

// Log entries of one failing run of a line: repeats 1 to 4, three retries and
// the give-up action
void give_up_check(Session& session, const std::string& name, const std::vector<LogEntry>& entries,
                   const std::vector<int>& causes, int give_up_action) {
  std::vector<std::string> misses;
  for (size_t index = 0; index < entries.size() && index < kAttemptsToGiveUp; ++index) {
    const LogEntry& entry = entries[index];
    const int repeats = static_cast<int>(index) + 1;
    const int action = repeats == kAttemptsToGiveUp ? give_up_action : kActionRetry;
    const int cause = causes[index];
    if ((cause >= 0 && entry.cause != cause) || entry.repeats != repeats || entry.action != action) {
      misses.push_back(format("entry %d: %s, expected cause %d action %d repeats %d", repeats, describe_log_entry(entry).c_str(),
                              cause, action, repeats));
    }

    // CAL_TABLE read just after the entry: the retries started so far and the
    // cause. A retry answered in CALIBRATE starts at once and may already count.
    if (!entry.has_line_words) {
      misses.push_back(format("entry %d: CAL_TABLE not read with it", repeats));
      continue;
    }
    const int retries = static_cast<int>(session.field_of("CAL_TABLE[0]", "RETRIES", entry.table_word));
    const int table_cause = static_cast<int>(session.field_of("CAL_TABLE[0]", "CAUSE", entry.table_word));
    const int least = repeats - 1;
    const int most = repeats == kAttemptsToGiveUp ? least : repeats;
    if (retries < least || retries > most || table_cause != entry.cause) {
      misses.push_back(format("entry %d: CAL_TABLE %08x shows retries %d cause %d, expected %d to %d and %d", repeats,
                              entry.table_word, retries, table_cause, least, most, entry.cause));
    }
  }
  if (entries.size() != kAttemptsToGiveUp) {
    misses.push_back(format("%zu entries for the line, expected %d", entries.size(), kAttemptsToGiveUp));
  }
  for (size_t index = 1; index < entries.size(); ++index) {
    if (entries[index].seen_ps < entries[index - 1].seen_ps) misses.push_back("entries out of order");
  }
  std::string seen;
  for (const auto& entry : entries) seen += format("%s%d/%d/%d", seen.empty() ? "" : ", ", entry.cause, entry.action, entry.repeats);
  session.report().check(name, misses.empty(), format("cause/action/repeats: %s", seen.c_str()), misses);
}

void table_check(Session& session, int line, int cause, int code, bool gave_up) {
  const std::string reg = "CAL_TABLE[" + std::to_string(line) + "]";
  const std::string counts = "CAL_COUNT[" + std::to_string(line) + "]";
  uint32_t table = 0;
  uint32_t count_word = 0;
  session.read(reg, table);
  session.read(counts, count_word);
  std::vector<std::string> misses;
  const uint32_t seen_cause = session.field_of(reg, "CAUSE", table);
  const uint32_t seen_code = session.field_of(reg, "CODE", table);
  const uint32_t retries = session.field_of(reg, "RETRIES", table);
  const uint32_t passed = session.field_of(reg, "PASSED", table);
  const uint32_t gave_up_bit = session.field_of(reg, "GAVE_UP", table);
  if (static_cast<int>(seen_cause) != cause) misses.push_back(format("CAUSE %u, expected %d", seen_cause, cause));
  if (code >= 0 && static_cast<int>(seen_code) != code) misses.push_back(format("CODE %u, expected %d", seen_code, code));
  if (gave_up && (retries != 3 || passed != 0 || gave_up_bit != 1)) {
    misses.push_back(format("RETRIES %u PASSED %u GAVE_UP %u, expected 3 0 1", retries, passed, gave_up_bit));
  }
  if (cause == kCauseSarRail && count_word != 0) {
    misses.push_back(format("CAL_COUNT reads %08x, expected 0 for an attempt that ended before verify", count_word));
  }
  session.report().check(line_name(line) + " table", misses.empty(),
                         format("%s %08x: code %u cause %u retries %u passed %u gave_up %u, %s %08x", reg.c_str(), table,
                                seen_code, seen_cause, retries, passed, gave_up_bit, counts.c_str(), count_word),
                         misses);
}

// Every line but the failing one passed at startup
void others_passed_check(Session& session, uint32_t failing) {
  uint32_t results = 0;
  session.read("CAL_RESULT", results);
  const uint32_t passed = session.field_of("CAL_RESULT", "PASSED", results);
  const uint32_t lines = (session.phase_mask() | (dut_tracking_enabled() ? 1u << kReplicaLine : 0u)) & ~failing;
  session.report().check("other lines", (passed & lines) == lines,
                         format("CAL_RESULT.PASSED %03x, lines %03x expected", passed, lines));
}

// Causes of other lines only where a retry of that line passed, as a line
// drifting during a ramp can fail its first attempt
void no_other_cause_check(Session& session, int line, uint64_t judged_from = 0) {
  std::vector<std::string> misses = session.cause_log_misses();
  for (const auto& entry : session.log()) {
    if (entry.source == kSourceLine && entry.index == line && entry.seen_ps >= judged_from) continue;
    bool passed_later = false;
    if (entry.source == kSourceLine && entry.action == kActionRetry) {
      passed_later = session.first_bit_set(session.cal_results(), field_lsb("CAL_RESULT", "PASSED") + entry.index,
                                           entry.seen_ps) != 0;
    }
    if (!passed_later) misses.push_back("other cause: " + describe_log_entry(entry));
  }
  session.report().check("cause log", misses.empty(), format("%zu entries", session.log().size()), misses);
}

// A phase line whose trim range ends short of the target or past it

int scenario_sar_rail(Session& session) {
  Report& report = session.report();
  Bench& bench = session.bench();
  const SimOptions& options = session.options();
  int line = -1;
  for (const auto& delay : options.line_delays) {
    if (!delay.has_time && delay.line < session.enabled_phases()) line = delay.line;
  }
  if (line < 0) {
    report.fail("line delay", "needs --line-delay N=FACTOR on an enabled phase line from time zero");
    return report.finish();
  }
  const uint64_t end = options.until_given ? to_ps(options.until_s) : 600 * kPsPerUs;
  session.set_check_empty_log(true);
  session.run_until(end, kPollPs);
  session.print_log();

  // Expected outcome from the model's counts
  const CalSettings cal = read_cal_settings(session);
  const DelayLine& model = bench.line(line);
  const double temp = bench.temperature_c();
  const Prediction predicted = predict_attempt(model, temp, cal);
  report.check("rail placement", predicted.cause == kCauseSarRail && predicted.certain,
               format("model counts %.1f at code 0, %.1f at code 32, %.1f at code 63 against target %d: SAR ends on "
                      "code %d, cause %d",
                      model.ring_count(0, temp), model.ring_count(kTrimMid, temp), model.ring_count(kLastCode, temp),
                      cal.target, predicted.code, predicted.cause));

  const std::vector<LogEntry> entries = line_log_entries(session, line);
  give_up_check(session, "SAR rail retries and give-up", entries,
                std::vector<int>(kAttemptsToGiveUp, kCauseSarRail), kActionCoarseOnly);
  table_check(session, line, kCauseSarRail, predicted.code, true);

  // Coarse-only throughout, the other lines calibrated
  std::vector<std::string> mode_misses;
  const uint64_t pgood = bench.rail().pgood_rise_ps();
  int coarse = 0;
  for (const auto& pulse : bench.pulses().pulses()) {
    if (pulse.phase != line) continue;
    if (pulse.launched) {
      mode_misses.push_back(format("phase %d launched its line at %.3f us", line, ps_to_us(pulse.rise_ps)));
      break;
    }
    if (pgood != 0 && pulse.rise_ps >= pgood) ++coarse;
  }
  if (session.first_bit_set(session.phase_states(), field_lsb("PHASE_STATE", "FINE") + line, 0) != 0) {
    mode_misses.push_back("PHASE_STATE.FINE showed the phase in fine mode");
  }
  if (coarse == 0) mode_misses.push_back("the phase did not switch in coarse-only mode after power good");
  report.check("coarse-only phase", mode_misses.empty(), format("%d coarse pulses after power good", coarse), mode_misses);
  others_passed_check(session, 1u << line);
  no_other_cause_check(session, line);

  check_power_good(session, kPgoodBudgetPs);
  if (pgood == 0) {
    report.fail("on-time", "power good never rose, so no regulated pulse to score");
  } else {
    check_all_on_time(session, "on-time of the other phases", pgood, bench.now_ps(), 1u << line);
  }
  session.common_checks(pgood);
  return report.finish();
}

// Replica failures: a tracking failure, its retries and the freeze

enum class ReplicaFault { kNone, kRingStop, kLineDelay, kNonmono };

int scenario_replica(Session& session) {
  Report& report = session.report();
  Bench& bench = session.bench();
  const SimOptions& options = session.options();
  if (!dut_tracking_enabled()) {
    report.fail("tracking", "the design is built without tracking");
    return report.finish();
  }

  // Stimulus on the replica
  ReplicaFault kind = ReplicaFault::kNone;
  uint64_t inject = 0;
  double delay_factor = 0.0;
  for (const auto& fault : options.faults) {
    if (fault.line != kReplicaLine) continue;
    if (fault.kind == FaultSpec::Kind::kRingStop) {
      kind = ReplicaFault::kRingStop;
      inject = to_ps(fault.time_s);
    } else if (fault.kind == FaultSpec::Kind::kTrimNonmono) {
      kind = ReplicaFault::kNonmono;
    }
  }
  for (const auto& delay : options.line_delays) {
    if (delay.line != kReplicaLine) continue;
    kind = ReplicaFault::kLineDelay;
    inject = delay.has_time ? to_ps(delay.time_s) : 0;
    delay_factor = delay.factor;
  }
  const uint64_t end = options.until_given ? to_ps(options.until_s) : 800 * kPsPerUs;
  session.set_check_empty_log(true);
  session.run_until(end, kPollPs);
  session.print_log();

  const CalSettings cal = read_cal_settings(session);
  const DelayLine& model = bench.line(kReplicaLine);
  const uint64_t first_pass = session.first_bit_set(session.cal_results(), field_lsb("CAL_RESULT", "PASSED") + kReplicaLine, 0);

  // A startup attempt can fail on a ramp and pass on its retry, so only the
  // entries from the fault on, or from the first pass for a drift, are judged
  const uint64_t judged_from = kind == ReplicaFault::kNonmono ? 0 : kind == ReplicaFault::kNone ? first_pass : inject;
  const std::vector<LogEntry> entries = line_log_entries(session, kReplicaLine, judged_from);
  const uint64_t pgood = bench.rail().pgood_rise_ps();
  const double tsw_ps = session.tsw_ps();
  report.out() << format("replica: %zu entries from %.3f us, calibration settings target %d, drift bound %d, tracking threshold %d\n",
                         entries.size(), ps_to_us(judged_from), cal.target, cal.drift_bound, cal.track_threshold);

  // Replica code history from its trim
  auto replica_code_at = [&](uint64_t time_ps) {
    int code = kTrimMid;
    for (const auto& change : bench.pulses().trim_changes()) {
      if (change.line != kReplicaLine || change.time_ps > time_ps) continue;
      code = change.to;
    }
    return code;
  };

  // Print the replica's code steps and the phase deltas that follow each
  std::string steps;
  for (const auto& change : bench.pulses().trim_changes()) {
    if (change.line != kReplicaLine || first_pass == 0 || change.time_ps < first_pass) continue;
    int deltas = 0;
    for (const auto& other : bench.pulses().trim_changes()) {
      if (other.line < kNumPhases && other.phase_fine && other.time_ps >= change.time_ps &&
          other.time_ps < change.time_ps + 2 * static_cast<uint64_t>(tsw_ps) + kLogSlackPs) {
        ++deltas;
      }
    }
    steps += format("%s%.3f us %d->%d (%d phase deltas)", steps.empty() ? "" : ", ", ps_to_us(change.time_ps), change.from,
                    change.to, deltas);
  }
  report.out() << "replica trim after its first pass: " << (steps.empty() ? "no change" : steps) << "\n";

  // Causes expected from the stimulus and the model
  std::vector<int> causes(kAttemptsToGiveUp, -1);
  bool gives_up = true;
  std::vector<std::string> setup;
  switch (kind) {
    case ReplicaFault::kRingStop:
      causes.assign(kAttemptsToGiveUp, kCauseRingStopped);
      if (first_pass == 0 || first_pass > inject) setup.push_back("the replica had not passed before the stop");
      break;
    case ReplicaFault::kLineDelay: {
      // The tracked code after the change reads below MIN_COUNT or above
      // MAX_COUNT, or the window that holds the change disagrees with its
      // partner. A smaller step walks the code to the drift bound. Every retry
      // is a fresh attempt.
      const double temp = bench.temperature_at(inject);
      const int code = replica_code_at(inject);
      const double count = model.ring_count(code, temp);
      const double old_count = DelayLine(kReplicaLine, options.seed, delay_line_params(options)).ring_count(code, temp);
      const double step = std::fabs(count - old_count);
      causes[0] = count < cal.min_count   ? kCauseRingStopped
                  : count > cal.max_count ? kCauseRunaway
                  : step > cal.glitch_tol ? kCauseGlitch
                                          : kCauseDrift;
      for (int index = 1; index < kAttemptsToGiveUp; ++index) {
        const uint64_t at = index < static_cast<int>(entries.size()) ? entries[index].seen_ps : end;
        const Prediction retry = predict_attempt(model, bench.temperature_at(at), cal);
        if (!retry.certain) setup.push_back(format("retry %d outcome uncertain in the model", index));
        causes[index] = retry.cause;
        if (retry.cause == kCauseNone) gives_up = false;
      }
      report.out() << format("replica after the change: code %d counts %.1f (%.1f before), expected causes %d %d %d %d\n", code, count, old_count,
                             causes[0], causes[1], causes[2], causes[3]);
      if (inject == 0 || (first_pass != 0 && first_pass > inject)) setup.push_back("the delay change is not after the replica passed");
      if (delay_factor <= 0.0) setup.push_back("no delay factor");
      break;
    }
    case ReplicaFault::kNonmono: {
      // Every attempt at the temperature of its entry
      for (int index = 0; index < kAttemptsToGiveUp; ++index) {
        const uint64_t at = index < static_cast<int>(entries.size()) ? entries[index].seen_ps : end;
        const Prediction attempt = predict_attempt(model, bench.temperature_at(at), cal);
        causes[index] = attempt.cause;
        if (attempt.cause != kCauseBracket || !attempt.certain) {
          setup.push_back(format("attempt %d: the model does not give a certain bracket failure (cause %d, code %d)",
                                 index + 1, attempt.cause, attempt.code));
        }
      }
      break;
    }
    case ReplicaFault::kNone: {
      causes.assign(kAttemptsToGiveUp, kCauseDrift);
      gives_up = false;
      if (!options.temp.is_step) setup.push_back("a drift needs a temperature ramp");
      break;
    }
  }
  report.check("replica stimulus", setup.empty(), "expected causes from the stimulus and the model", setup);

  // Retries and give-up
  if (gives_up) {
    give_up_check(session, "replica retries and give-up", entries, causes, kActionTrackFreeze);
    table_check(session, kReplicaLine, causes[kAttemptsToGiveUp - 1], -1, true);
  } else {
    // Each drift entry is a first failure whose retry passes
    std::vector<std::string> misses;
    if (entries.empty()) misses.push_back("no replica cause logged");
    for (const auto& entry : entries) {
      if (entry.cause != kCauseDrift || entry.action != kActionRetry || entry.repeats != 1) {
        misses.push_back("unexpected entry: " + describe_log_entry(entry));
        continue;
      }
      if (!entry.has_line_words || session.field_of("CAL_TABLE[8]", "RETRIES", entry.table_word) != 0 ||
          session.field_of("CAL_TABLE[8]", "CAUSE", entry.table_word) != kCauseDrift ||
          session.field_of("CAL_TABLE[8]", "PASSED", entry.table_word) != 0) {
        misses.push_back(format("CAL_TABLE[8] reads %08x with the drift entry, expected cause 6, retries 0, not passed",
                                entry.table_word));
      }
      const uint64_t pass = session.first_bit_set(session.cal_results(), field_lsb("CAL_RESULT", "PASSED") + kReplicaLine,
                                                  entry.seen_ps);
      if (pass == 0) misses.push_back(format("no pass after the drift at %.3f us", ps_to_us(entry.seen_ps)));
    }
    report.check("replica drift and retry", misses.empty(), format("%zu drift entries", entries.size()), misses);

    // The tracked code at each drift is one step short of passing the bound
    std::vector<std::string> code_misses;
    uint64_t calibrated_at = first_pass;
    for (const auto& entry : entries) {
      if (!entry.has_line_words) {
        code_misses.push_back("CAL_TABLE not read with the entry");
        continue;
      }
      const int tracked = static_cast<int>(session.field_of("CAL_TABLE[8]", "CODE", entry.table_word));
      const int calibrated = replica_code_at(calibrated_at + kLogSlackPs);
      const int distance = std::abs(tracked - calibrated);
      report.out() << format("drift at %.3f us: tracked code %d, calibrated code %d, bound %d\n", ps_to_us(entry.seen_ps),
                             tracked, calibrated, cal.drift_bound);
      // Take the next step as away from the calibrated code, as on a steady ramp
      const int next = tracked + (tracked >= calibrated ? 1 : -1);
      const bool next_past = std::abs(next - calibrated) > cal.drift_bound || next <= 0 || next >= kLastCode;
      if (distance > cal.drift_bound || !next_past) {
        code_misses.push_back(format("drift raised with the tracked code %d, calibrated code %d and DRIFT_BOUND %d: "
                                     "expected the code within the bound and its next step past it or on a rail",
                                     tracked, calibrated, cal.drift_bound));
      }
      calibrated_at = session.first_bit_set(session.cal_results(), field_lsb("CAL_RESULT", "PASSED") + kReplicaLine,
                                            entry.seen_ps);
    }
    report.check("drift at the bound", code_misses.empty(), format("%zu drift entries", entries.size()), code_misses);
  }

  // No phase trim moves on a bad window: from the first failure to the end,
  // or to the passing retry of a drift
  const uint64_t failed = entries.empty() ? 0 : entries.front().seen_ps;
  uint64_t quiet_to = end;
  if (!gives_up && failed != 0) {
    // The read that shows the pass can come after the first catch-up delta
    quiet_to = session.first_bit_set(session.cal_results(), field_lsb("CAL_RESULT", "PASSED") + kReplicaLine, failed);
    quiet_to = quiet_to == 0 ? end : quiet_to - std::min(quiet_to, kLogSlackPs);
  }
  const uint64_t quiet_from = failed + static_cast<uint64_t>(tsw_ps) + kLogSlackPs;
  std::vector<std::string> trim_misses;
  int earlier_steps = 0;
  for (const auto& change : bench.pulses().trim_changes()) {
    if (change.line >= kNumPhases || !change.phase_fine) continue;
    if (change.time_ps < quiet_from) {
      if (first_pass != 0 && change.time_ps > first_pass) ++earlier_steps;
      continue;
    }
    if (change.time_ps <= quiet_to && trim_misses.size() < 10) {
      trim_misses.push_back(format("phase %d trim %d->%d at %.3f us", change.line, change.from, change.to,
                                   ps_to_us(change.time_ps)));
    }
  }
  if (failed == 0) trim_misses.push_back("no replica failure logged");
  report.check(gives_up ? "deltas frozen" : "no delta from a bad window", trim_misses.empty(),
               format("no fine-mode phase trim change from %.3f us to %.3f us, %d deltas before", ps_to_us(quiet_from),
                      ps_to_us(quiet_to), earlier_steps),
               trim_misses);

  // Every phase follows the replica's code, across its passing retries too:
  // from the startup to the end each fine phase moves as far as the replica
  if (!gives_up) {
    std::vector<std::string> follow_misses;
    const uint64_t settle = 2 * static_cast<uint64_t>(tsw_ps) + kLogSlackPs;
    auto trim_at = [&](int line, uint64_t time_ps) {
      int code = kTrimMid;
      for (const auto& change : bench.pulses().trim_changes()) {
        if (change.line == line && change.time_ps <= time_ps) code = change.to;
      }
      return code;
    };
    uint64_t from = pgood;
    uint64_t last_step = 0;
    for (const auto& change : bench.pulses().trim_changes()) {
      if (change.line != kReplicaLine) continue;
      if (change.time_ps <= from && change.time_ps + settle > from) from = change.time_ps + settle;
      last_step = change.time_ps;
    }
    if (pgood == 0) follow_misses.push_back("power good never rose");
    if (last_step + settle > end) follow_misses.push_back("the replica moved within two periods of the end");
    const auto& results = session.cal_results();
    if (results.empty() || !bit(results.back().word, field_lsb("CAL_RESULT", "PASSED") + kReplicaLine)) {
      follow_misses.push_back("the replica has not passed at the end of the run");
    }
    const int moved = replica_code_at(end) - replica_code_at(from);
    int scored = 0;
    for (int phase = 0; phase < session.enabled_phases() && pgood != 0; ++phase) {
      bool own_attempt = false;
      for (const auto& change : bench.pulses().trim_changes()) {
        if (change.line == phase && change.time_ps > from && !change.phase_fine) own_attempt = true;
      }
      const int start = trim_at(phase, from);
      const int expected = std::clamp(start + moved, 0, kLastCode);
      if (own_attempt) {
        follow_misses.push_back(format("phase %d left fine mode after %.3f us", phase, ps_to_us(from)));
        continue;
      }
      ++scored;
      if (trim_at(phase, end) != expected) {
        follow_misses.push_back(format("phase %d trim %d at the end, %d at %.3f us plus the replica's %+d gives %d", phase,
                                       trim_at(phase, end), start, ps_to_us(from), moved, expected));
      }
    }
    report.check("phases follow the replica", follow_misses.empty(),
                 format("replica %d at %.3f us and %d at the end, %d phases scored", replica_code_at(from),
                        ps_to_us(from), replica_code_at(end), scored),
                 follow_misses);
  }

  // The freeze must be observable: at the replica's code before the failure
  // the model's count moves past the tracking threshold by the end of the run
  if (gives_up && !entries.empty()) {
    const uint64_t before = failed > kLogSlackPs ? failed - kLogSlackPs : 0;
    const int code = replica_code_at(before);
    const double moved = std::fabs(model.ring_count(code, bench.temperature_at(end)) -
                                   model.ring_count(code, bench.temperature_at(before)));
    int steps = 0;
    for (const auto& change : bench.pulses().trim_changes()) {
      if (change.line == kReplicaLine && first_pass != 0 && change.time_ps > first_pass && change.time_ps < before) ++steps;
    }
    report.check("freeze observable", moved > cal.track_threshold,
                 format("replica code %d before the failure, %d tracking steps before it; the model's count there moves "
                        "%.1f counts from the failure to the end (threshold %d)",
                        code, steps, moved, cal.track_threshold));
  }

  // Regulation at the temperature of the freeze
  if (pgood == 0) {
    report.fail("on-time", "power good never rose, so no regulated pulse to score");
  } else {
    const uint64_t from = std::max(pgood, gives_up && !entries.empty() ? entries.back().seen_ps : pgood);
    const double temp = bench.temperature_at(from);
    uint64_t to = from;
    while (to < end && std::fabs(bench.temperature_at(to) - temp) <= kFreezeBandC) to += kPsPerUs;
    to = std::min(to, end);
    report.out() << format("on-time scored from %.1f us (%.1f C) to %.1f us (%.1f C)\n", ps_to_us(from), temp, ps_to_us(to),
                           bench.temperature_at(to));
    check_all_on_time(session, "on-time", from, to, 0);
  }
  no_other_cause_check(session, kReplicaLine, judged_from);
  check_power_good(session, kPgoodBudgetPs);
  session.common_checks(pgood);
  return report.finish();
}

// A request that waits with no phase pickable and is served past a phase
// held over its current limit

int scenario_pending(Session& session) {
  Report& report = session.report();
  Bench& bench = session.bench();
  const SimOptions& options = session.options();

  // The held phase and its limit
  int held = -1;
  for (size_t index = 0; index < options.isns_offset.size(); ++index) {
    if (options.isns_offset[index] > 0.0) held = static_cast<int>(index);
  }
  const uint32_t limit = read_field(session, "OC_PHASE_CFG", "LIMIT");
  const uint32_t response = read_field(session, "OC_PHASE_CFG", "RESPONSE");
  const uint32_t min_off = read_field(session, "PULSE_CFG", "MIN_OFF");
  if (held < 0 || held >= session.enabled_phases() || options.isns_offset[held] * 10.0 <= limit || response != 3) {
    report.fail("overcurrent setup", "needs --isns-offset over OC_PHASE_CFG.LIMIT on one enabled phase and RESPONSE 3 (log only)");
    return report.finish();
  }
  report.out() << format("phase %d sensed %.1f A high against a limit of %.1f A, MIN_OFF %u cycles\n", held,
                         options.isns_offset[held], limit / 10.0, min_off);
  bench.pulses().set_idle_exempt(1u << held);
  const uint64_t end = options.until_given ? to_ps(options.until_s) : 500 * kPsPerUs;
  session.run_until(end, kPollPs);
  session.print_log();
  const uint64_t pgood = bench.rail().pgood_rise_ps();

  // Starts of the other phases against the minimum off-time after their own
  // pulse-done. A start on the first allowed edge had its request waiting.
  const uint64_t off_edges = std::max<uint64_t>(min_off, 4);
  std::vector<const PulseRecord*> last(kNumPhases, nullptr);
  std::vector<std::string> misses;
  int on_bound = 0;
  int scored = 0;
  int held_starts = 0;
  int passed_over = 0;
  int previous_phase = -1;
  for (const auto& pulse : bench.pulses().pulses()) {
    if (pgood == 0 || pulse.rise_ps < pgood) {
      last[pulse.phase] = &pulse;
      previous_phase = pulse.phase;
      continue;
    }
    const PulseRecord* before = last[pulse.phase];
    last[pulse.phase] = &pulse;
    if (pulse.phase == held) {
      ++held_starts;
      previous_phase = pulse.phase;
      continue;
    }
    if (before == nullptr || !before->done_known || !pulse.stage_enabled) {
      previous_phase = pulse.phase;
      continue;
    }
    ++scored;
    const uint64_t earliest = before->done_edge + off_edges;
    if (pulse.start_edge < earliest && misses.size() < 10) {
      misses.push_back(format("phase %d started at edge %llu, before edge %llu (pulse-done at %llu + %llu)", pulse.phase,
                              static_cast<unsigned long long>(pulse.start_edge), static_cast<unsigned long long>(earliest),
                              static_cast<unsigned long long>(before->done_edge), static_cast<unsigned long long>(off_edges)));
    }
    if (pulse.start_edge == earliest) {
      ++on_bound;

      // The phase after the last start was passed over while the request waited
      if (previous_phase == pulse.phase) ++passed_over;
    }
    previous_phase = pulse.phase;
  }
  constexpr int kMinHeldServes = 3;
  if (passed_over < kMinHeldServes) {
    misses.push_back(format("%d held starts came right after a start of the same phase, at least %d needed", passed_over,
                            kMinHeldServes));
  }
  report.check("requests held by the minimum off-time", misses.empty(),
               format("%d of %d starts of the other phases came on the first allowed edge, %d of them right after a "
                      "start of the same phase, phase %d started %d times after power good",
                      on_bound, scored, passed_over, held, held_starts),
               misses);

  check_power_good(session, kPgoodBudgetPs);
  session.common_checks(pgood);
  return report.finish();
}

// Stage enable, ring enable and pulse of one phase in every cycle
class PhaseWatch : public PortObserver {
 public:
  explicit PhaseWatch(int phase) : phase_(phase) {}

  struct Cycle {
    uint64_t cycle;
    bool ps_en;
    uint32_t all_en;
    bool pwm;
    bool ring_en;
  };

  void on_edge(const PortSample& sample) override {
    if (!active_) return;
    cycles_.push_back({sample.cycle, bit(sample.ps_en, phase_), sample.ps_en, bit(sample.pwm, phase_), bit(sample.ring_en, phase_)});
  }
  void on_pwm(const PwmEdge&) override {}

  void start() { active_ = true; }
  const std::vector<Cycle>& cycles() const { return cycles_; }

 private:
  int phase_;
  bool active_ = false;
  std::vector<Cycle> cycles_;
};

// The rail stopped while a phase drains its last pulse, then restarted. The
// stop is a cleared CTRL.RAIL_EN, or with "shutdown" an over-temperature
// shutdown from a lowered OT_CFG.LIMIT, timed so that a temperature sample
// falls inside the drain.

int scenario_drain_stop(Session& session) {
  Report& report = session.report();
  Bench& bench = session.bench();
  const SimOptions& options = session.options();
  const bool shutdown = options.arguments.size() > 1 && options.arguments[1] == "shutdown";
  const uint32_t ot_limit = read_field(session, "OT_CFG", "LIMIT");
  const int phase = session.enabled_phases() - 1;
  const uint32_t all = session.phase_mask();
  const uint32_t without = all & ~(1u << phase);
  const uint64_t at = to_ps(options.step_at_s);
  PhaseWatch watch(phase);
  bench.add_observer(&watch);
  const RegisterMap& map = RegisterMap::instance();
  const FieldInfo* rail_en = map.field(map.at("CTRL"), "RAIL_EN");
  const FieldInfo* commit = map.field(map.at("CTRL"), "COMMIT");

  auto commit_mask = [&](uint32_t mask) {
    session.modify("PHASE_EN", {{"MASK", mask}});
    session.write("CTRL", rail_en->insert(0, 1) | commit->insert(0, 1));
    return run_until_true(session, bench.now_ps() + 20 * kPsPerUs, [&] {
      return read_field(session, "STATUS", "COMMIT_PENDING") == 0;
    }, 0);
  };

  // Bench figures: the take-out is applied some 50 cycles after the pulse
  // starts, and a shutdown takes effect within a few cycles of its sample
  constexpr uint64_t kSampleAfterStartEdges = 70;
  constexpr uint64_t kSampleBeforeEndEdges = 15;
  constexpr uint64_t kShutdownEdges = 8;
  auto sample_after = [](uint64_t edge) {
    uint64_t sample = edge - edge % kTempPeriodCycles + kTempOffsetCycles;
    if (sample < edge) sample += kTempPeriodCycles;
    return sample;
  };

  // Take the phase out ten cycles into a pulse. For a shutdown the pulse must
  // hold a temperature sample after the take-out, judged on the last width.
  session.run_until(at, kPollPs);
  size_t next_index = bench.pulses().pulses().size();
  uint64_t width_edges = 0;
  const PulseRecord* pulse = nullptr;
  auto find_pulse = [&] {
    const auto& pulses = bench.pulses().pulses();
    for (; next_index < pulses.size(); ++next_index) {
      const PulseRecord& record = pulses[next_index];
      if (record.phase != phase) continue;
      const uint64_t sample = sample_after(record.start_edge + kSampleAfterStartEdges);
      if (!shutdown || (width_edges > 0 && sample + kSampleBeforeEndEdges <= record.start_edge + width_edges)) {
        pulse = &record;
        return true;
      }
      if (!record.fell) return false;
      width_edges = record.width_ps() / kClockPeriodPs;
    }
    return false;
  };
  const uint64_t search_ps = (shutdown ? 800 : 20) * kPsPerUs;
  if (!run_until_true(session, at + search_ps, find_pulse, 0)) {
    report.fail("pulse", format("phase %d gave no fitting pulse within %.0f us of %.1f us", phase, ps_to_us(search_ps),
                                ps_to_us(at)));
    return report.finish();
  }
  const uint64_t start_edge = pulse->start_edge;
  const size_t pulse_index = static_cast<size_t>(pulse - bench.pulses().pulses().data());
  bench.run_until_ps((start_edge + 10) * kClockPeriodPs);
  watch.start();
  const uint64_t commit_edge = bench.edge();
  if (shutdown) session.modify("OT_CFG", {{"LIMIT", 0}});
  const bool committed = commit_mask(without);
  const uint64_t applied_edge = bench.edge();

  // Stop the rail before the pulse-done
  uint64_t stop_edge = 0;
  if (shutdown) {
    stop_edge = sample_after(start_edge + kSampleAfterStartEdges);
    run_until_true(session, (stop_edge + 4 * kShutdownEdges) * kClockPeriodPs, [&] { return bench.outputs().ps_en == 0; }, 0);
  } else {
    session.write("CTRL", 0);
    stop_edge = bench.edge();
  }
  const PulseRecord& drained = bench.pulses().pulses()[pulse_index];
  const bool in_pulse = !drained.fell || drained.fall_ps >= stop_edge * kClockPeriodPs;
  report.check("stop inside the pulse", committed && in_pulse,
               format("phase %d pulse from edge %llu, PHASE_EN 0x%02x committed at edge %llu and applied by edge %llu, "
                      "%s at edge %llu, pulse %s",
                      phase, static_cast<unsigned long long>(start_edge), without,
                      static_cast<unsigned long long>(commit_edge), static_cast<unsigned long long>(applied_edge),
                      shutdown ? "temperature sample over OT_CFG.LIMIT" : "CTRL.RAIL_EN cleared",
                      static_cast<unsigned long long>(stop_edge),
                      drained.fell ? format("fell at %.3f us", ps_to_us(drained.fall_ps)).c_str() : "still high"));

  // Out of rotation with no recalibration while the rail is off
  session.run_until(bench.now_ps() + 20 * kPsPerUs, kPollPs);
  uint32_t state = 0;
  session.read("PHASE_STATE", state);
  const uint32_t active = session.field_of("PHASE_STATE", "ACTIVE", state);
  const uint32_t calibrating = session.field_of("PHASE_STATE", "CALIBRATING", state);
  const uint32_t rail_state = read_field(session, "STATUS", "RAIL_STATE");
  // ACTIVE follows the stage enables, so it reads 0 while the rail is off
  std::vector<std::string> off_misses;
  if (active != 0) off_misses.push_back(format("PHASE_STATE.ACTIVE 0x%02x with the rail off, expected 0", active));
  const uint32_t stopped_state = shutdown ? 4 : 0;
  if (rail_state != stopped_state) {
    off_misses.push_back(format("STATUS.RAIL_STATE %u, expected %u (%s)", rail_state, stopped_state,
                                shutdown ? "FAULT_OFF" : "OFF"));
  }
  if (calibrating != 0) off_misses.push_back(format("PHASE_STATE.CALIBRATING 0x%02x in OFF", calibrating));
  report.check("taken out in OFF", off_misses.empty(),
               format("PHASE_STATE %08x 20 us after the stop, ACTIVE 0x%02x", state, active), off_misses);

  // Restart with the bit still clear
  const uint64_t restart_ps = bench.now_ps();
  const uint64_t first_enable_ps = session.rail_enable_ps();
  const uint64_t restart_edge = bench.edge();
  if (shutdown) {
    session.modify("OT_CFG", {{"LIMIT", ot_limit}});
    session.write("CTRL", rail_en->insert(0, 1) | commit->insert(0, 1));
  } else {
    session.enable_rail();
  }
  // Allow the restart as long as the first start took, and at least 300 us,
  // plus the minimum off time that FAULT_OFF keeps after a shutdown
  const uint64_t pgood_before = bench.rail().pgood_rise_ps();
  const uint64_t first_start_ps = pgood_before > first_enable_ps ? pgood_before - first_enable_ps : 0;
  const uint64_t off_time_ps = shutdown ? uint64_t{read_field(session, "HICCUP_CFG", "WAIT_US")} * kPsPerUs : 0;
  const uint64_t restart_budget_ps = std::max(kPgoodBudgetPs, first_start_ps) + off_time_ps;
  const bool back = run_until_true(session, restart_ps + restart_budget_ps, [&] {
    return bench.outputs().pgood;
  });
  const uint64_t pgood_again = bench.now_ps();
  session.run_until(bench.now_ps() + 30 * kPsPerUs, kPollPs);
  session.read("PHASE_STATE", state);
  const uint32_t active_restart = session.field_of("PHASE_STATE", "ACTIVE", state);
  std::vector<std::string> restart_misses;
  if (!back) {
    restart_misses.push_back(format("power good did not rise within %.1f us of the restart", ps_to_us(restart_budget_ps)));
  }
  if (active_restart != without) {
    restart_misses.push_back(format("PHASE_STATE.ACTIVE 0x%02x in regulation, expected 0x%02x", active_restart, without));
  }
  report.check("restart", restart_misses.empty(),
               format("power good %.1f us after the restart (first at %.1f us), PHASE_STATE.ACTIVE 0x%02x",
                      ps_to_us(pgood_again - restart_ps), ps_to_us(pgood_before), active_restart),
               restart_misses);

  // Return the phase
  const uint64_t return_edge = bench.edge();
  const bool returned = commit_mask(all);
  session.run_until(bench.now_ps() + 50 * kPsPerUs, kPollPs);
  session.read("PHASE_STATE", state);
  const uint32_t active_end = session.field_of("PHASE_STATE", "ACTIVE", state);

  // Stage and ring enable of the phase, cycle by cycle
  std::vector<std::string> misses;
  uint64_t stage_off = 0;
  uint64_t pwm_off = 0;
  uint64_t all_off = 0;
  uint64_t enable_back = 0;
  int starts_in_drain = 0;
  for (const auto& cycle : watch.cycles()) {
    if (cycle.cycle <= stop_edge) {
      if (!cycle.ps_en && misses.size() < 10) {
        misses.push_back(format("ps_en_o[%d] low in cycle %llu while draining", phase, static_cast<unsigned long long>(cycle.cycle)));
      }
    } else if (cycle.cycle < return_edge) {
      if (stage_off == 0 && !cycle.ps_en) stage_off = cycle.cycle;
      if (pwm_off == 0 && !cycle.pwm) pwm_off = cycle.cycle;
      if (all_off == 0 && cycle.all_en == 0) all_off = cycle.cycle;
      if (stage_off != 0 && cycle.ps_en && misses.size() < 10) {
        misses.push_back(format("ps_en_o[%d] high in cycle %llu with the phase out", phase, static_cast<unsigned long long>(cycle.cycle)));
      }
      if (cycle.ring_en && misses.size() < 10) {
        misses.push_back(format("ring of line %d enabled in cycle %llu although the phase left rotation with the rail "
                                "stopped",
                                phase, static_cast<unsigned long long>(cycle.cycle)));
      }
    } else if (enable_back == 0 && cycle.ps_en) {
      enable_back = cycle.cycle;
    }
  }

  // The write ends at edge W, the rail is OFF from edge W+1, ps_en_o
  // registers low at W+2 and the sample before edge W+3 shows it
  const uint64_t kStopEdges = shutdown ? kShutdownEdges : 3;
  for (const auto& record : bench.pulses().pulses()) {
    if (record.phase == phase && record.start_edge > start_edge && record.start_edge < return_edge) ++starts_in_drain;
  }
  if (starts_in_drain > 0) misses.push_back(format("%d starts of phase %d after the take-out", starts_in_drain, phase));
  if (stage_off == 0 || stage_off > stop_edge + kStopEdges) misses.push_back("ps_en_o of the phase did not fall at the stop");
  if (pwm_off == 0 || pwm_off > stop_edge + kStopEdges) misses.push_back("the drained pulse was not cut at the stop");
  if (all_off == 0 || all_off > stop_edge + kStopEdges) misses.push_back("every ps_en_o did not fall at the stop");
  if (!returned || enable_back == 0) misses.push_back("the phase did not return after PHASE_EN was set again");
  if (active_end != all) misses.push_back(format("PHASE_STATE.ACTIVE 0x%02x after the return, expected 0x%02x", active_end, all));
  int pulses_after = 0;
  for (const auto& record : bench.pulses().pulses()) {
    if (record.phase == phase && record.start_edge > return_edge) ++pulses_after;
  }
  if (pulses_after == 0) misses.push_back("no pulse of the phase after its return");
  report.check("stage enable through the stop", misses.empty(),
               format("phase %d: ps_en_o low from cycle %llu, pulse cut by cycle %llu, every stage off from cycle %llu "
                      "(stop at edge %llu), restart at edge %llu, enabled again in cycle %llu, %d pulses after the return",
                      phase, static_cast<unsigned long long>(stage_off), static_cast<unsigned long long>(pwm_off),
                      static_cast<unsigned long long>(all_off), static_cast<unsigned long long>(stop_edge),
                      static_cast<unsigned long long>(restart_edge), static_cast<unsigned long long>(enable_back),
                      pulses_after),
               misses);

  session.print_log();
  // A shutdown logs over-temperature (13) once, with source rail and action shutdown
  std::vector<std::string> log_misses = session.cause_log_misses();
  size_t expected_entries = 0;
  for (const auto& entry : session.log()) {
    if (shutdown && expected_entries == 0 && entry.source == 2 && entry.cause == 13 && entry.action == 5) {
      ++expected_entries;
      continue;
    }
    log_misses.push_back("cause logged: " + describe_log_entry(entry));
  }
  if (shutdown && expected_entries == 0) log_misses.push_back("no over-temperature shutdown logged");
  report.check("cause log", log_misses.empty(), format("%zu entries", session.log().size()), log_misses);
  if (back) check_all_on_time(session, "on-time after the restart", pgood_again, bench.now_ps(), 0);
  session.common_checks(bench.rail().pgood_rise_ps());
  return report.finish();
}

}  // namespace

int run_calfault(const SimOptions& options) {
  Report report(std::cout);
  if (options.arguments.empty()) {
    report.fail("scenario", "no scenario given (sar_rail, replica, pending, drain_stop)");
    return report.finish();
  }
  const std::string scenario = options.arguments[0];
  Session session(options, report);
  using Runner = int (*)(Session&);
  Runner runner = nullptr;
  if (scenario == "sar_rail") runner = scenario_sar_rail;
  if (scenario == "replica") runner = scenario_replica;
  if (scenario == "pending") runner = scenario_pending;
  if (scenario == "drain_stop") runner = scenario_drain_stop;
  if (runner == nullptr) {
    report.fail("scenario", "unknown scenario '" + scenario + "'");
    return report.finish();
  }
  if (!begin_scenario(session, "calfault", scenario, true)) return report.finish();
  return runner(session);
}

}  // namespace mrt::sim
