// On-time testbench expectations

#include "ontime_checker.h"

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>

#include "ontime_ton_exact.h"

namespace mrt::tb {

namespace {

constexpr double kWidthTolerancePs = 1.0;
constexpr double kHalfFinePs = kFineLsbPicoseconds / 2.0;
constexpr uint64_t kLineMarginPs = 100;
constexpr uint64_t kVinAvgLagCycles = 2;

bool bit(uint32_t word, int index) { return ((word >> index) & 1u) != 0; }

std::string format(const char* pattern, ...) {
  char buffer[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(buffer, sizeof(buffer), pattern, args);
  va_end(args);
  return buffer;
}

}  // namespace

void OntimeChecker::finish() {
  if (starts_refused_ > 0) {
    checks_.stage_cut.note(std::to_string(starts_refused_) + " starts refused by the stage disable");
  }
  if (settling_values_ > 0) {
    checks_.base_ton_window.note(std::to_string(settling_values_) +
                                 " cycles after reset showed a BASE_TON between 0 and the MIN_ON floor before the "
                                 "first result; accepted as the reset value");
  }
}

Check* Checks::find(const std::string& name) {
  for (Check* check : all()) {
    if (check->name() == name) return check;
  }
  return nullptr;
}

OntimeChecker::OntimeChecker(OntimeBench& bench) : bench_(bench) {}

std::vector<PulseSummary> OntimeChecker::take_closed() {
  std::vector<PulseSummary> result;
  result.swap(closed_);
  return result;
}

bool OntimeChecker::phase_free(int phase) const {
  if (in_reset_ || open_[phase].has_value()) return false;

  // A start driven in this cycle opens its pulse only at the next edge
  if (bench_.has_cycle(bench_.edge()) && bit(bench_.inputs_at(bench_.edge()).start, phase)) return false;
  return bench_.edge() + 2 >= earliest_next_[phase];
}

bool OntimeChecker::all_idle() const {
  return std::none_of(open_.begin(), open_.end(), [](const auto& pulse) { return pulse.has_value(); });
}

void OntimeChecker::after_cycle() {
  const uint64_t cycle = bench_.edge();
  const Inputs& in = bench_.inputs_at(cycle);
  const uint64_t cycle_ps = cycle * kPeriodPs;
  const uint64_t reset_ps = bench_.reset_assert_ps();
  const bool reset_mid = reset_ps != last_reset_ps_ && reset_ps > cycle_ps - kPeriodPs && reset_ps <= cycle_ps;

  // Reset asserted or held
  if (reset_mid || !in.rst_n) {
    take_edges(cycle);
    in_reset_ = true;
    handle_reset(cycle);
    track_inputs(cycle);
    return;
  }

  // First cycle after release still shows reset values
  if (in_reset_) {
    in_reset_ = false;
    release_cycle_ = cycle;
    handle_reset(cycle);
    track_inputs(cycle);
    take_edges(cycle);
    return;
  }

  track_inputs(cycle);
  open_pulses(cycle);
  take_edges(cycle);
  std::string noisy;
  for (int phase = 0; phase < kPhases; ++phase) {
    if (open_[phase].has_value()) {
      step_pulse(phase, cycle);
      continue;
    }
    const Outputs& out = bench_.outputs_at(cycle);
    const bool busy_bits = bit(out.on | out.launch | out.busy | out.done | out.bad_missing | out.bad_early | out.pwm,
                               phase);
    const bool tap_wrong = tap_known_[phase] && out.tap[phase] != static_cast<uint32_t>(held_tap_[phase]);
    if ((busy_bits || tap_wrong) && noisy.empty()) {
      noisy = (format("cycle %llu phase %d idle but on=%d launch=%d busy=%d done=%d bad=%d/%d "
                                     "pwm=%d tap=%u (held %d)",
                                     (unsigned long long)cycle, phase, bit(out.on, phase), bit(out.launch, phase),
                                     bit(out.busy, phase), bit(out.done, phase), bit(out.bad_missing, phase),
                                     bit(out.bad_early, phase), bit(out.pwm, phase), out.tap[phase],
                                     held_tap_[phase]));
    }
  }
  checks_.idle_quiet.score(noisy.empty(), noisy);
  check_base_ton(cycle);
  check_vin_avg(cycle);
  check_eop_level(cycle);
}

void OntimeChecker::handle_reset(uint64_t cycle) {
  const uint64_t reset_ps = bench_.reset_assert_ps();

  // A pulse in flight must drop at the reset itself
  if (reset_ps != last_reset_ps_) {
    for (int phase = 0; phase < kPhases; ++phase) {
      if (!open_[phase].has_value()) continue;
      const Pulse& pulse = *open_[phase];
      if (!pulse.rose) continue;
      const bool was_high = !pulse.fell || pulse.fall_ps >= reset_ps;
      if (!was_high) continue;
      checks_.reset_cut.score(pulse.fell && pulse.fall_ps == reset_ps,
                              format("phase %d pwm fell at %llu ps, reset asserted at %llu ps", phase,
                                     (unsigned long long)pulse.fall_ps, (unsigned long long)reset_ps));
    }
    last_reset_ps_ = reset_ps;
  }
  for (auto& pulse : open_) pulse.reset();

  // Outputs at their reset values
  const Outputs& out = bench_.outputs_at(cycle);
  bool taps_zero = true;
  for (uint32_t tap : out.tap) taps_zero = taps_zero && tap == 0;
  const bool good = out.pwm == 0 && out.launch == 0 && taps_zero && out.on == 0 && out.busy == 0 && out.done == 0 &&
                    out.bad_missing == 0 && out.bad_early == 0 && out.base_ton == 0 && out.vin_avg == kVinAvgReset &&
                    out.eop_level == 0;
  checks_.reset_values.score(good, format("cycle %llu in reset: pwm=%02x launch=%02x on=%02x busy=%02x done=%02x "
                                          "bad=%02x/%02x base_ton=%u vin_avg=%u eop_level=%02x",
                                          (unsigned long long)cycle, out.pwm, out.launch, out.on, out.busy, out.done,
                                          out.bad_missing, out.bad_early, out.base_ton, out.vin_avg, out.eop_level));
  earliest_next_.fill(0);
  held_tap_.fill(0);
  tap_known_.fill(true);
}

void OntimeChecker::track_inputs(uint64_t cycle) {
  const Inputs& in = bench_.inputs_at(cycle);
  ref_history_.record(cycle, in.ref_code);
  tsw_history_.record(cycle, in.tsw);
  min_on_history_.record(cycle, in.min_on);

  // Blocks of four samples, each registered at the edge after its cycle
  if (in_reset_ || cycle == release_cycle_) {
    vin_sum_ = 0;
    vin_count_ = 0;
    vin_avg_expected_.record(cycle, kVinAvgReset);
    return;
  }
  if (!bench_.has_cycle(cycle - 1)) return;
  const Inputs& before = bench_.inputs_at(cycle - 1);
  if (!before.vin_valid) return;
  vin_sum_ += before.vin_sample;
  if (++vin_count_ == 4) {
    vin_avg_expected_.record(cycle, vin_sum_ >> 2);
    vin_sum_ = 0;
    vin_count_ = 0;
  }
}

void OntimeChecker::open_pulses(uint64_t cycle) {
  const Inputs& before = bench_.inputs_at(cycle - 1);
  if (before.start == 0) return;
  for (int phase = 0; phase < kPhases; ++phase) {
    if (!bit(before.start, phase)) continue;
    if (open_[phase].has_value()) {
      checks_.stimulus.miss(format("cycle %llu start on phase %d while its pulse is open", (unsigned long long)cycle,
                                   phase));
      continue;
    }
    Pulse pulse;
    pulse.start = cycle;
    pulse.fine = bit(before.fine_mode, phase);
    pulse.base = static_cast<int>(bench_.outputs_at(cycle - 1).base_ton);
    pulse.offset = static_cast<int>(before.ins_offset[phase]);
    pulse.line = bench_.line(phase);

    // Balance of the start cycle, or the one before it
    std::vector<int> balances = {before.correction[phase]};
    if (bench_.has_cycle(cycle - 2)) balances.push_back(bench_.inputs_at(cycle - 2).correction[phase]);
    for (int balance : balances) {
      Option option;
      option.balance = balance;
      option.on_time = phase_on_time(pulse.base, balance, pulse.offset, before.min_on, pulse.fine);
      pulse.options.push_back(option);
    }
    if (!before.stages_enable) {
      refuse_start(phase, pulse, cycle);
    } else if (!pulse.fine) {
      tap_known_[phase] = false;
    }
    open_[phase] = pulse;
  }
}

void OntimeChecker::refuse_start(int phase, Pulse& pulse, uint64_t cycle) {
  // Open it as a pulse cut in its start cycle, which never rises
  pulse.cut = true;
  pulse.refused = true;
  pulse.cut_edge = cycle;
  ++starts_refused_;
  if (!pulse.fine) return;

  // Check the tap, which a refused fine-mode start still sets
  const uint32_t seen = bench_.outputs_at(cycle).tap[phase];
  std::string expected;
  bool good = false;
  for (const auto& option : pulse.options) {
    good = good || seen == static_cast<uint32_t>(option.on_time.tap);
    expected += format(" %d", option.on_time.tap);
  }
  checks_.pulse_tap.score(good, format("phase %d start refused in cycle %llu: tap %u, expected one of%s", phase,
                                       (unsigned long long)(cycle - 1), seen, expected.c_str()));
  held_tap_[phase] = good ? static_cast<int>(seen) : pulse.options.front().on_time.tap;
  tap_known_[phase] = true;
}

void OntimeChecker::take_edges(uint64_t cycle) {
  for (const auto& edge : bench_.take_pwm_edges()) {
    auto& slot = open_[edge.phase];
    if (edge.rising) {
      const bool good = slot.has_value() && !slot->refused && slot->start == cycle && !slot->rose &&
                        edge.time_ps == cycle * kPeriodPs;
      if (good) {
        slot->rose = true;
      } else {
        checks_.pwm_edges.miss(format("phase %d unexpected pwm rise at %llu ps", edge.phase,
                                      (unsigned long long)edge.time_ps));
      }
      continue;
    }
    if (slot.has_value() && slot->rose && !slot->fell) {
      slot->fell = true;
      slot->fall_ps = edge.time_ps;
    } else {
      checks_.pwm_edges.miss(format("phase %d unexpected pwm fall at %llu ps", edge.phase,
                                    (unsigned long long)edge.time_ps));
    }
  }
}

void OntimeChecker::resolve(int phase, Pulse& pulse, int count, uint64_t cycle) {
  // Prefer the option that also gives the tap seen at the start
  const auto tap_seen = static_cast<int>(pulse.tap_at_start);
  auto match = std::find_if(pulse.options.begin(), pulse.options.end(), [&](const Option& option) {
    return option.on_time.count == count && (!pulse.fine || option.on_time.tap == tap_seen);
  });
  if (match == pulse.options.end()) {
    match = std::find_if(pulse.options.begin(), pulse.options.end(),
                         [count](const Option& option) { return option.on_time.count == count; });
  }
  std::string expected;
  for (const auto& option : pulse.options) expected += format(" %d(T=%d,B=%d)", option.on_time.count,
                                                              option.on_time.fine_lsb, option.balance);
  checks_.pulse_count.score(match != pulse.options.end(),
                            format("phase %d start %llu %s: C=%d seen, expected%s (BASE_TON %d, offset %d)", phase,
                                   (unsigned long long)pulse.start, pulse.fine ? "fine" : "coarse", count,
                                   expected.c_str(), pulse.base, pulse.offset));
  pulse.chosen = match != pulse.options.end() ? *match : pulse.options.front();
  pulse.chosen.on_time.count = count;
  pulse.resolved = true;

  if (pulse.fine) {
    checks_.pulse_tap.score(pulse.tap_at_start == static_cast<uint32_t>(pulse.chosen.on_time.tap),
                            format("phase %d start %llu: tap %u, expected %d", phase, (unsigned long long)pulse.start,
                                   pulse.tap_at_start, pulse.chosen.on_time.tap));
    held_tap_[phase] = pulse.chosen.on_time.tap;
    tap_known_[phase] = true;
  }

  const uint32_t min_off = bench_.inputs_at(pulse.start - 1).min_off;
  pulse.edges = pulse_edges(pulse.start, count, pulse.fine, min_off);
  const uint64_t count_ps = pulse.edges.count_edge * kPeriodPs;
  if (!pulse.fine) {
    pulse.expected_fall_ps = count_ps;
    return;
  }

  // Verdict and fall time from the line's behaviour
  const uint64_t clear_ps = pulse.edges.clear * kPeriodPs;
  switch (pulse.line.mode) {
    case LineMode::kNormal: {
      const uint64_t delay = bench_.eop_delay_ps(phase, pulse.chosen.on_time.tap);
      if (delay + kLineMarginPs >= 2 * kPeriodPs) {
        checks_.stimulus.miss(format("phase %d line delay %llu ps leaves no margin", phase, (unsigned long long)delay));
      }
      pulse.expected_fall_ps = std::min(count_ps + delay, clear_ps);
      break;
    }
    case LineMode::kStuckLow:
      pulse.expect_missing = true;
      pulse.expected_fall_ps = clear_ps;
      break;
    case LineMode::kStuckHigh:
      pulse.expect_early = true;
      pulse.expected_fall_ps = count_ps;
      break;
  }
  (void)cycle;
}

void OntimeChecker::step_pulse(int phase, uint64_t cycle) {
  Pulse& pulse = *open_[phase];
  const Outputs& out = bench_.outputs_at(cycle);
  const uint64_t offset = cycle - pulse.start;
  const bool pwm = bit(out.pwm, phase);
  const bool launch = bit(out.launch, phase);
  const bool on = bit(out.on, phase);
  const bool busy = bit(out.busy, phase);
  const bool done = bit(out.done, phase);
  const bool missing = bit(out.bad_missing, phase);
  const bool early = bit(out.bad_early, phase);
  auto flag = [&](const char* what) {
    if (pulse.signal_error.empty()) {
      pulse.signal_error = format("phase %d start %llu cycle +%llu: %s (pwm=%d launch=%d on=%d busy=%d done=%d "
                                  "bad=%d/%d)",
                                  phase, (unsigned long long)pulse.start, (unsigned long long)offset, what, pwm, launch,
                                  on, busy, done, missing, early);
    }
  };
  if (offset == 0) pulse.tap_at_start = out.tap[phase];

  // Stages dropped while the pulse flop was set
  const Inputs& before = bench_.inputs_at(cycle - 1);
  const bool flop_may_be_set = !pulse.resolved || cycle - 1 < pulse.edges.clear;
  if (!pulse.cut && !before.stages_enable && cycle - 1 >= pulse.start && flop_may_be_set) {
    pulse.cut = true;
    pulse.cut_edge = cycle;
    const bool fell_in_time = pulse.fell && pulse.fall_ps <= cycle * kPeriodPs;
    checks_.stage_cut.score(fell_in_time && !pwm && !on,
                            format("phase %d start %llu: stages off in cycle %llu, pwm %s (fall %llu ps), on=%d", phase,
                                   (unsigned long long)pulse.start, (unsigned long long)(cycle - 1),
                                   pwm ? "still high" : "low", (unsigned long long)pulse.fall_ps, on));
  }
  if (pulse.cut) {
    int longest = 0;
    for (const auto& option : pulse.options) longest = std::max(longest, option.on_time.count);
    if (pwm || on) flag("pwm or on high after the stages were disabled");
    if (missing || early) {
      flag("verdict on a pulse cut by the stage disable");
      pulse.cut_verdict = true;
    }
    const bool overdue = offset > static_cast<uint64_t>(longest + kVerdictEdges + 1);
    if (!busy || overdue) {
      if (overdue) checks_.stage_cut.miss(format("phase %d start %llu: busy held after the cut", phase,
                                                 (unsigned long long)pulse.start));
      checks_.pulse_signals.score(pulse.signal_error.empty(), pulse.signal_error);
      if (pulse.fine) {
        checks_.verdict.score(!pulse.cut_verdict, format("phase %d start %llu: verdict strobe after the cut in cycle "
                                                         "%llu, expected none",
                                                         phase, (unsigned long long)pulse.start,
                                                         (unsigned long long)(pulse.cut_edge - 1)));
      }
      earliest_next_[phase] = cycle + kMinOffFloor + std::max<uint32_t>(before.min_off, kMinOffFloor);
      if (!pulse.refused) tap_known_[phase] = false;
      PulseSummary summary;
      summary.phase = phase;
      summary.start = pulse.start;
      summary.cut = true;
      summary.refused = pulse.refused;
      summary.fine = pulse.fine;
      closed_.push_back(summary);
      open_[phase].reset();
    }
    return;
  }

  // Before the count edge is seen
  if (!pulse.resolved) {
    int longest = 0;
    for (const auto& option : pulse.options) longest = std::max(longest, option.on_time.count);
    const bool event = pulse.fine ? launch : !pwm;
    if (event && offset >= 1) {
      resolve(phase, pulse, static_cast<int>(offset), cycle);
    } else if (offset > static_cast<uint64_t>(longest)) {
      checks_.pulse_count.score(false, format("phase %d start %llu %s: no %s by S+%d", phase,
                                              (unsigned long long)pulse.start, pulse.fine ? "fine" : "coarse",
                                              pulse.fine ? "launch" : "pwm fall", longest));
      resolve(phase, pulse, pulse.options.front().on_time.count, cycle);
    } else {
      if (!pwm || !on || !busy || launch || done || missing || early) flag("wrong level before the count edge");
      return;
    }
  }

  // Exact levels once the count is known
  const PulseEdges& edges = pulse.edges;
  const bool want_on = edges.flop_set_in(cycle);
  const bool want_launch = edges.launch_in(cycle, pulse.fine);
  const bool want_busy = edges.busy_in(cycle);
  const bool want_done = cycle == edges.done;
  const bool want_missing = want_done && pulse.expect_missing;
  const bool want_early = want_done && pulse.expect_early;
  if (on != want_on) flag("on level");
  if (launch != want_launch) flag("launch level");
  if (busy != want_busy) flag("busy level");
  if (done != want_done) flag("done level");
  if (missing != want_missing || early != want_early) flag("bad-pulse strobe");
  if (pulse.fine && out.tap[phase] != static_cast<uint32_t>(pulse.chosen.on_time.tap)) flag("tap not held");
  if (want_done && pulse.fine) {
    checks_.verdict.score(missing == pulse.expect_missing && early == pulse.expect_early,
                          format("phase %d start %llu: missing=%d early=%d at S+C+4, expected %d/%d", phase,
                                 (unsigned long long)pulse.start, missing, early, pulse.expect_missing,
                                 pulse.expect_early));
  }
  if (cycle >= edges.done) close(phase, pulse);
}

void OntimeChecker::close(int phase, Pulse& pulse) {
  const auto& on_time = pulse.chosen.on_time;
  const uint64_t rise_ps = pulse.start * kPeriodPs;
  const uint64_t width = pulse.fell ? pulse.fall_ps - rise_ps : 0;
  checks_.pwm_edges.score(pulse.rose && pulse.fell && pulse.fall_ps == pulse.expected_fall_ps,
                          format("phase %d start %llu: rose=%d fell=%d at %llu ps, expected %llu ps", phase,
                                 (unsigned long long)pulse.start, pulse.rose, pulse.fell,
                                 (unsigned long long)pulse.fall_ps, (unsigned long long)pulse.expected_fall_ps));
  checks_.pwm_bound.score(pulse.fell && width <= static_cast<uint64_t>(on_time.count + kMaxOverrunEdges) * kPeriodPs,
                          format("phase %d start %llu: width %llu ps over C+2 with C=%d", phase,
                                 (unsigned long long)pulse.start, (unsigned long long)width, on_time.count));

  // Width against the line and against the command
  if (!pulse.fine) {
    checks_.pwm_width.score(width == static_cast<uint64_t>(on_time.count) * kPeriodPs,
                            format("phase %d coarse C=%d: width %llu ps", phase, on_time.count,
                                   (unsigned long long)width));
  } else if (pulse.line.mode == LineMode::kNormal) {
    const uint64_t delay = bench_.eop_delay_ps(phase, on_time.tap);
    const uint64_t expected = static_cast<uint64_t>(on_time.count) * kPeriodPs + delay;
    checks_.pwm_width.score(width == expected, format("phase %d fine C=%d k=%d: width %llu ps, line gives %llu ps",
                                                      phase, on_time.count, on_time.tap, (unsigned long long)width,
                                                      (unsigned long long)expected));
    const LineSetup& line = pulse.line;
    const double command = on_time.fine_lsb * kFineLsbPicoseconds + line.clock_to_out_ps + line.insertion_ps +
                           on_time.tap * (line.tap_ps - kFineLsbPicoseconds);
    checks_.pwm_command.score(std::fabs(static_cast<double>(width) - command) <= kWidthTolerancePs,
                              format("phase %d T=%d: width %llu ps, command plus insertion %.2f ps", phase,
                                     on_time.fine_lsb, (unsigned long long)width, command));
    if (offset_matched_) {
      const double commanded = (on_time.fine_lsb + pulse.offset) * kFineLsbPicoseconds;
      checks_.offset_residual.score(std::fabs(static_cast<double>(width) - commanded) <=
                                        kHalfFinePs + kWidthTolerancePs,
                                    format("phase %d T=%d O=%d: width %llu ps, commanded %.2f ps", phase,
                                           on_time.fine_lsb, pulse.offset, (unsigned long long)width, commanded));
    }
  }
  checks_.pulse_signals.score(pulse.signal_error.empty(), pulse.signal_error);
  earliest_next_[phase] = pulse.edges.earliest_next;

  PulseSummary summary;
  summary.phase = phase;
  summary.start = pulse.start;
  summary.count = on_time.count;
  summary.tap = on_time.tap;
  summary.fine_lsb = on_time.fine_lsb;
  summary.offset = pulse.offset;
  summary.fine = pulse.fine;
  summary.width_ps = width;
  summary.missing = pulse.expect_missing;
  summary.early = pulse.expect_early;
  closed_.push_back(summary);
  ++pulses_scored_;
  open_[phase].reset();
}

void OntimeChecker::check_base_ton(uint64_t cycle) {
  const Outputs& out = bench_.outputs_at(cycle);
  const uint64_t from = cycle >= static_cast<uint64_t>(kBaseTonWindow - 1) ? cycle - (kBaseTonWindow - 1) : 0;
  // Before the first result after reset, a value at or under the MIN_ON
  // floor gives the same pulse as the reset value 0, so it is let through and
  // counted in a note.
  const bool settling = cycle <= release_cycle_ + kBaseTonWindow;
  uint32_t floor = 0;
  for (uint32_t min_on : min_on_history_.in_window(std::max(from, release_cycle_), cycle)) {
    floor = std::max(floor, min_on * kFinePerCycle);
  }
  if (settling && out.base_ton <= floor) {
    if (out.base_ton != 0) ++settling_values_;
    checks_.base_ton_window.score(true);
    return;
  }
  const auto candidates = exact_base_ton_candidates(ref_history_, tsw_history_, vin_avg_expected_, min_on_history_,
                                                    std::max(from, release_cycle_), cycle);
  const bool good = candidates.count(static_cast<int>(out.base_ton)) != 0;
  std::string listed;
  for (int value : candidates) listed += format(" %d", value);
  checks_.base_ton_window.score(good, format("cycle %llu BASE_TON %u, window allows%s", (unsigned long long)cycle,
                                             out.base_ton, listed.c_str()));

  // Against exact rounding once the inputs have held a whole window
  if (candidates.size() != 1 || settling) return;
  const uint64_t window_start = std::max(from, release_cycle_);
  if (ref_history_.in_window(window_start, cycle).size() != 1 || tsw_history_.in_window(window_start, cycle).size() != 1 ||
      vin_avg_expected_.in_window(window_start, cycle).size() != 1 ||
      min_on_history_.in_window(window_start, cycle).size() != 1) {
    return;
  }
  const std::array<uint32_t, 4> inputs = {ref_history_.at(cycle), tsw_history_.at(cycle),
                                          vin_avg_expected_.at(cycle), min_on_history_.at(cycle)};
  if (inputs == last_formula_inputs_) return;
  last_formula_inputs_ = inputs;
  const int expected = exact_base_ton(inputs[0], inputs[1], inputs[2], inputs[3]);
  const double ideal = base_ton_ideal(inputs[0], inputs[1], inputs[2]);
  checks_.base_ton_formula.score(static_cast<int>(out.base_ton) == expected,
                                 format("R=%u TSW=%u VIN_AVG=%u MIN_ON=%u: BASE_TON %u, exact rounding %d (%.5f)",
                                        inputs[0], inputs[1], inputs[2], inputs[3], out.base_ton, expected, ideal));
  std::printf("  BASE_TON %u for R=%u TSW=%u VIN_AVG=%u MIN_ON=%u, exact rounding %d (%.5f)\n", out.base_ton,
              inputs[0], inputs[1], inputs[2], inputs[3], expected, ideal);
}

void OntimeChecker::check_vin_avg(uint64_t cycle) {
  const Outputs& out = bench_.outputs_at(cycle);
  bool good = false;
  for (uint64_t lag = 0; lag <= kVinAvgLagCycles && lag <= cycle; ++lag) {
    good = good || vin_avg_expected_.at(cycle - lag) == out.vin_avg;
  }
  checks_.vin_avg.score(good, format("cycle %llu VIN_AVG %u, expected %u", (unsigned long long)cycle, out.vin_avg,
                                     vin_avg_expected_.at(cycle)));
}

void OntimeChecker::check_eop_level(uint64_t cycle) {
  if (cycle < release_cycle_ + 2) return;
  const uint32_t expected = bench_.eop_before_edge(cycle - 1);
  const uint32_t seen = bench_.outputs_at(cycle).eop_level;
  checks_.eop_level.score(seen == expected, format("cycle %llu eop_level %02x, two flops give %02x",
                                                   (unsigned long long)cycle, seen, expected));
}

std::string describe_pulse(const PulseSummary& pulse) {
  if (pulse.refused) {
    return format("phase %d start %llu refused by the stages", pulse.phase, (unsigned long long)pulse.start);
  }
  if (pulse.cut) return format("phase %d start %llu cut by the stages", pulse.phase, (unsigned long long)pulse.start);
  return format("phase %d start %llu %s C=%d k=%d T=%d O=%d width %llu ps%s%s", pulse.phase,
                (unsigned long long)pulse.start, pulse.fine ? "fine" : "coarse", pulse.count, pulse.tap,
                pulse.fine_lsb, pulse.offset, (unsigned long long)pulse.width_ps, pulse.missing ? " missing" : "",
                pulse.early ? " early" : "");
}

}  // namespace mrt::tb
