// Corner-case scenarios

#include <algorithm>
#include <array>
#include <cmath>
#include <functional>
#include <iostream>
#include <string>
#include <vector>

#include "commands.h"
#include "ring_watch.h"
#include "scenario_steps.h"
#include "session.h"

namespace mrt::sim {

namespace {

constexpr uint64_t kPsPerUs = 1000000;
constexpr uint64_t kWindowPeriodEdges = 4096 + 64;
constexpr uint64_t kGapEdges = 64;
constexpr uint64_t kHealthEdges = 256;
constexpr uint64_t kFirstWindowEdges = 290;
constexpr uint64_t kPollPs = 1 * kPsPerUs;
constexpr uint64_t kFineStepPs = 50000;
constexpr uint64_t kStepIntoWindowEdges = 800;
constexpr int kMaxSkippedAttempts = 6;
constexpr int kSarWindows = 6;
constexpr int kVerifyWindows = 3;
constexpr int kReplicaLine = 8;
constexpr int kShedPhase = 7;
constexpr int kAttemptsToGiveUp = 4;
constexpr int kCauseRingStopped = 1;
constexpr int kCausePhaseOvercurrent = 11;
constexpr int kActionLogged = 0;
constexpr int kActionRetry = 1;
constexpr int kActionCoarseOnly = 2;
constexpr int kActionHiccup = 6;
constexpr int kSourceLine = 0;
constexpr int kCauseTrimLimit = 15;
constexpr int kSourceRail = 2;
constexpr int kRailSoftstart = 2;
constexpr int kRailHiccupWait = 5;
constexpr uint64_t kResponseSlackPs = 100000;
constexpr uint64_t kStartupFailureBudgetPs = 50 * kPsPerUs;
constexpr uint64_t kPgoodBudgetPs = 300 * kPsPerUs;

// Bench figures: the specification bounds neither the add decision after a
// load step nor the time to leave an aborted attempt
constexpr uint64_t kReturnBudgetPs = 20 * kPsPerUs;
constexpr uint64_t kCoarseReturnBudgetPs = 10 * kPsPerUs;
constexpr uint64_t kHighLoadHoldPs = 40 * kPsPerUs;
constexpr uint64_t kShedTimeoutPs = 400 * kPsPerUs;
constexpr double kLowLoadA = 10.0;
constexpr double kHighLoadA = 140.0;

uint64_t to_ps(double seconds) { return static_cast<uint64_t>(std::llround(seconds * 1e12)); }

int field_lsb_passed() {
  const RegisterMap& map = RegisterMap::instance();
  return map.field(map.at("CAL_RESULT"), "PASSED")->lsb;
}

int field_lsb_fine() {
  const RegisterMap& map = RegisterMap::instance();
  return map.field(map.at("PHASE_STATE"), "FINE")->lsb;
}

bool bit(uint32_t word, int index) { return ((word >> index) & 1u) != 0; }

int trim_at(Session& session, int line, uint64_t time_ps) {
  int value = kTrimMid;
  for (const auto& change : session.bench().pulses().trim_changes()) {
    if (change.line != line) continue;
    if (change.time_ps > time_ps) break;
    value = change.to;
  }
  return value;
}

int trim_steps(Session& session, int line, uint64_t from_ps, uint64_t to_ps) {
  int steps = 0;
  for (const auto& change : session.bench().pulses().trim_changes()) {
    if (change.line == line && change.time_ps > from_ps && change.time_ps <= to_ps) ++steps;
  }
  return steps;
}

const PulseRecord* first_pulse(Session& session, int phase, uint64_t after_ps) {
  for (const auto& pulse : session.bench().pulses().pulses()) {
    if (pulse.phase == phase && pulse.rise_ps >= after_ps && pulse.fell) return &pulse;
  }
  return nullptr;
}

// Trim in use for the last pulse of a phase that started before a time
int last_pulse_trim(Session& session, int phase, uint64_t before_ps) {
  int trim = -1;
  for (const auto& pulse : session.bench().pulses().pulses()) {
    if (pulse.phase == phase && pulse.rise_ps < before_ps) trim = pulse.trim;
  }
  return trim;
}

// Run in short steps until a condition holds; false at the deadline
bool run_until_true(Session& session, uint64_t deadline_ps, const std::function<bool()>& done,
                    uint64_t step_ps = kFineStepPs) {
  while (!done()) {
    if (session.bench().now_ps() >= deadline_ps) return false;
    session.run_until(std::min(deadline_ps, session.bench().now_ps() + step_ps), kPollPs);
  }
  return true;
}

void on_time_check(Session& session, const std::string& name, int phase, uint64_t from_ps, uint64_t to_ps) {
  const OnTimeStats stats = session.score_on_time(phase, from_ps, to_ps);
  std::vector<std::string> misses = stats.misses;
  if (stats.count < kMinScoredPulses) {
    misses.push_back(format("phase %d has %d fine pulses to score (at least %d needed), %d coarse", phase, stats.count,
                            kMinScoredPulses, stats.coarse_pulses));
  }
  session.report().check(name, misses.empty(),
                         format("phase %d: %d fine pulses, error %+.3f [%+.3f, %+.3f] LSB against +/-%.0f, %d coarse, "
                                "from %.1f us to %.1f us",
                                phase, stats.count, stats.mean_error, stats.min_error, stats.max_error, kOnTimeLimitLsb,
                                stats.coarse_pulses, ps_to_us(from_ps), ps_to_us(to_ps)),
                         misses);
}

// Window grid: startup trial codes are written in the gap before a window, so
// the first trim change after rail enable gives the window phase to within a gap
struct WindowGrid {
  bool known = false;
  uint64_t anchor = 0;

  uint64_t next_start(uint64_t edge) const {
    if (edge <= anchor) return anchor - ((anchor - edge) / kWindowPeriodEdges) * kWindowPeriodEdges;
    return anchor + ((edge - anchor + kWindowPeriodEdges - 1) / kWindowPeriodEdges) * kWindowPeriodEdges;
  }
};

WindowGrid find_grid(Session& session) {
  WindowGrid grid;
  const uint64_t enable_edge = session.rail_enable_ps() / kClockPeriodPs;
  int consistent = 0;
  int total = 0;
  for (const auto& change : session.bench().pulses().trim_changes()) {
    if (change.line >= kNumPhases || change.edge < enable_edge + kHealthEdges) continue;
    if (!grid.known) {
      grid.known = true;
      grid.anchor = change.edge + kGapEdges;
    }
    if (change.edge > enable_edge + 60 * kPsPerUs / kClockPeriodPs) break;
    ++total;
    const uint64_t offset = (grid.anchor - std::min(grid.anchor, change.edge)) % kWindowPeriodEdges;
    if (offset <= kGapEdges) ++consistent;
  }
  session.report().check("window grid", grid.known && consistent * 10 >= total * 9,
                         grid.known ? format("windows start near edge %llu + n x %llu, %d of %d startup trim changes "
                                             "within the gap before one",
                                             static_cast<unsigned long long>(grid.anchor),
                                             static_cast<unsigned long long>(kWindowPeriodEdges), consistent, total)
                                    : "no startup trim change seen, so the window phase is unknown");
  return grid;
}

// Window of an attempt that holds an edge: 1 to 6 SAR, 7 to 9 verify, 0 before
int window_of(uint64_t first_window, uint64_t edge) {
  if (edge < first_window) return 0;
  return static_cast<int>((edge - first_window) / kWindowPeriodEdges) + 1;
}

std::string window_name(int window) {
  if (window == 0) return "health check";
  if (window <= kSarWindows) return "SAR step " + std::to_string(window);
  if (window <= kSarWindows + kVerifyWindows) return "verify window " + std::to_string(window - kSarWindows);
  return "after verify";
}

// Startup with every line placed so its code sits next to the target

int scenario_boundary(Session& session) {
  Report& report = session.report();
  Bench& bench = session.bench();
  const SimOptions& options = session.options();
  if (bench.placed_codes().empty()) {
    report.fail("boundary placement", "no --boundary given, so no line was placed");
    return report.finish();
  }
  const uint64_t end = options.until_given ? to_ps(options.until_s) : 500 * kPsPerUs;
  session.set_check_empty_log(true);
  session.run_until(end, kPollPs);

  // Placed code against the result of every line
  std::vector<std::string> misses;
  const double temp = bench.temperature_c();
  const int target = 2048;
  report.out() << "line     placed  count(k-1)  count(k)  count(k+1)  code retries cause passed  COUNT_K COUNT_K1\n";
  for (int line = 0; line < kNumLines; ++line) {
    const bool wanted = line == kReplicaLine ? dut_tracking_enabled() : bit(session.phase_mask(), line);
    if (!wanted) continue;
    const DelayLine& model = bench.line(line);
    const int placed = bench.placed_codes()[line];
    const std::string index = "[" + std::to_string(line) + "]";
    uint32_t table = 0;
    uint32_t counts = 0;
    session.read("CAL_TABLE" + index, table);
    session.read("CAL_COUNT" + index, counts);
    const uint32_t code = session.field_of("CAL_TABLE[0]", "CODE", table);
    const uint32_t retries = session.field_of("CAL_TABLE[0]", "RETRIES", table);
    const uint32_t cause = session.field_of("CAL_TABLE[0]", "CAUSE", table);
    const uint32_t passed = session.field_of("CAL_TABLE[0]", "PASSED", table);
    report.out() << format("%-8s %6d  %10.2f  %8.2f  %10.2f  %4u %7u %5u %6u  %7u %8u\n", line_name(line).c_str(), placed,
                           model.ring_count(placed - 1, temp), model.ring_count(placed, temp),
                           model.ring_count(placed + 1, temp), code, retries, cause, passed,
                           session.field_of("CAL_COUNT[0]", "COUNT_K", counts),
                           session.field_of("CAL_COUNT[0]", "COUNT_K1", counts));
    if (std::fabs(model.ring_count(placed, temp) - target) > 1.0) {
      misses.push_back(format("%s placed at %.2f counts, not within one count of %d", line_name(line).c_str(),
                              model.ring_count(placed, temp), target));
    }
    if (code != static_cast<uint32_t>(placed) || passed != 1 || retries != 0 || cause != 0) {
      misses.push_back(format("%s: code %u (placed %d), passed %u, retries %u, cause %u", line_name(line).c_str(), code,
                              placed, passed, retries, cause));
    }
  }
  report.check("boundary codes", misses.empty(), "every line passes its first attempt on its placed code", misses);

  std::vector<std::string> log_misses = session.cause_log_misses();
  for (const auto& entry : session.log()) log_misses.push_back("cause logged: " + describe_log_entry(entry));
  report.check("no cause", log_misses.empty(), format("%zu log entries", session.log().size()), log_misses);

  check_power_good(session, 0);
  const uint64_t pgood = bench.rail().pgood_rise_ps();
  if (pgood == 0) {
    report.fail("on-time", "power good never rose, so no regulated pulse to score");
  } else {
    check_all_on_time(session, "on-time", pgood, bench.now_ps());
  }
  session.common_checks(pgood);
  return report.finish();
}

// A ring stopping in the middle of a startup SAR window

int scenario_ring_stop_window(Session& session) {
  Report& report = session.report();
  Bench& bench = session.bench();
  const SimOptions& options = session.options();
  const FaultSpec* stop = nullptr;
  for (const auto& fault : options.faults) {
    if (fault.kind == FaultSpec::Kind::kRingStop && fault.has_time && fault.line < kNumPhases) stop = &fault;
  }
  if (stop == nullptr) {
    report.fail("ring stop", "no --inject ring_stop:phase=N@T given");
    return report.finish();
  }
  const int line = stop->line;
  const uint64_t inject = to_ps(stop->time_s);
  const uint64_t end = options.until_given ? to_ps(options.until_s) : 500 * kPsPerUs;
  session.set_check_empty_log(true);
  session.run_until(end, kPollPs / 4);
  session.print_log();

  // Place of the stop: a SAR window of the first attempt, away from its ends
  const WindowGrid grid = find_grid(session);
  const uint64_t enable_edge = session.rail_enable_ps() / kClockPeriodPs;
  const uint64_t first_window = grid.next_start(enable_edge + kHealthEdges);
  const uint64_t inject_edge = inject / kClockPeriodPs;
  const int window = grid.known ? window_of(first_window, inject_edge) : -1;
  const uint64_t into = grid.known && window > 0 ? (inject_edge - first_window) % kWindowPeriodEdges : 0;
  std::vector<std::string> place_misses;
  if (window < 1 || window > kSarWindows) place_misses.push_back("the stop is not in a SAR window of the first attempt");
  if (into < kWindowPeriodEdges / 4 || into > 3 * kWindowPeriodEdges / 4) {
    place_misses.push_back("the stop is not in the middle half of its window");
  }
  if (session.first_bit_set(session.cal_results(), field_lsb_passed() + line, 0) != 0 &&
      session.first_bit_set(session.cal_results(), field_lsb_passed() + line, 0) <= inject) {
    place_misses.push_back("the line had passed before the stop");
  }
  report.check("stop placement", place_misses.empty(),
               format("stop at %.3f us, %s, %llu cycles into the window", ps_to_us(inject), window_name(window).c_str(),
                      static_cast<unsigned long long>(into)),
               place_misses);

  // Cause, three retries and the give-up
  const std::vector<LogEntry> entries = line_log_entries(session, line);
  std::vector<std::string> misses;
  for (size_t index = 0; index < entries.size() && index < kAttemptsToGiveUp; ++index) {
    const LogEntry& entry = entries[index];
    const int repeats = static_cast<int>(index) + 1;
    const int action = repeats == kAttemptsToGiveUp ? kActionCoarseOnly : kActionRetry;
    if (entry.cause != kCauseRingStopped || entry.repeats != repeats || entry.action != action) {
      misses.push_back(format("entry %d: %s, expected cause %d action %d repeats %d", repeats, describe_log_entry(entry).c_str(),
                              kCauseRingStopped, action, repeats));
    }
  }
  if (entries.size() != kAttemptsToGiveUp) {
    misses.push_back(format("%zu entries for line %d, expected %d", entries.size(), line, kAttemptsToGiveUp));
  }
  const uint64_t gave_up = entries.size() >= kAttemptsToGiveUp ? entries[kAttemptsToGiveUp - 1].seen_ps : 0;
  if (gave_up != 0 && gave_up - inject > kStartupFailureBudgetPs) {
    misses.push_back(format("gave up %.1f us after the stop, over 50 us", ps_to_us(gave_up - inject)));
  }
  uint32_t table = 0;
  session.read("CAL_TABLE[" + std::to_string(line) + "]", table);
  const uint32_t cause = session.field_of("CAL_TABLE[0]", "CAUSE", table);
  const uint32_t gave_up_bit = session.field_of("CAL_TABLE[0]", "GAVE_UP", table);
  const uint32_t passed = session.field_of("CAL_TABLE[0]", "PASSED", table);
  if (cause != kCauseRingStopped || gave_up_bit != 1 || passed != 0) {
    misses.push_back(format("CAL_TABLE[%d]: cause %u gave_up %u passed %u, expected 1 1 0", line, cause, gave_up_bit, passed));
  }
  report.check("ring stop cause and give-up", misses.empty(),
               gave_up ? format("gave up %.2f us after the stop, CAL_TABLE cause %u retries %u", ps_to_us(gave_up - inject),
                                cause, session.field_of("CAL_TABLE[0]", "RETRIES", table))
                       : "no give-up seen",
               misses);

  // Coarse-only from the give-up, every other line calibrated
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
  if (session.first_bit_set(session.phase_states(), field_lsb_fine() + line, 0) != 0) {
    mode_misses.push_back("PHASE_STATE.FINE showed the phase in fine mode");
  }
  if (coarse == 0) mode_misses.push_back("the phase did not switch in coarse-only mode after power good");
  uint32_t results = 0;
  session.read("CAL_RESULT", results);
  const uint32_t others = (session.phase_mask() | (dut_tracking_enabled() ? 1u << kReplicaLine : 0u)) & ~(1u << line);
  if ((session.field_of("CAL_RESULT", "PASSED", results) & others) != others) {
    mode_misses.push_back(format("CAL_RESULT.PASSED %03x, every other line expected", session.field_of("CAL_RESULT", "PASSED", results)));
  }
  report.check("coarse-only phase", mode_misses.empty(), format("%d coarse pulses after power good", coarse), mode_misses);

  std::vector<std::string> log_misses = session.cause_log_misses();
  for (const auto& entry : session.log()) {
    if (!(entry.source == kSourceLine && entry.index == line)) log_misses.push_back("other cause: " + describe_log_entry(entry));
  }
  report.check("cause log", log_misses.empty(), format("%zu entries", session.log().size()), log_misses);

  check_power_good(session, kPgoodBudgetPs);
  session.common_checks(pgood);
  return report.finish();
}

// Per-phase overcurrent held on one phase, then its hiccup response

struct SenseRun {
  uint64_t start_ps = 0;
  uint64_t due_ps = 0;
  uint64_t end_ps = 0;
  int sets = 0;
};

// Corrected current of one phase in every accepted set, with the reset values
// of ISNS_CAL (offset 128, gain 1)
class SenseWatch : public PortObserver {
 public:
  explicit SenseWatch(int phase) : phase_(phase) {}

  void on_edge(const PortSample& sample) override {
    if (!sample.rst_n || !sample.isns_valid) return;
    if (!sets_.empty() && sample.cycle < last_cycle_ + kMinSetSpacing) return;
    last_cycle_ = sample.cycle;
    sets_.push_back({sample.time_ps, static_cast<int>(sample.isns_sample[phase_]) - kIsnsZeroCode});
  }
  void on_pwm(const PwmEdge&) override {}

  // Runs of consecutive sets over the limit; due when the run reaches count
  std::vector<SenseRun> runs(uint32_t limit, int count = 0) const {
    std::vector<SenseRun> result;
    SenseRun run;
    for (const auto& [time, current] : sets_) {
      if (current > static_cast<int>(limit)) {
        if (run.sets == 0) run.start_ps = time;
        ++run.sets;
        run.end_ps = time;
        if (run.sets == std::max(count, 1)) run.due_ps = time;
      } else if (run.sets > 0) {
        result.push_back(run);
        run = SenseRun();
      }
    }
    if (run.sets > 0) result.push_back(run);
    return result;
  }

 private:
  static constexpr int kIsnsZeroCode = 128;
  static constexpr uint64_t kMinSetSpacing = 27;
  int phase_;
  uint64_t last_cycle_ = 0;
  std::vector<std::pair<uint64_t, int>> sets_;
};

int scenario_oc_phase(Session& session) {
  Report& report = session.report();
  Bench& bench = session.bench();
  const SimOptions& options = session.options();
  int phase = -1;
  double offset = 0.0;
  for (size_t index = 0; index < options.isns_offset.size(); ++index) {
    if (options.isns_offset[index] > offset) {
      offset = options.isns_offset[index];
      phase = static_cast<int>(index);
    }
  }
  uint32_t config = 0;
  session.read("OC_PHASE_CFG", config);
  const uint32_t limit = session.field_of("OC_PHASE_CFG", "LIMIT", config);
  const uint32_t count = std::max<uint32_t>(session.field_of("OC_PHASE_CFG", "COUNT", config), 1);
  const uint32_t response = session.field_of("OC_PHASE_CFG", "RESPONSE", config);
  if (phase < 0 || offset * 10.0 <= limit || response != 3) {
    report.fail("overcurrent setup", "needs --isns-offset over OC_PHASE_CFG.LIMIT on one phase and RESPONSE 3 (log only)");
    return report.finish();
  }
  report.out() << format("phase %d sensed %.1f A high against a limit of %.1f A, response log only, count %u\n", phase,
                         offset, limit / 10.0, count);
  bench.pulses().set_idle_exempt(1u << phase);
  SenseWatch watch_sense(phase);
  bench.add_observer(&watch_sense);

  // Held through soft-start and regulation, with the rail state watched
  std::vector<Sampled> states;
  auto watch = [&]() {
    uint32_t status = 0;
    session.read("STATUS", status);
    const uint32_t state = session.field_of("STATUS", "RAIL_STATE", status);
    if (states.empty() || states.back().word != state) states.push_back({bench.now_ps(), state});
  };
  const uint64_t switch_ps = to_ps(options.step_at_s);
  while (bench.now_ps() < switch_ps) {
    session.run_until(std::min(switch_ps, bench.now_ps() + kPsPerUs / 4), kPollPs);
    watch();
  }
  const size_t held_entries = session.log().size();

  // Switch the response to hiccup and let it act
  session.modify("OC_PHASE_CFG", {{"RESPONSE", 2}});
  session.modify("CTRL", {{"COMMIT", 1}});
  const uint64_t committed = bench.now_ps();
  report.out() << format("OC_PHASE_CFG.RESPONSE set to hiccup and committed at %.3f us\n", ps_to_us(committed));
  const uint64_t end = options.until_given ? to_ps(options.until_s) : switch_ps + 30 * kPsPerUs;
  while (bench.now_ps() < end) {
    session.run_until(std::min(end, bench.now_ps() + kPsPerUs / 4), kPollPs / 4);
    watch();
  }
  session.print_log();

  uint64_t softstart = 0;
  for (const auto& state : states) {
    if (state.word == kRailSoftstart && softstart == 0) softstart = state.time_ps;
  }

  // Runs of sets over the limit, from the samples the bench sent
  const std::vector<SenseRun> runs = watch_sense.runs(limit, static_cast<int>(count));
  // A stamp covers one microsecond of the counter that starts at reset release
  const uint64_t release_ps = bench.reset_release_edge() * kClockPeriodPs;
  auto in_run = [&](uint32_t stamp_us, uint64_t after_ps) -> const SenseRun* {
    for (const auto& run : runs) {
      if (run.end_ps < after_ps || run.sets < static_cast<int>(count)) continue;
      const uint64_t stamp_ps = release_ps + uint64_t{stamp_us} * kPsPerUs;
      if (stamp_ps + kPsPerUs > run.due_ps && stamp_ps <= run.end_ps + kResponseSlackPs) return &run;
    }
    return nullptr;
  };
  int qualifying = 0;
  for (const auto& run : runs) qualifying += run.sets >= static_cast<int>(count) ? 1 : 0;
  std::array<int, kNumPhases> starts{};
  for (const auto& pulse : bench.pulses().pulses()) ++starts[pulse.phase];
  std::string start_figures;
  for (int index = 0; index < session.enabled_phases(); ++index) start_figures += format(" %d", starts[index]);

  // Held through soft-start and regulation, answered only from SOFTSTART on
  std::vector<std::string> held_misses;
  const uint64_t pgood = bench.rail().pgood_rise_ps();
  if (pgood == 0 || pgood > switch_ps) held_misses.push_back("the rail did not reach power good with the phase over its limit");
  bool before_pgood = false;
  bool after_pgood = false;
  for (size_t index = 0; index < held_entries; ++index) {
    const LogEntry& entry = session.log()[index];
    if (entry.source != kSourceRail || entry.cause != kCausePhaseOvercurrent || entry.index != phase ||
        entry.action != kActionLogged) {
      held_misses.push_back("unexpected entry while held: " + describe_log_entry(entry));
      continue;
    }
    if (softstart == 0 || entry.seen_ps < softstart) {
      held_misses.push_back("answered before the rail entered SOFTSTART: " + describe_log_entry(entry));
    }
    if (in_run(entry.time_us, 0) == nullptr && held_misses.size() < 10) {
      held_misses.push_back(format("entry stamped %u us lies in no run of %u sets over the limit", entry.time_us, count));
    }
    before_pgood = before_pgood || (pgood != 0 && entry.seen_ps < pgood);
    after_pgood = after_pgood || (pgood != 0 && entry.seen_ps > pgood);
  }
  if (!before_pgood || !after_pgood) held_misses.push_back("no entry logged both in soft-start and in regulation");
  for (int other = 0; other < session.enabled_phases(); ++other) {
    if (other != phase && starts[phase] >= starts[other]) {
      held_misses.push_back(format("phase %d started as often as phase %d, so the limit never skipped it", phase, other));
      break;
    }
  }
  report.check("overcurrent held", held_misses.empty(),
               format("%d runs of %u or more sets over the limit, %zu entries logged before the switch, starts per "
                      "phase%s, SOFTSTART seen at %.1f us",
                      qualifying, count, held_entries, start_figures.c_str(), ps_to_us(softstart)),
               held_misses);

  // Hiccup once a run after the commit reaches the count
  std::vector<std::string> response_misses;
  const LogEntry* hiccup = nullptr;
  for (size_t index = held_entries; index < session.log().size(); ++index) {
    const LogEntry& entry = session.log()[index];
    if (entry.source == kSourceRail && entry.cause == kCausePhaseOvercurrent && entry.action == kActionHiccup) {
      hiccup = &entry;
      break;
    }
  }
  const SenseRun* due = nullptr;
  for (const auto& run : runs) {
    if (run.end_ps > committed && run.sets >= static_cast<int>(count)) {
      due = &run;
      break;
    }
  }
  if (hiccup == nullptr) {
    response_misses.push_back("no overcurrent entry with action hiccup after the switch");
  } else {
    if (hiccup->index != phase) response_misses.push_back("hiccup entry names another phase: " + describe_log_entry(*hiccup));
    if (due == nullptr) {
      response_misses.push_back("no run of sets over the limit after the commit, yet a hiccup was taken");
    } else if (in_run(hiccup->time_us, committed) != due) {
      response_misses.push_back(format("hiccup stamped %u us, the first run of %u sets after the commit is due at "
                                       "%.2f us and ends at %.2f us",
                                       hiccup->time_us, count, ps_to_us(std::max(due->due_ps, committed)),
                                       ps_to_us(due->end_ps)));
    }
  }
  uint64_t hiccup_state = 0;
  for (const auto& state : states) {
    if (state.word == kRailHiccupWait && state.time_ps >= committed && hiccup_state == 0) hiccup_state = state.time_ps;
  }
  if (hiccup_state == 0) response_misses.push_back("STATUS.RAIL_STATE never showed HICCUP_WAIT after the switch");
  report.check("overcurrent response", response_misses.empty(),
               hiccup ? format("hiccup entry stamped %u us, first run due at %.2f us, HICCUP_WAIT read %.2f us after "
                               "the commit",
                               hiccup->time_us, due ? ps_to_us(std::max(due->due_ps, committed)) : -1.0,
                               hiccup_state ? ps_to_us(hiccup_state - committed) : -1.0)
                      : "no response",
               response_misses);

  session.common_checks(pgood);
  return report.finish();
}

// Shed phase 7 added back by a load step during its recalibration, once in
// every window of the attempt

// Bring a shed phase back with a load step if it is out, then wait at light
// load for a fresh shed and the start of its recalibration
bool await_recalibration(Session& session, int phase, uint64_t& shed_ps, std::string& miss,
                         uint64_t hold_ps = kHighLoadHoldPs) {
  Bench& bench = session.bench();
  if (!bit(bench.outputs().ps_en, phase)) {
    session.report().out() << format("  %.3f us: load to %.0f A to bring phase %d back\n", ps_to_us(bench.now_ps()),
                                     kHighLoadA, phase);
    bench.plant().move_load(bench.now_ps() * 1e-12, kHighLoadA);
    if (!run_until_true(session, bench.now_ps() + 200 * kPsPerUs, [&]() { return bit(bench.outputs().ps_en, phase); },
                        kPsPerUs / 4)) {
      miss = format("phase %d did not come back at %.0f A", phase, kHighLoadA);
      return false;
    }
    session.run_until(bench.now_ps() + hold_ps, kPollPs);
    session.report().out() << format("  %.3f us: load to %.0f A\n", ps_to_us(bench.now_ps()), kLowLoadA);
    bench.plant().move_load(bench.now_ps() * 1e-12, kLowLoadA);
  }
  if (!run_until_true(session, bench.now_ps() + kShedTimeoutPs, [&]() { return !bit(bench.outputs().ps_en, phase); },
                      kPsPerUs / 4)) {
    miss = format("phase %d was not shed within 400 us", phase);
    return false;
  }
  shed_ps = bench.now_ps();
  session.report().out() << format("  %.3f us: phase %d shed, stage enables %02x, rings %03x\n", ps_to_us(shed_ps),
                                   phase, bench.outputs().ps_en, bench.outputs().ring_en);
  // Step one cycle at a time, because the enable edge places the attempt's windows
  if (!run_until_true(session, bench.now_ps() + 20 * kPsPerUs, [&]() { return bit(bench.outputs().ring_en, phase); },
                      kClockPeriodPs)) {
    miss = "no recalibration started within 20 us of the shed";
    return false;
  }
  return true;
}

// Edge of the trim write to 32 that begins an attempt, or the ring enable edge
// when the trim already stood at 32
uint64_t attempt_start_edge(Session& session, int line, uint64_t shed_ps, uint64_t ring_edge) {
  uint64_t start = ring_edge;
  for (const auto& change : session.bench().pulses().trim_changes()) {
    if (change.line == line && change.to == kTrimMid && change.time_ps + 2 * kPsPerUs > shed_ps &&
        change.edge <= ring_edge) {
      start = change.edge;
    }
  }
  return start;
}

// First trial code other than 32 after a ring enable: the code of window 2,
// written in the gap before it
uint64_t window_two_write(Session& session, int line, uint64_t ring_edge) {
  for (const auto& change : session.bench().pulses().trim_changes()) {
    if (change.line == line && change.edge > ring_edge && change.to != kTrimMid) return change.edge;
  }
  return 0;
}

struct AddBackEvent {
  int window = 0;
  uint64_t shed_ps = 0;
  uint64_t ring_on_ps = 0;
  uint64_t ring_edge = 0;
  uint64_t first_window = 0;
  uint64_t step_ps = 0;
  uint64_t ring_off_ps = 0;
  uint64_t return_ps = 0;
  uint64_t low_ps = 0;
  int trim_before = 0;
  int replica_before = 0;
};

int scenario_shed_addback(Session& session, bool time_health) {
  Report& report = session.report();
  Bench& bench = session.bench();
  const int phase = kShedPhase;
  RingWatch rings;
  bench.add_observer(&rings);
  session.set_check_empty_log(true);
  run_until_true(session, 600 * kPsPerUs, [&]() { return bench.rail().pgood_rise_ps() != 0; }, kPsPerUs);
  const WindowGrid grid = find_grid(session);
  const uint64_t pgood = bench.rail().pgood_rise_ps();
  if (!grid.known || pgood == 0) {
    report.fail("add-back", "no window grid or no power good");
    session.common_checks(pgood);
    return report.finish();
  }

  std::vector<AddBackEvent> events;
  std::vector<std::string> run_misses;
  int skipped = 0;
  int health_clear = 0;
  int health_timed = 0;
  std::vector<std::string> health_misses;

  // Window 1 of an attempt against the first window from edge R+290, from
  // its window-2 trial code, which lands in the gap before window 2
  auto judge_health = [&](uint64_t ring_edge, uint64_t attempt_edge) {
    ++health_timed;
    const uint64_t trial = window_two_write(session, phase, ring_edge);
    const uint64_t latest = trial + kGapEdges - kWindowPeriodEdges;
    const uint64_t earliest = trial + 1 - kWindowPeriodEdges;
    std::string text = format("attempt with the trim write at edge %llu and the ring enable at edge %llu: ",
                              static_cast<unsigned long long>(attempt_edge), static_cast<unsigned long long>(ring_edge));
    if (trial == 0) {
      health_misses.push_back(text + "no trial code for window 2 seen");
    } else if (latest < ring_edge + kFirstWindowEdges) {
      health_misses.push_back(text + format("window 1 began by edge %llu, %lld cycles after the ring enable",
                                            static_cast<unsigned long long>(latest),
                                            static_cast<long long>(latest) - static_cast<long long>(ring_edge)));
    } else if (earliest >= ring_edge + kFirstWindowEdges + kWindowPeriodEdges) {
      health_misses.push_back(text + format("window 1 began at edge %llu or later, so a window from edge R+%llu was "
                                            "passed over",
                                            static_cast<unsigned long long>(earliest),
                                            static_cast<unsigned long long>(kFirstWindowEdges)));
    } else {
      ++health_clear;
    }
  };
  for (int window = 1; window <= kSarWindows + kVerifyWindows; ++window) {
    AddBackEvent event;
    event.window = window;

    std::string miss;
    if (!await_recalibration(session, phase, event.shed_ps, miss)) {
      run_misses.push_back(format("window %d: %s", window, miss.c_str()));
      break;
    }
    event.ring_on_ps = bench.now_ps();
    event.ring_edge = rings.last_rise(phase, bench.edge());
    event.trim_before = last_pulse_trim(session, phase, event.shed_ps);
    event.replica_before = trim_at(session, kReplicaLine, event.shed_ps);
    event.first_window = grid.next_start(event.ring_edge + kFirstWindowEdges);

    // The first window counts from the ring enable, but the design may count
    // from the trim write before it; skip an attempt where the two differ
    const uint64_t attempt_edge = attempt_start_edge(session, phase, event.shed_ps, event.ring_edge);
    if (grid.next_start(attempt_edge + kFirstWindowEdges) != event.first_window && skipped < kMaxSkippedAttempts) {
      ++skipped;
      if (time_health) {
        run_until_true(session, bench.now_ps() + 30 * kPsPerUs,
                       [&]() { return window_two_write(session, phase, event.ring_edge) != 0; }, kPsPerUs / 4);
        judge_health(event.ring_edge, attempt_edge);
      }
      report.out() << format("  %.3f us: attempt skipped, its first window is not certain (trim write at edge %llu, "
                             "ring enable at edge %llu)\n",
                             ps_to_us(bench.now_ps()), static_cast<unsigned long long>(attempt_edge),
                             static_cast<unsigned long long>(event.ring_edge));
      --window;
      continue;
    }

    // Step the load a little way into the chosen window
    const uint64_t step_edge = event.first_window + (window - 1) * kWindowPeriodEdges + kStepIntoWindowEdges;
    session.run_until(step_edge * kClockPeriodPs, kPollPs);
    if (!bit(bench.outputs().ring_en, phase)) {
      run_misses.push_back(format("window %d: the attempt had ended before the step", window));
    }
    event.step_ps = bench.now_ps();
    bench.plant().move_load(event.step_ps * 1e-12, kHighLoadA);
    report.out() << format("  %.3f us: load step to %.0f A for %s of phase %d's recalibration\n",
                           ps_to_us(event.step_ps), kHighLoadA, window_name(window).c_str(), phase);

    // Ring off and the return to rotation
    run_until_true(session, event.step_ps + 150 * kPsPerUs, [&]() {
      if (event.ring_off_ps == 0 && !bit(bench.outputs().ring_en, phase)) event.ring_off_ps = bench.now_ps();
      return bit(bench.outputs().ps_en, phase);
    });
    if (bit(bench.outputs().ps_en, phase)) event.return_ps = bench.now_ps();
    session.run_until(bench.now_ps() + kHighLoadHoldPs, kPollPs);
    bench.plant().move_load(bench.now_ps() * 1e-12, kLowLoadA);
    event.low_ps = bench.now_ps();
    events.push_back(event);
  }
  session.run_until(bench.now_ps() + 10 * kPsPerUs, kPollPs);
  session.print_log();
  report.check("add-back events", run_misses.empty(),
               format("%zu of %d events run, %d attempts skipped for an uncertain first window", events.size(),
                      kSarWindows + kVerifyWindows, skipped),
               run_misses);

  // Each event against the return rules for a phase that last passed
  std::vector<std::string> place_misses;
  std::vector<std::string> return_misses;
  report.out() << "window            step_us  ring_off_us  return_us  trim before  expected  first pulse\n";
  for (const auto& event : events) {
    const uint64_t add_edge = (event.ring_off_ps ? std::min(event.ring_off_ps, event.return_ps ? event.return_ps : UINT64_MAX)
                                                 : event.return_ps) / kClockPeriodPs;
    const int hit = window_of(event.first_window, event.step_ps / kClockPeriodPs);
    const int add_window = window_of(event.first_window, add_edge);
    if (hit != event.window || add_window != event.window) {
      place_misses.push_back(format("aimed at %s: load step in %s, ring off or return in %s",
                                    window_name(event.window).c_str(), window_name(hit).c_str(),
                                    window_name(add_window).c_str()));
    }

    // The attempt's own trial code for window 2 must land in the gap the grid predicts
    if (event.window >= 2) {
      const uint64_t predicted = event.first_window + kWindowPeriodEdges - kGapEdges;
      uint64_t seen = 0;
      for (const auto& change : bench.pulses().trim_changes()) {
        if (change.line == phase && change.time_ps > event.ring_on_ps && change.to != kTrimMid) {
          seen = change.edge;
          break;
        }
      }
      if (seen == 0 || seen + kGapEdges + 8 < predicted || seen > predicted + kGapEdges + 8) {
        place_misses.push_back(format("%s: the trial code for window 2 was written at edge %llu, the grid predicts "
                                      "edge %llu (ring on seen at edge %llu)", window_name(event.window).c_str(),
                                      static_cast<unsigned long long>(seen), static_cast<unsigned long long>(predicted),
                                      static_cast<unsigned long long>(event.ring_on_ps / kClockPeriodPs)));
      }
    }
    const int expected = event.trim_before + trim_at(session, kReplicaLine, event.return_ps) - event.replica_before;
    const PulseRecord* pulse = event.return_ps ? first_pulse(session, phase, event.return_ps) : nullptr;
    report.out() << format("%-17s %8.3f  %11.3f  %9.3f  %11d  %8d  %s\n", window_name(event.window).c_str(),
                           ps_to_us(event.step_ps), ps_to_us(event.ring_off_ps), ps_to_us(event.return_ps),
                           event.trim_before, expected,
                           pulse ? format("%s trim %d", pulse->launched ? "fine" : "coarse", pulse->trim).c_str() : "none");
    const std::string where = window_name(event.window);
    if (event.return_ps == 0) {
      return_misses.push_back(where + ": the phase never came back");
      continue;
    }
    if (event.return_ps - event.step_ps > kReturnBudgetPs) {
      return_misses.push_back(format("%s: back %.1f us after the step (bench limit %.0f us)", where.c_str(),
                                     ps_to_us(event.return_ps - event.step_ps), ps_to_us(kReturnBudgetPs)));
    }
    if (event.ring_off_ps == 0 || event.ring_off_ps > event.return_ps) {
      return_misses.push_back(where + ": stage enabled before the ring stopped");
    }
    if (pulse == nullptr || !pulse->launched || pulse->trim != expected) {
      return_misses.push_back(format("%s: first pulse %s with trim %d, expected fine mode with trim %d", where.c_str(),
                                     pulse ? (pulse->launched ? "fine" : "coarse") : "missing", pulse ? pulse->trim : -1,
                                     expected));
    }
  }
  if (time_health) {
    for (const auto& event : events) {
      if (event.window >= 2) judge_health(event.ring_edge, attempt_start_edge(session, phase, event.shed_ps, event.ring_edge));
    }
    std::vector<std::string> misses = health_misses;
    if (health_timed == 0) misses.push_back("no attempt reached its window-2 trial code");
    report.check("health check before window 1", misses.empty(),
                 format("%d attempts timed from the ring enable edge, %d of them where the trim write would give another "
                        "first window, %d began window 1 at the first window from edge R+%llu",
                        health_timed, skipped, health_clear, static_cast<unsigned long long>(kFirstWindowEdges)),
                 misses);
  }
  report.check("add-back placement", place_misses.empty() && !events.empty(),
               format("%zu events, each in the window it was aimed at", events.size()), place_misses);
  report.check("add-back return", return_misses.empty(),
               "attempt aborted, ring off before the stage enable, back in fine mode on its last good trim", return_misses);

  // No cause for the aborted attempts, and on-time while back
  std::vector<std::string> log_misses = session.cause_log_misses();
  for (const auto& entry : session.log()) log_misses.push_back("cause logged: " + describe_log_entry(entry));
  report.check("no cause", log_misses.empty(), format("%zu log entries", session.log().size()), log_misses);
  for (const auto& event : events) {
    if (event.return_ps == 0) continue;
    on_time_check(session, "on-time after " + window_name(event.window), phase, event.return_ps, event.low_ps);
  }
  session.common_checks(pgood);
  return report.finish();
}

// A recalibration that fails once, with the phase added back during the retry

int scenario_retry_addback(Session& session) {
  Report& report = session.report();
  Bench& bench = session.bench();
  const int phase = kShedPhase;
  RingWatch rings;
  bench.add_observer(&rings);
  session.set_check_empty_log(true);
  run_until_true(session, 600 * kPsPerUs, [&]() { return bench.rail().pgood_rise_ps() != 0; }, kPsPerUs);
  const WindowGrid grid = find_grid(session);
  const uint64_t pgood = bench.rail().pgood_rise_ps();
  std::vector<std::string> run_misses;
  uint64_t ring_on = 0;
  uint64_t first_window = 0;
  uint64_t glitch_ps = 0;
  uint64_t failure_ps = 0;
  uint64_t step_ps = 0;
  uint64_t return_ps = 0;
  uint64_t attempt_end_ps = 0;
  bool ring_at_return = false;
  size_t log_before = 0;
  if (!grid.known || pgood == 0) run_misses.push_back("no window grid or no power good");

  // Shed and recalibration start
  uint64_t shed_ps = 0;
  std::string miss;
  if (run_misses.empty() && !await_recalibration(session, phase, shed_ps, miss)) run_misses.push_back(miss);

  // Glitch burst inside the second verify window, so the two counts of k differ
  if (run_misses.empty()) {
    ring_on = bench.now_ps();
    log_before = session.log().size();
    first_window = grid.next_start(rings.last_rise(phase, bench.edge()) + kFirstWindowEdges);
    glitch_ps = (first_window + (kSarWindows + 1) * kWindowPeriodEdges + 100) * kClockPeriodPs;
    FaultSpec glitch;
    glitch.kind = FaultSpec::Kind::kMeasGlitch;
    glitch.line = phase;
    glitch.has_time = true;
    glitch.time_s = glitch_ps * 1e-12;
    glitch.text = format("meas_glitch:phase=%d@%.3fus", phase, ps_to_us(glitch_ps));
    bench.inject(glitch);
    report.out() << "inject " << glitch.text << " (second verify window)\n";
    if (!run_until_true(session, glitch_ps + 40 * kPsPerUs, [&]() { return session.log().size() > log_before; },
                        kPsPerUs / 4)) {
      run_misses.push_back("the recalibration did not fail after the glitch burst");
    } else {
      failure_ps = session.log()[log_before].seen_ps;
    }
  }

  // Add back during the retry
  if (run_misses.empty()) {
    session.run_until(bench.now_ps() + 20 * kPsPerUs, kPollPs);
    if (!bit(bench.outputs().ring_en, phase)) run_misses.push_back("the retry was not running 20 us after the failure");
    step_ps = bench.now_ps();
    bench.plant().move_load(step_ps * 1e-12, kHighLoadA);
    report.out() << format("  %.3f us: load step to %.0f A during the retry\n", ps_to_us(step_ps), kHighLoadA);
    if (run_until_true(session, step_ps + 150 * kPsPerUs, [&]() { return bit(bench.outputs().ps_en, phase); })) {
      return_ps = bench.now_ps();
      ring_at_return = bit(bench.outputs().ring_en, phase);
    }
    run_until_true(session, bench.now_ps() + 150 * kPsPerUs, [&]() { return !bit(bench.outputs().ring_en, phase); });
    if (!bit(bench.outputs().ring_en, phase)) attempt_end_ps = bench.now_ps();
    session.run_until(bench.now_ps() + 60 * kPsPerUs, kPollPs);
  }
  session.print_log();
  report.check("retry setup", run_misses.empty(),
               format("recalibration from %.1f us, glitch at %.1f us, failure read at %.1f us, step at %.1f us",
                      ps_to_us(ring_on), ps_to_us(glitch_ps), ps_to_us(failure_ps), ps_to_us(step_ps)),
               run_misses);

  // One failed attempt, then a retry that passes
  std::vector<std::string> log_misses = session.cause_log_misses();
  const std::vector<LogEntry> entries = line_log_entries(session, phase);
  if (entries.size() != 1 || entries[0].action != kActionRetry || entries[0].repeats != 1) {
    log_misses.push_back(format("%zu entries for line %d, expected one retry with repeats 1", entries.size(), phase));
  }
  for (const auto& entry : session.log()) {
    if (!(entry.source == kSourceLine && entry.index == phase)) log_misses.push_back("other cause: " + describe_log_entry(entry));
  }
  uint32_t table = 0;
  session.read("CAL_TABLE[" + std::to_string(phase) + "]", table);
  if (session.field_of("CAL_TABLE[0]", "PASSED", table) != 1) log_misses.push_back("CAL_TABLE.PASSED is 0 at the end");
  report.check("retry passes", log_misses.empty(),
               entries.empty() ? "no entry" : "failure: " + describe_log_entry(entries[0]), log_misses);

  // Coarse-only at once while the attempt runs, fine mode after its pass
  std::vector<std::string> return_misses;
  int coarse = 0;
  int fine_during = 0;
  if (return_ps == 0) {
    return_misses.push_back("the phase never came back");
  } else {
    if (return_ps - step_ps > kCoarseReturnBudgetPs) {
      return_misses.push_back(format("back %.1f us after the step (bench limit %.0f us)", ps_to_us(return_ps - step_ps),
                                     ps_to_us(kCoarseReturnBudgetPs)));
    }
    if (!ring_at_return) return_misses.push_back("the attempt had ended before the phase came back");
    for (const auto& pulse : bench.pulses().pulses()) {
      if (pulse.phase != phase || pulse.rise_ps < return_ps || (attempt_end_ps && pulse.rise_ps >= attempt_end_ps)) continue;
      if (pulse.launched) {
        ++fine_during;
      } else {
        ++coarse;
      }
    }
    if (coarse == 0) return_misses.push_back("no coarse-only pulse while the attempt ran");
    if (fine_during > 0) return_misses.push_back(format("%d fine pulses while the attempt ran", fine_during));
    if (attempt_end_ps == 0) return_misses.push_back("the attempt never ended");
  }
  report.check("coarse-only return", return_misses.empty(),
               format("back %.2f us after the step, %d coarse pulses while the attempt ran until %.1f us",
                      return_ps ? ps_to_us(return_ps - step_ps) : -1.0, coarse, ps_to_us(attempt_end_ps)),
               return_misses);
  if (attempt_end_ps != 0) {
    const PulseRecord* fine = nullptr;
    for (const auto& pulse : bench.pulses().pulses()) {
      if (pulse.phase == phase && pulse.rise_ps >= attempt_end_ps && pulse.launched) {
        fine = &pulse;
        break;
      }
    }
    if (fine == nullptr) {
      report.fail("fine mode after the pass", "no fine pulse after the attempt ended");
    } else {
      on_time_check(session, "fine mode after the pass", phase, fine->rise_ps, bench.now_ps());
    }
  }
  session.common_checks(pgood);
  return report.finish();
}

// A shed phase recalibrated and held out while the replica tracks a drift

int scenario_shed_drift(Session& session) {
  Report& report = session.report();
  Bench& bench = session.bench();
  const SimOptions& options = session.options();
  const int phase = kShedPhase;
  const uint64_t end = options.until_given ? to_ps(options.until_s) : 900 * kPsPerUs;
  const uint64_t back_ps = to_ps(options.step_at_s);
  session.set_check_empty_log(true);

  // Watch the stage enable and the ring of the shed phase
  std::vector<std::pair<uint64_t, uint32_t>> enables;
  std::vector<std::pair<uint64_t, bool>> rings;
  bool moved = false;
  while (bench.now_ps() < end) {
    session.run_until(std::min(end, bench.now_ps() + kFineStepPs * 2), kPollPs);
    const uint32_t enable = bench.outputs().ps_en;
    const bool ring = bit(bench.outputs().ring_en, phase);
    if (enables.empty() || enables.back().second != enable) enables.push_back({bench.now_ps(), enable});
    if (rings.empty() || rings.back().second != ring) rings.push_back({bench.now_ps(), ring});
    if (!moved && bench.now_ps() >= back_ps) {
      bench.plant().move_load(bench.now_ps() * 1e-12, kHighLoadA);
      report.out() << format("  %.3f us: load step to %.0f A\n", ps_to_us(bench.now_ps()), kHighLoadA);
      moved = true;
    }
  }
  session.print_log();
  const uint64_t pgood = bench.rail().pgood_rise_ps();
  std::string steps;
  for (const auto& change : bench.pulses().trim_changes()) {
    if (change.line == kReplicaLine) steps += format(" %.1f (%d)", ps_to_us(change.time_ps), change.to);
  }
  report.out() << "replica steps at" << steps << " us\n";

  // Shed, recalibration and return of phase 7
  uint64_t shed = 0;
  uint64_t back = 0;
  for (const auto& [time, enable] : enables) {
    if (pgood != 0 && time > pgood && shed == 0 && !bit(enable, phase)) shed = time;
    if (shed != 0 && back == 0 && bit(enable, phase)) back = time;
  }
  // The recalibration runs from the first ring enable after the shed to the
  // last ring stop before the return, retries included
  uint64_t ring_on = 0;
  uint64_t ring_off = 0;
  for (const auto& [time, ring] : rings) {
    if (shed != 0 && time >= shed && ring && ring_on == 0) ring_on = time;
    if (ring_on != 0 && time > ring_on && !ring && (back == 0 || time <= back)) ring_off = time;
  }
  std::vector<std::string> misses;
  if (shed == 0) misses.push_back("phase 7 was never shed after power good");
  if (ring_on == 0 || ring_off == 0) misses.push_back("no complete recalibration after the shed");
  if (back == 0) misses.push_back("phase 7 never came back");
  if (back != 0 && ring_off != 0 && back < ring_off) misses.push_back("phase 7 came back before its recalibration ended");
  const int replica_steps = ring_on && ring_off ? trim_steps(session, kReplicaLine, ring_on, ring_off) : 0;
  const int held_steps = ring_off && back ? trim_steps(session, kReplicaLine, ring_off, back) : 0;
  if (replica_steps == 0) misses.push_back("no replica step while phase 7 recalibrated");
  report.check("shed during tracking", misses.empty(),
               format("shed %.1f us, recalibration %.1f..%.1f us with %d replica steps, back %.1f us after %d more",
                      ps_to_us(shed), ps_to_us(ring_on), ps_to_us(ring_off), replica_steps, ps_to_us(back), held_steps),
               misses);
  if (!misses.empty()) {
    session.common_checks(pgood);
    return report.finish();
  }

  // Recalibrated code against the line model, and the deltas while shed
  std::vector<std::string> trim_misses;
  const int code = trim_at(session, phase, ring_off + kClockPeriodPs * 8);
  const double temp_off = bench.temperature_at(ring_off);
  const int ideal = bench.line(phase).ideal_trim(temp_off);
  if (std::abs(code - ideal) > 1) {
    trim_misses.push_back(format("recalibrated code %d, the model's ideal at %.1f C is %d", code, temp_off, ideal));
  }
  const int replica_moved = trim_at(session, kReplicaLine, back) - trim_at(session, kReplicaLine, ring_off);
  const int phase_moved = trim_at(session, phase, back) - code;
  if (std::abs(phase_moved - replica_moved) > 1) {
    trim_misses.push_back(format("phase 7 moved %+d while shed, the replica %+d", phase_moved, replica_moved));
  }
  const PulseRecord* first = first_pulse(session, phase, back);
  if (first == nullptr || !first->launched) trim_misses.push_back("phase 7 did not return in fine mode");
  report.check("shed trim", trim_misses.empty(),
               format("code %d after the recalibration (ideal %d at %.1f C), %+d while shed against the replica's %+d",
                      code, ideal, temp_off, phase_moved, replica_moved),
               trim_misses);
  on_time_check(session, "on-time after the return", phase, back, end);

  // The phases that stayed in rotation follow the replica
  std::vector<std::string> follow;
  const int replica_total = trim_at(session, kReplicaLine, end) - trim_at(session, kReplicaLine, pgood);
  for (int line = 0; line < kNumPhases; ++line) {
    if (line == phase || !bit(session.phase_mask(), line)) continue;
    const int line_moved = trim_at(session, line, end) - trim_at(session, line, pgood);
    if (std::abs(line_moved - replica_total) > 1) {
      follow.push_back(format("phase %d moved %+d, replica %+d", line, line_moved, replica_total));
    }
  }
  report.check("trim tracking", follow.empty(), format("replica moved %+d from power good", replica_total), follow);
  check_all_on_time(session, "on-time over time", pgood, end, 1u << phase);

  // A drifting line can fail a bracket, but its retry must pass
  std::vector<std::string> log_misses = session.cause_log_misses();
  for (const auto& entry : session.log()) {
    if (entry.source != kSourceLine) log_misses.push_back("cause logged: " + describe_log_entry(entry));
  }
  report.check("cause log", log_misses.empty(), format("%zu log entries", session.log().size()), log_misses);
  retry_pass_check(session, end);
  session.common_checks(pgood);
  return report.finish();
}

}  // namespace

// Every cause of a run with no fault must be followed by a pass on its retry
void retry_pass_check(Session& session, uint64_t end_ps) {
  Report& report = session.report();
  Bench& bench = session.bench();
  if (!session.options().faults.empty()) return;
  std::vector<std::string> misses;
  std::vector<std::string> notes;
  const double temp_end = bench.temperature_c();
  for (size_t index = 0; index < session.log().size(); ++index) {
    const LogEntry& entry = session.log()[index];
    if (entry.source != kSourceLine || entry.cause == kCauseTrimLimit) continue;
    const int line = entry.index;
    std::string detail = describe_log_entry(entry);
    if (entry.has_line_words) {
      const uint32_t code = session.field_of("CAL_TABLE[0]", "CODE", entry.table_word);
      const uint32_t count_k = session.field_of("CAL_COUNT[0]", "COUNT_K", entry.count_word);
      const uint32_t count_k1 = session.field_of("CAL_COUNT[0]", "COUNT_K1", entry.count_word);
      const double temp = bench.temperature_at(entry.seen_ps);
      const DelayLine& model = bench.line(std::min(line, kNumLines - 1));
      detail += format("; CAL_TABLE code %u cause %u, CAL_COUNT %u/%u; line model at %.1f C: count(%u) %.1f, "
                       "count(%u) %.1f, ideal code %d",
                       code, session.field_of("CAL_TABLE[0]", "CAUSE", entry.table_word), count_k, count_k1, temp, code,
                       model.ring_count(static_cast<int>(code), temp), code + 1,
                       model.ring_count(static_cast<int>(std::min<uint32_t>(code + 1, kTrimCodes - 1)), temp),
                       model.ideal_trim(temp));
    }
    notes.push_back(detail);
    if (entry.action != kActionRetry) {
      misses.push_back("no fault injected, yet line gave up: " + detail);
      continue;
    }

    // The retry's own failure would be the next entry of the line
    for (size_t later = index + 1; later < session.log().size(); ++later) {
      const LogEntry& next = session.log()[later];
      if (next.source == kSourceLine && next.index == line) {
        if (next.repeats == entry.repeats + 1) misses.push_back("retry failed too: " + describe_log_entry(next));
        break;
      }
    }
    const uint64_t passed = session.first_bit_set(session.cal_results(), field_lsb_passed() + line, entry.seen_ps);
    if (passed == 0) misses.push_back(format("line %d shows no pass after its retry: %s", line, detail.c_str()));
    uint32_t table = 0;
    session.read("CAL_TABLE[" + std::to_string(line) + "]", table);
    if (session.field_of("CAL_TABLE[0]", "PASSED", table) != 1 || session.field_of("CAL_TABLE[0]", "GAVE_UP", table) != 0) {
      misses.push_back(format("CAL_TABLE[%d] reads %08x at the end, not passed", line, table));
    }
  }
  for (const auto& note : notes) report.out() << "  cause without a fault: " << note << "\n";
  report.check("retries pass", misses.empty(),
               format("%zu line causes with no fault injected, each followed by a passing retry (until %.1f us, %.1f C)",
                      notes.size(), ps_to_us(end_ps), temp_end),
               misses);
}

// A run that moves VID_TARGET must see a replica step while the reference slews
void ramp_tracking_check(Session& session) {
  bool moves_vid = false;
  for (const auto& timed : session.options().timed_settings) moves_vid = moves_vid || timed.setting.reg == "VID_TARGET";
  if (!moves_vid) return;
  const auto& points = session.bench().rail().points();
  auto vref_at = [&](uint64_t time_ps) {
    auto it = std::lower_bound(points.begin(), points.end(), time_ps,
                               [](const RailPoint& point, uint64_t time) { return point.time_ps < time; });
    return it == points.end() ? -1.0f : it->vref;
  };
  int during = 0;
  int total = 0;
  std::string times;
  for (const auto& change : session.bench().pulses().trim_changes()) {
    if (change.line != kReplicaLine || change.time_ps < session.bench().rail().pgood_rise_ps()) continue;
    ++total;
    if (change.time_ps > kPsPerUs && vref_at(change.time_ps - kPsPerUs) != vref_at(change.time_ps + kPsPerUs)) {
      ++during;
      times += format("%s%.1f", times.empty() ? "" : ", ", ps_to_us(change.time_ps));
    }
  }
  session.report().check("replica step during a VID ramp", during > 0,
                         format("%d of %d replica steps while the reference slewed%s%s us", during, total,
                                times.empty() ? "" : ", at ", times.c_str()));
}

int run_corner(const SimOptions& options) {
  Report report(std::cout);
  if (options.arguments.empty()) {
    report.fail("scenario", "no scenario given (boundary, ring_stop_window, oc_phase, shed_addback, retry_addback, "
                            "shed_drift, shed_addback_health)");
    return report.finish();
  }
  const std::string scenario = options.arguments[0];
  Session session(options, report);
  using Runner = int (*)(Session&);
  Runner runner = nullptr;
  if (scenario == "boundary") runner = scenario_boundary;
  if (scenario == "ring_stop_window") runner = scenario_ring_stop_window;
  if (scenario == "oc_phase") runner = scenario_oc_phase;
  if (scenario == "shed_addback") runner = [](Session& run) { return scenario_shed_addback(run, false); };
  if (scenario == "shed_addback_health") runner = [](Session& run) { return scenario_shed_addback(run, true); };
  if (scenario == "retry_addback") runner = scenario_retry_addback;
  if (scenario == "shed_drift") runner = scenario_shed_drift;
  if (runner == nullptr) {
    report.fail("scenario", "unknown scenario '" + scenario + "'");
    return report.finish();
  }
  if (!begin_scenario(session, "corner", scenario, true)) return report.finish();
  return runner(session);
}

}  // namespace mrt::sim
