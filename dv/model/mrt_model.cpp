// Murter-COT reference model

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <ostream>

#include "mrt_model_impl.h"

namespace mrt {

namespace {

constexpr size_t kSamplesKept = 160;
constexpr size_t kPulsesKept = 8;
constexpr size_t kNotesKept = 12;
constexpr uint64_t kSettleCycles = 3;
constexpr uint64_t kReadWindow = 4;
constexpr uint64_t kReleaseSlack = 4;
constexpr uint64_t kPgoodSlack = 2;
constexpr uint64_t kLatencySearch = 10;
constexpr uint32_t kTrimReset = 32;
constexpr int kSecondBadPulse = 2;
constexpr int kEopRecentKept = 8;

// Interleave: spacing within half the running mean either way, a bench
// figure because the specification gives none
constexpr uint64_t kSteadyCycles = 256;

// A shed or an add changes the active count in the ramp, and its first starts
// are not spaced evenly, so the spacing is judged again only after this long
constexpr uint64_t kEnableSettleCycles = 1024;
constexpr double kSpacingTolerance = 0.5;
constexpr double kSpacingAverage = 16.0;
constexpr int kSpacingWarmup = 16;
constexpr uint64_t kBurstSpacing = 3;

// u moves only at error samples, so one sample can shift a start by up to a
// sample period. Evenness is judged only where the mean spacing spans at
// least this many sample periods (600 kHz and below with eight phases).
constexpr double kSpacingSamples = 4.0;
constexpr double kErrorSampleCycles = 16.0;

// Steady regulation also needs every error sample of the last kSteadyCycles
// within this many LSBs, so that a load step is no interleave miss
constexpr int kQuietErrorLsb = 20;

// Cycles either side of a CAL_STATUS read in which BUSY and the ring may differ
constexpr uint64_t kBusySlack = 4;
constexpr uint64_t kDoneSlack = 2;
constexpr size_t kAttemptEndsKept = 64;
constexpr uint32_t kSourceLine = 0;
constexpr uint32_t kActionRetry = 1;
constexpr uint32_t kActionCoarseOnly = 2;
constexpr uint64_t kRegulateSettle = 40000;
constexpr int kHeldSamples = 2;

// Commit bookkeeping for the current-sense group and the values COMMIT_PENDING may read
constexpr int kSenseGroup = 2;
constexpr uint64_t kSenseCommitLimit = 40;
constexpr int kPendingZero = 1;
constexpr int kPendingOne = 2;
constexpr uint32_t kIrqCalDoneBit = 1u << 4;

// A passing attempt holds its ring on for at least nine windows
constexpr uint64_t kFullAttemptCycles = 9 * (4096 + 64);

bool bit(uint32_t word, int index) { return ((word >> index) & 1u) != 0; }

// The rail runs with its stages enabled, shown by a stage enable or, with
// every phase out of rotation in REGULATE, by power good
bool rail_running(const PortSample* sample) { return sample != nullptr && (sample->ps_en != 0 || sample->pgood); }

int popcount(uint32_t word) { return __builtin_popcount(word); }

std::string format(const char* pattern, ...) {
  char buffer[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(buffer, sizeof(buffer), pattern, args);
  va_end(args);
  return buffer;
}

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

}  // namespace

const char* rail_state_name(RailState state) {
  switch (state) {
    case RailState::kOff:
      return "OFF";
    case RailState::kCalibrate:
      return "CALIBRATE";
    case RailState::kSoftstart:
      return "SOFTSTART";
    case RailState::kRegulate:
      return "REGULATE";
    case RailState::kFaultOff:
      return "FAULT_OFF";
    case RailState::kHiccupWait:
      return "HICCUP_WAIT";
    case RailState::kLatched:
      return "LATCHED";
    case RailState::kFault:
      return "FAULT (kind not yet read)";
  }
  return "?";
}

std::unique_ptr<ReferenceModel> make_reference_model(const ModelOptions& options) {
  return std::make_unique<Model>(options);
}

Model::Model(const ModelOptions& options) : options_(options) {
  options_.lookahead = std::max(options_.lookahead, 4);
  trim_before_.fill(kTrimReset);
  last_launch_trim_.fill(-1);
  reset_state();
}

void Model::progress(const std::string& text) {
  if (options_.progress != nullptr) *options_.progress << "[model] " << text << "\n";
}

void Model::resync(const std::string& kind, const std::string& detail) {
  if (resyncs_[kind]++ < 3 && notes_.size() < kNotesKept) notes_.push_back("resynchronized " + kind + ": " + detail);
  progress("resynchronized " + kind + ": " + detail);
}

// Samples

const PortSample* Model::sample(uint64_t edge) const {
  if (!started_ || edge < first_sample_ || edge >= first_sample_ + samples_.size()) return nullptr;
  return &samples_[edge - first_sample_];
}

bool Model::reset_low(uint64_t edge) const {
  const PortSample* item = sample(edge);
  return item == nullptr || !item->rst_n;
}

bool Model::functional(uint64_t edge) const {
  return edge >= 2 && !reset_low(edge - 2) && !reset_low(edge - 1) && !reset_low(edge);
}

void Model::on_edge(const PortSample& incoming) {
  if (!started_) {
    started_ = true;
    first_sample_ = incoming.cycle;
    next_step_ = incoming.cycle;
  }
  if (incoming.cycle != first_sample_ + samples_.size()) {
    notes_.push_back(format("sample for edge %llu arrived out of order; the model restarted its history",
                            ull(incoming.cycle)));
    samples_.clear();
    first_sample_ = incoming.cycle;
    next_step_ = incoming.cycle;
  }
  samples_.push_back(incoming);
  observe(incoming);
  while (next_step_ + static_cast<uint64_t>(options_.lookahead) <= incoming.cycle) step(next_step_++);
  while (samples_.size() > kSamplesKept) {
    samples_.pop_front();
    ++first_sample_;
  }
}

void Model::on_pwm(const PwmEdge& edge) {
  const int phase = edge.phase;
  if (phase < 0 || phase >= kNumPhases) return;
  if (edge.rising) {
    last_rise_ps_[phase] = edge.time_ps;
    if (open_[phase].has_value() && open_[phase]->rise_seen) ++open_[phase]->extra_rises;
  } else {
    last_fall_ps_[phase] = edge.time_ps;
  }
}

// Immediate observation of pulses

void Model::observe(const PortSample& now) {
  if (!now.rst_n) {
    for (int phase = 0; phase < kNumPhases; ++phase) {
      open_[phase].reset();
      pwm_before_[phase] = launch_before_[phase] = enable_before_[phase] = false;
      tap_before_[phase] = 0;
      bad_run_[phase] = 0;
      coarse_[phase] = true;
      coarse_since_[phase] = 0;
      coarse_by_pulses_[phase] = false;
      attempt_end_[phase] = 0;
      attempt_ends_[phase].clear();
      held_launches_[phase].clear();
      take_out_[phase] = TakeOut::kIn;
    }
    trim_before_.fill(kTrimReset);
    ring_before_.fill(0);
    return_watch_.fill(ReturnWatch{});
    last_launch_trim_.fill(-1);
    replica_since_launch_.fill(0);
    replica_attempt_since_launch_.fill(false);
    full_attempt_since_launch_.fill(false);
    first_attempt_end_ = 0;
    done_watch_.reset();
    ps_en_before_ = 0;
    return;
  }
  for (int phase = 0; phase < kNumPhases; ++phase) observe_phase(now, phase);
  observe_returns(now);
  if ((ps_en_before_ & ~now.ps_en) != 0) done_watch_.start_cause(now.cycle - 1, "take-out");
  ps_en_before_ = now.ps_en;
  observe_trims(now);
}

void Model::observe_phase(const PortSample& now, int phase) {
  const uint64_t cycle = now.cycle - 1;
  const bool pwm = bit(now.pwm, phase);
  const bool launch = bit(now.launch, phase);
  const bool enable = bit(now.ps_en, phase);
  auto& recent = eop_recent_[phase];
  recent.push_back(bit(now.eop, phase));
  while (recent.size() > kEopRecentKept) recent.pop_front();

  if (open_[phase].has_value()) {
    SeenPulse& pulse = *open_[phase];

    // Launch, and the end-of-pulse input around it
    if (launch && !pulse.launched && !pulse.ended) {
      pulse.launched = true;
      pulse.launch = cycle;
      pulse.count = static_cast<int>(cycle - pulse.start);
      pulse.fine = true;
      pulse.tap_at_launch = now.tap[phase];
      pulse.launch_cycles = 1;
      const size_t size = recent.size();
      for (int index = 0; index < 4 && size >= 4; ++index) pulse.eop_samples[index] = recent[size - 4 + index];
      pulse.eop_samples_seen = size >= 4 ? 4 : 0;
    } else if (launch && pulse.launched) {
      if (cycle == pulse.launch + static_cast<uint64_t>(pulse.launch_cycles)) {
        ++pulse.launch_cycles;
      } else {
        pulse.launch_split = true;
      }
    }
    if (pulse.launched && pulse.eop_samples_seen == 4 && cycle == pulse.launch + 1) {
      pulse.eop_samples[4] = bit(now.eop, phase);
      pulse.eop_samples_seen = 5;
    }

    // End of the pulse
    if (!pulse.ended && !pwm) {
      pulse.ended = true;
      pulse.end = cycle;
      if (!pulse.launched) {
        pulse.count = static_cast<int>(cycle - pulse.start);
        pulse.fine = false;
        pulse.cut_by_stage = !enable && enable_before_[phase];
      }
      pulse.fall_ps = last_fall_ps_[phase];
      pulse.fall_seen = pulse.rise_seen && last_fall_ps_[phase] > pulse.rise_ps;
    }

    // Cut the pulse when its stages drop, which also leaves it without a verdict
    // A fine pulse stays open for one cycle after its pulse-done, so a shed
    // phase loses its stage there. Only a drop before the pulse-done cuts it.
    const bool in_progress = pulse.count < 0 || cycle < pulse.done();
    if (!enable && enable_before_[phase] && in_progress) {
      if (pwm_before_[phase]) {
        checks_.stage_cut.score(!pwm, format("phase %d: stages off in cycle %llu, pwm still high", phase, ull(cycle)));
      }
      pulse.cut_by_stage = true;
    }

    // Trim must hold from the start to the pulse-done of a pulse that
    // launches its line, judged when the pulse closes
    const bool before_done = pulse.count < 0 || cycle <= pulse.done();
    if (before_done && now.trim[phase] != pulse.trim_at_start && !pulse.trim_moved) {
      pulse.trim_moved = true;
      pulse.trim_detail = format("phase %d start %llu: trim %u -> %u in cycle %llu", phase, ull(pulse.start),
                                 pulse.trim_at_start, now.trim[phase], ull(cycle));
    }

    const bool finished = pulse.ended && ((pulse.launched && cycle >= pulse.launch + kVerdictEdges + 1) ||
                                          (!pulse.launched && cycle >= pulse.end + kVerdictEdges));
    if (finished) close_pulse(phase, cycle);
  }

  // A launch belongs to the count edge of a pulse on a line that is not ringing
  if (launch && !launch_before_[phase]) {
    const bool in_pulse = open_[phase].has_value() && open_[phase]->launched && open_[phase]->launch == cycle;
    const bool ringing = bit(now.ring_en, phase);
    checks_.launch_fine_only.score(in_pulse && !ringing,
                                   format("phase %d launch in cycle %llu: %s", phase, ull(cycle),
                                          !in_pulse ? "no pulse at its count edge" : "ring enabled"));
    ++launches_seen_;

    // A launch in coarse-only mode waits for the next PHASE_STATE read, which
    // shows whether an attempt passed in between
    if (in_pulse && coarse_[phase] && open_[phase]->start > coarse_since_[phase]) {
      held_launches_[phase].push_back({open_[phase]->start, cycle});
      ++launches_held_;

      // Take fine mode from the launch once an attempt has ended since, so the
      // trim check runs in a run that never reads PHASE_STATE
      if (attempt_between(phase, coarse_since_[phase], open_[phase]->start)) {
        coarse_[phase] = false;
        coarse_by_pulses_[phase] = false;
      }
    }
    if (in_pulse) check_return_launch(phase, cycle, now.trim[phase]);
  }

  // New pulse
  if (pwm && !pwm_before_[phase]) {
    if (open_[phase].has_value()) close_pulse(phase, cycle);
    SeenPulse pulse;
    pulse.phase = phase;
    pulse.start = cycle;
    pulse.tap_at_start = now.tap[phase];
    pulse.trim_at_start = now.trim[phase];
    pulse.rise_ps = last_rise_ps_[phase];
    pulse.rise_seen = last_rise_ps_[phase] + static_cast<uint64_t>(kCyclePs) > now.time_ps - static_cast<uint64_t>(kCyclePs);
    pulse.coarse_at_start = coarse_[phase] && coarse_by_pulses_[phase];
    pulse.tap_moved = now.tap[phase] != tap_before_[phase];
    open_[phase] = pulse;
  } else if (now.tap[phase] != tap_before_[phase]) {
    checks_.tap_hold.score(false, format("phase %d: tap %u -> %u in cycle %llu with no start", phase,
                                         tap_before_[phase], now.tap[phase], ull(cycle)));
  }
  pwm_before_[phase] = pwm;
  tap_before_[phase] = now.tap[phase];
  launch_before_[phase] = launch;
  enable_before_[phase] = enable;
}

void Model::close_pulse(int phase, uint64_t cycle) {
  SeenPulse pulse = *open_[phase];
  open_[phase].reset();
  pulse.closed = true;
  pulse.close_cycle = cycle;

  // The tap moves only at a fine-mode start
  if (pulse.tap_moved) {
    checks_.tap_hold.score(pulse.launched || pulse.cut_by_stage,
                           format("phase %d start %llu: tap moved to %u at a coarse-only start", phase,
                                  ull(pulse.start), pulse.tap_at_start));
  }

  // Verdict as the synchronizer sees the end-of-pulse input; a cut pulse has none
  if (pulse.launched && pulse.eop_samples_seen == 5 && !pulse.cut_by_stage) {
    const bool early = pulse.eop_samples[0];
    const bool missing = !(pulse.eop_samples[1] || pulse.eop_samples[2] || pulse.eop_samples[3] ||
                           pulse.eop_samples[4]);
    bad_run_[phase] = (early || missing) ? bad_run_[phase] + 1 : 0;
    if (bad_run_[phase] >= kSecondBadPulse) {
      bad_run_[phase] = 0;
      enter_coarse(phase, pulse.done(), true);
      done_watch_.start_cause(pulse.done(), "recovery");
      progress(format("phase %d: second bad pulse in a row at start %llu, coarse-only expected", phase,
                      ull(pulse.start)));
    }
  }
  if (!pulse.launched) ++coarse_seen_;
  history_[phase].push_back(pulse);
  while (history_[phase].size() > kPulsesKept) history_[phase].pop_front();
}

void Model::observe_trims(const PortSample& now) {
  const uint64_t cycle = now.cycle - 1;
  for (int line = 0; line < kNumLines; ++line) {
    const bool ring = bit(now.ring_en, line);
    if (ring) ring_activity_[line] = cycle;
    if (ring && !bit(ring_before_[line], 0)) done_watch_.ring_on(line, cycle);
    if (!ring && bit(ring_before_[line], 0)) done_watch_.ring_off(line, cycle);
    if (!ring && bit(ring_before_[line], 0) && first_attempt_end_ == 0) first_attempt_end_ = cycle;
    if (ring && !bit(ring_before_[line], 0) && line < kNumPhases) {
      recalibrated_at_[line] = cycle;
      bad_run_[line] = 0;
      ring_on_cycle_[line] = cycle;
    }
    if (!ring && bit(ring_before_[line], 0) && line < kNumPhases && cycle >= ring_on_cycle_[line] + kFullAttemptCycles) {
      full_attempt_since_launch_[line] = true;
    }
    if (!ring && bit(ring_before_[line], 0) && line < kNumPhases) {
      attempt_end_[line] = cycle;
      attempt_ends_[line].push_back(cycle);
      if (attempt_ends_[line].size() > kAttemptEndsKept) attempt_ends_[line].pop_front();
    }
    ring_before_[line] = ring ? 1 : 0;

    // A fine-mode phase in rotation moves its trim one code at a time
    const uint32_t trim = now.trim[line];
    if (trim != trim_before_[line] && line < kNumPhases && !coarse_[line] && bit(now.ps_en, line) && !ring) {
      const int step = static_cast<int>(trim) - static_cast<int>(trim_before_[line]);
      checks_.trim_step.score(std::abs(step) <= 1, format("line %d fine: trim %u -> %u in cycle %llu", line,
                                                          trim_before_[line], trim, ull(cycle)));
    }

    // The replica's steps are handed on to every phase, and its attempts are not
    if (trim != trim_before_[line] && line == kNumLines - 1) {
      const int step = static_cast<int>(trim) - static_cast<int>(trim_before_[line]);
      for (int phase = 0; phase < kNumPhases; ++phase) {
        replica_since_launch_[phase] += step;
        if (std::abs(step) > 1) replica_attempt_since_launch_[phase] = true;
      }
    }

    // Back in rotation in fine mode, the trim moves one code at a time even while the ring runs
    if (trim != trim_before_[line] && line < kNumPhases && return_watch_[line].back && !coarse_[line] &&
        bit(now.ps_en, line)) {
      const int step = static_cast<int>(trim) - static_cast<int>(trim_before_[line]);
      checks_.fine_return.score(std::abs(step) <= 1,
                                format("phase %d back in rotation in cycle %llu: trim %u -> %u in cycle %llu before "
                                       "its first start",
                                       line, ull(return_watch_[line].back_cycle), trim_before_[line], trim, ull(cycle)));
    }
    trim_before_[line] = trim;
  }
}

void Model::observe_returns(const PortSample& now) {
  const uint64_t cycle = now.cycle - 1;
  for (int phase = 0; phase < kNumPhases; ++phase) {
    const uint32_t mask = 1u << phase;
    const bool others_before = (ps_en_before_ & ~mask) != 0;
    const bool others_now = (now.ps_en & ~mask) != 0;
    ReturnWatch& watch = return_watch_[phase];
    if ((ps_en_before_ & mask) != 0 && (now.ps_en & mask) == 0) {
      watch = ReturnWatch{};
      watch.out = others_now;
    } else if ((ps_en_before_ & mask) == 0 && (now.ps_en & mask) != 0) {
      watch.back = watch.out && others_before;
      watch.out = false;
      watch.back_cycle = cycle;
      watch.replica_at_return = replica_since_launch_[phase];
      if (watch.back && !coarse_[phase]) {
        checks_.fine_return.score(!bit(now.ring_en, phase),
                                  format("phase %d back in rotation in fine mode in cycle %llu with its ring on, trim %u",
                                         phase, ull(cycle), now.trim[phase]));
      }
    }
  }
}

// The first launch back: the last launch's trim plus the replica's steps to
// the return, or to the launch where a step came after the return
void Model::check_return_launch(int phase, uint64_t cycle, uint32_t trim) {
  ReturnWatch& watch = return_watch_[phase];
  if (watch.back && !coarse_[phase] && last_launch_trim_[phase] >= 0 && !full_attempt_since_launch_[phase] &&
      !replica_attempt_since_launch_[phase]) {
    const int first = std::clamp(last_launch_trim_[phase] + watch.replica_at_return, 0, 63);
    const int last = std::clamp(last_launch_trim_[phase] + replica_since_launch_[phase], 0, 63);
    const int seen = static_cast<int>(trim);
    checks_.fine_return.score(seen >= std::min(first, last) && seen <= std::max(first, last),
                              format("phase %d back in rotation in cycle %llu launched in cycle %llu on trim %d, "
                                     "expected %d (last launch on %d, replica %+d since)",
                                     phase, ull(watch.back_cycle), ull(cycle), seen, first, last_launch_trim_[phase],
                                     watch.replica_at_return));
  }
  watch.back = false;
  last_launch_trim_[phase] = static_cast<int>(trim);
  replica_since_launch_[phase] = 0;
  replica_attempt_since_launch_[phase] = false;
  full_attempt_since_launch_[phase] = false;
}

// Timing mode

void Model::enter_coarse(int phase, uint64_t cycle, bool by_pulses) {
  if (!coarse_[phase]) coarse_since_[phase] = cycle;
  coarse_by_pulses_[phase] = by_pulses || (coarse_[phase] && coarse_by_pulses_[phase]);
  coarse_[phase] = true;
}

bool Model::attempt_between(int phase, uint64_t from, uint64_t to) const {
  for (uint64_t end : attempt_ends_[phase]) {
    if (end > from && end <= to) return true;
  }
  return false;
}

// A launch held in coarse-only mode is good when a later read shows fine mode
// and an attempt ended after the phase left fine mode and before the start.
// A read that shows coarse-only mode fails it, unless an attempt ended or a
// fallback came after the start, either of which could have cleared fine mode.
void Model::resolve_launches(int phase, uint64_t edge, bool fine_shown) {
  auto& held = held_launches_[phase];
  while (!held.empty() && held.front().launch + kReadWindow < edge) {
    const HeldLaunch launch = held.front();
    held.pop_front();
    const bool passed_before = attempt_between(phase, coarse_since_[phase], launch.start);
    const bool changed_since = attempt_end_[phase] > launch.start || coarse_since_[phase] > launch.start;
    const bool good = fine_shown ? passed_before : changed_since;
    checks_.timing_mode.score(good, format("phase %d launch in cycle %llu (start %llu) in coarse-only mode: "
                                           "coarse-only since %llu, last attempt ended %llu, %s",
                                           phase, ull(launch.launch), ull(launch.start), ull(coarse_since_[phase]),
                                           ull(attempt_end_[phase]),
                                           edge == 0 ? "no later PHASE_STATE read"
                                           : fine_shown ? "PHASE_STATE.FINE read 1 later"
                                                        : "PHASE_STATE.FINE read 0 later"));
  }
}

void Model::follow_phase_state(uint64_t edge, uint32_t data) {
  for (int phase = 0; phase < kNumPhases; ++phase) {
    const bool fine = bit(data, 8 + phase);
    resolve_launches(phase, edge, fine);

    // Fine mode only after an attempt that ended since the phase left it
    if (fine && coarse_[phase]) {
      checks_.timing_mode.score(attempt_between(phase, coarse_since_[phase], edge),
                                format("PHASE_STATE.FINE of phase %d set at edge %llu with no attempt ended since "
                                       "coarse-only mode began in cycle %llu",
                                       phase, ull(edge), ull(coarse_since_[phase])));
      coarse_[phase] = false;
      coarse_by_pulses_[phase] = false;
    } else if (!fine && !coarse_[phase]) {
      enter_coarse(phase, edge > kReadWindow ? edge - kReadWindow : 0, false);
    }
  }
}

// A failed attempt or a give-up of a phase line leaves the phase coarse-only
void Model::follow_log_entry(uint64_t edge, uint32_t data) {
  const uint32_t source = data & 3u;
  const int index = static_cast<int>((data >> 4) & 0xFu);
  const uint32_t action = (data >> 12) & 7u;
  if (((data >> 31) & 1u) == 0 || source != kSourceLine || index >= kNumPhases) return;
  if (action != kActionRetry && action != kActionCoarseOnly) return;
  if (!coarse_[index]) enter_coarse(index, std::min(attempt_end_[index], edge), false);
}

// Take-out states

void Model::check_take_out(uint64_t edge, const PortSample& now, const PortSample& before) {
  const uint64_t cycle = edge - 2;
  const uint32_t wanted = wanted_before_;
  wanted_before_ = registers_.live(reg::kPhaseEn) & 0xFF;
  const bool running = now.ps_en != 0;
  const bool scored = running && before.ps_en != 0;
  for (int phase = 0; phase < kNumPhases; ++phase) {
    const bool want = bit(wanted, phase);
    const bool seen = bit(now.ps_en, phase);
    TakeOut& state = take_out_[phase];
    const bool busy = busy_in(phase, cycle);
    const bool start = bit(observed_starts(cycle + 1), phase);
    bool expect_high = false;
    bool either = false;
    TakeOut next = state;
    switch (state) {
      case TakeOut::kIn:
        expect_high = want || busy || start;
        next = want ? TakeOut::kIn : (!running ? TakeOut::kOut : (busy || start) ? TakeOut::kDrain : TakeOut::kOut);
        break;
      case TakeOut::kDrain:
        // The pulse-done strobe is not at the ports, so the drop is taken within
        // a few cycles of the pulse-done that the pulse timing gives
        if (want) {
          expect_high = true;
          next = TakeOut::kIn;
        } else if (!running) {
          next = TakeOut::kOut;
        } else if (busy_in(phase, cycle + kDoneSlack)) {
          expect_high = true;
        } else if (busy_in(phase, cycle > kDoneSlack ? cycle - kDoneSlack : 0)) {
          either = true;
          if (!seen) next = TakeOut::kOut;
        } else {
          next = TakeOut::kOut;
        }
        break;
      case TakeOut::kOut:
        // A phase in fine mode waits for its line to be ready, which the ports
        // do not show, so its return is taken from ps_en
        either = want;
        if (want && seen) next = TakeOut::kIn;
        break;
    }
    if (scored && !either && seen != expect_high) {
      checks_.parameters.score(false, format("cycle %llu: phase %d ps_en %d, take-out state %d expects %d (PHASE_EN "
                                             "%02x, busy %d, start %d)",
                                             ull(cycle + 1), phase, seen, static_cast<int>(state), expect_high,
                                             wanted, busy, start));
    } else if (scored) {
      checks_.parameters.score(true, "");
    }
    if (!scored && running && seen) next = TakeOut::kIn;
    state = next;
  }
}

// Lagged step

void Model::reset_state() {
  registers_.reset();
  wanted_before_ = registers_.live(reg::kPhaseEn) & 0xFF;
  loop_.reset();
  rail_ = RailState::kOff;
  rail_since_ = 0;
  code_ = 0;
  tick_locked_ = false;
  pending_ = false;
  pending_before_ = false;
  trigger_before_ = false;
  picker_.reset();
  last_picks_ = 0;
  vin_avg_ = kVinAvgReset;
  vin_sum_ = 0;
  vin_count_ = 0;
  vin_update_.reset();
  access_cycles_ = 0;
  release_due_ = false;
  release_scored_ = false;
  release_known_ = false;
  pgood_entry_open_ = false;
  stages_before_ = false;
  latency_watch_.clear();
  sense_.reset();
  protect_.reset();
  softstart_exact_ = false;
  rail_entries_.clear();
  shed_watch_.reset();
  pending_history_.clear();
  ss_done_ = false;
  cal_done_ = 0;
  irq_cal_done_ = 0;
  irq_cleared_in_calibrate_ = false;
  table_valid_.fill(false);
  count_valid_.fill(false);
}

void Model::check_reset_values(const PortSample& now) {
  bool trims = true;
  for (uint32_t trim : now.trim) trims = trims && trim == kTrimReset;
  bool taps = true;
  for (uint32_t tap : now.tap) taps = taps && tap == 0;
  const bool good = now.pwm == 0 && now.launch == 0 && now.ring_en == 0 && now.ps_en == 0 && trims && taps &&
                    now.dac_code == 0 && !now.pgood && !now.fault_alert && !now.irq && !now.pready &&
                    now.prdata == 0 && !now.pslverr;
  checks_.reset_values.score(good, format("edge %llu in reset: pwm=%02x launch=%02x ring=%03x en=%02x dac=%u pgood=%d "
                                          "alert=%d irq=%d pready=%d prdata=%08x pslverr=%d trims%s taps%s",
                                          ull(now.cycle), now.pwm, now.launch, now.ring_en, now.ps_en, now.dac_code,
                                          now.pgood, now.fault_alert, now.irq, now.pready, now.prdata, now.pslverr,
                                          trims ? " 32" : " not 32", taps ? " 0" : " not 0"));
}

void Model::step(uint64_t edge) {
  const PortSample* now = sample(edge);
  if (now == nullptr) return;
  ++edges_stepped_;
  stepping_edge_ = edge;

  // Reset values while the core is held or just released. The outputs of the
  // first sampled cycle come before any edge with reset low, so they are
  // random in a simulation that starts from random state.
  if (reset_low(edge - 1) && sample(edge - 1) != nullptr) reset_seen_ = true;
  if (reset_seen_ && (reset_low(edge) || !functional(edge - 1))) check_reset_values(*now);
  if (functional(edge) && !functional(edge - 1)) release_edge_ = edge;
  if (now->psel && !now->penable) setup_edge_ = edge;
  if (!functional(edge)) {
    reset_state();
    setup_edge_ = 0;
    boost_history_.record(edge, 0);
    boost_armed_history_.record(edge, 1);
    cal_done_history_.record(edge, 0);
    irq_cal_done_history_.record(edge, 0);
    return;
  }
  const uint64_t cycle = edge - 1;

  // Without tracking the replica is idle, and without shedding every enabled phase stays active
  if (!options_.enable_tracking) {
    checks_.parameters.score(!bit(now->ring_en, kNumLines - 1) && now->trim[kNumLines - 1] == kTrimReset,
                             format("cycle %llu: replica ring %d, trim %u in a build without tracking", ull(edge - 1),
                                    bit(now->ring_en, kNumLines - 1), now->trim[kNumLines - 1]));
  }
  const PortSample* before = sample(edge - 1);
  if (!options_.enable_shedding && before != nullptr) check_take_out(edge, *now, *before);

  // Histories of cycle t = edge - 1, before this edge's updates
  ref_history_.record(cycle, now->dac_code);
  vid_history_.record(cycle, registers_.live(reg::kVidTarget) & 0xFFF);
  tsw_history_.record(cycle, registers_.live(reg::kTsw) & 0xFFFF);
  const uint32_t pulse_cfg = registers_.live(reg::kPulseCfg);
  min_on_history_.record(cycle, (pulse_cfg >> 16) & 0x1FF);
  min_off_history_.record(cycle, pulse_cfg & 0xFF);
  for (int phase = 0; phase < kNumPhases; ++phase) {
    const uint32_t word = registers_.live(phase < 4 ? reg::kInsOffsetLo : reg::kInsOffsetHi);
    offset_history_[phase].record(cycle, (word >> (8 * (phase % 4))) & 0x1F);
  }

  // Input voltage average of cycle t
  if (vin_update_.has_value() && vin_update_->first <= cycle) {
    vin_avg_ = vin_update_->second;
    vin_update_.reset();
  }
  vin_history_.record(cycle, vin_avg_);

  // Loop registers of this edge
  const PortSample* ahead = sample(edge + 1);
  const PortSample* sampled = sample(cycle);
  LoopCycle loop_cycle;
  loop_cycle.sample_valid = sampled != nullptr && sampled->adc_valid && functional(cycle);
  loop_cycle.sample = sampled != nullptr ? sampled->adc_sample : 0;
  loop_cycle.running = rail_running(ahead);
  loop_cycle.regulate = now->pgood;
  if (edge >= 3) {
    const uint64_t past = edge - 3;
    const PortSample* active = sample(edge - 2);
    const int64_t flops = flops_set(past);
    const int64_t actives = active != nullptr ? popcount(active->ps_en) : 0;
    loop_cycle.ripple = flops * int64_t{vin_history_.at(past)} - actives * int64_t{ref_history_.at(past) >> 3};
  }
  if (loop_cycle.sample_valid && std::abs(loop_cycle.sample) > kQuietErrorLsb) last_loud_sample_ = cycle;
  resolve_spacing(cycle, false);
  if (before != nullptr && before->ps_en != now->ps_en && now->ps_en != 0 && before->ps_en != 0) {
    enable_change_ = cycle;
    spacing_count_ = 0;
  }
  loop_.set_edge(cycle);
  const bool trigger = loop_.step(loop_config(registers_), loop_cycle);
  boost_history_.record(edge, loop_.boost() ? 1u : 0u);
  boost_armed_history_.record(edge, loop_.boost_armed() ? 1u : 0u);

  // Voltage and temperature flags of the samples registered at edge - 1
  if (loop_cycle.sample_valid) protect_.error_sample(edge, loop_cycle.sample, protect_config(registers_));
  if (sampled != nullptr && sampled->temp_valid && functional(cycle)) {
    protect_.temperature_sample(edge, sampled->temp_sample, protect_config(registers_));
  }

  // Sequencer pick of cycle `edge`, scored against the starts two edges on
  sequence(edge, trigger);

  // Current-sense flags of this edge with the limits of cycle t, then commit
  // applies, the current-sense set of cycle t and the APB transfer of this edge
  sense_.settle(edge, sense_config(registers_));
  protect_.settle(edge, protect_config(registers_));
  apply_commits(edge);
  offer_sense_set(edge);
  apb(edge);
  score_done(false);

  // Vin samples registered at this edge
  if (now->vin_valid) {
    vin_sum_ += now->vin_sample & 0xFFF;
    if (++vin_count_ == 4) {
      vin_update_ = std::make_pair(edge + static_cast<uint64_t>(options_.vin_avg_lag), vin_sum_ >> 2);
      vin_sum_ = 0;
      vin_count_ = 0;
    }
  }

  track_rail(edge);
  protect(edge);

  // Add and shed decisions against the stage enables
  if (options_.enable_shedding) {
    ShedCycle shed;
    shed.cycle = cycle;
    shed.tick_known = tick_locked_;
    shed.tick = tick_now_;
    shed.boost = loop_.boost();

    // Take the cancel from a sample registered at edge - 2 while power good, and so REGULATE, was high
    const PortSample* error = sample(edge - 2);
    const PortSample* state = sample(edge - 1);
    shed.cancel = error != nullptr && state != nullptr && functional(edge - 2) && error->adc_valid &&
                  state->pgood && error->adc_sample > loop_config(registers_).boost_on;
    shed.total = static_cast<int>(sense_.total_history().at(cycle));
    shed.active = now->ps_en;
    shed.active_next = ahead != nullptr ? ahead->ps_en : now->ps_en;
    shed_watch_.step(shed, shed_config(registers_), checks_.shed_decision);
  }
  score_pulses(edge);
  score_latency(edge);
  pending_before_ = pending_;
  trigger_before_ = loop_.trigger();

  // Keep the trigger of this edge for the bench
  if (loop_.trigger()) {
    if (trigger_edges_.size() <= edge) trigger_edges_.resize(edge + 1, false);
    trigger_edges_[edge] = true;
  }
}

// Sequencer

uint32_t Model::observed_starts(uint64_t cycle) const {
  uint32_t starts = 0;
  for (int phase = 0; phase < kNumPhases; ++phase) {
    if (open_[phase].has_value() && open_[phase]->start == cycle) starts |= 1u << phase;
    for (const auto& pulse : history_[phase]) {
      if (pulse.start == cycle) starts |= 1u << phase;
    }
  }
  return starts;
}

bool Model::busy_in(int phase, uint64_t cycle) const {
  auto busy = [cycle](const SeenPulse& pulse) {
    if (pulse.start > cycle) return false;
    if (pulse.count < 0) return true;
    return cycle < pulse.done();
  };
  if (open_[phase].has_value() && busy(*open_[phase])) return true;
  for (const auto& pulse : history_[phase]) {
    if (busy(pulse)) return true;
  }
  return false;
}

uint64_t Model::earliest_start(int phase, uint64_t cycle) const {
  const uint32_t min_off = std::max<uint32_t>(registers_.live(reg::kPulseCfg) & 0xFF, kMinOffFloor);
  uint64_t earliest = 0;
  auto take = [&](const SeenPulse& pulse) {
    if (pulse.start > cycle) return;
    if (pulse.count < 0) {
      earliest = UINT64_MAX;
    } else if (earliest != UINT64_MAX) {
      earliest = std::max(earliest, pulse.done() + min_off);
    }
  };
  for (const auto& pulse : history_[phase]) take(pulse);
  if (open_[phase].has_value()) take(*open_[phase]);
  return earliest;
}

int Model::flops_set(uint64_t cycle) const {
  int count = 0;
  auto set_in = [cycle](const SeenPulse& pulse) {
    if (pulse.start > cycle) return false;
    if (pulse.launched) return cycle < pulse.launch + kLaunchHoldEdges && !(pulse.cut_by_stage && cycle >= pulse.end);
    if (pulse.ended) return cycle < pulse.end;
    return true;
  };
  for (int phase = 0; phase < kNumPhases; ++phase) {
    bool set = open_[phase].has_value() && set_in(*open_[phase]);
    for (const auto& pulse : history_[phase]) set = set || set_in(pulse);
    count += set ? 1 : 0;
  }
  return count;
}

// Phases that stay in rotation past cycle n. A phase taken out with no pulse
// leaves at edge n+1, so it is masked in cycle n while its ps_en is still high.
// The shed mark is not at the ports, so an idle phase whose ps_en drops at
// edge n+1 is taken as unwanted in cycle n. A drop of every ps_en is the rail
// stopping, which does not mask a pick.
uint32_t Model::staying_in(uint64_t cycle) const {
  const PortSample* next = sample(cycle + 2);
  if (next == nullptr || next->ps_en == 0) return 0xFF;
  return next->ps_en;
}

void Model::sequence(uint64_t edge, bool trigger) {
  const uint64_t cycle = edge;
  const PortSample* enables = sample(cycle + 1);
  const bool running = rail_running(enables);
  const bool request = pending_ || trigger;
  const bool boost = loop_.boost();

  // Pickable phases of this cycle; line readiness plays no part
  uint32_t pickable = 0;
  const uint32_t over_limit = sense_.held_before(cycle);
  const uint32_t kept = staying_in(cycle);
  for (int phase = 0; phase < kNumPhases; ++phase) {
    const bool enabled = enables != nullptr && bit(enables->ps_en & kept, phase);
    const bool free =
        !busy_in(phase, cycle - 1) && !bit(last_picks_, phase) && cycle + 2 >= earliest_start(phase, cycle + 1);
    if (enabled && !bit(over_limit, phase) && free) pickable |= 1u << phase;
  }

  // Flagged phases under boost, else the rotation from the phase after the last start
  const Pick pick = picker_.pick({pickable, request, boost});
  if (boost && request) boost_requests_.insert(cycle);
  const uint32_t picks = pick.phases;

  // Against the starts that the ports show two edges later
  const uint32_t observed = observed_starts(cycle + 2);
  if (picks != 0 || observed != 0) {
    const std::string detail = format("pick cycle %llu: predicted %02x, seen %02x (request %d, pending %d, boost %d, "
                                      "flags %02x, pickable %02x, u %d, ramp %d)",
                                      ull(cycle), picks, observed, request, pending_, boost, picker_.flags(), pickable,
                                      loop_.u(), loop_.ramp());
    checks_.start_edge.score((picks != 0) == (observed != 0), detail);
    if (picks != 0 && observed != 0) checks_.start_phase.score(picks == observed, detail);
    if (picks != observed) resync("start", detail);
  }

  // Resynchronize on what the ports show
  bool new_pending = false;
  if (observed != 0) {
    if (!request && !pick.flagged) loop_.override_trigger(true);
  } else if (picks != 0 && !pick.flagged && trigger && !pending_) {
    loop_.override_trigger(false);
  } else {
    // A request that finds no phase pickable is held, under boost as well
    new_pending = request && running;
  }
  picker_.advance(boost, observed);
  if (cycle >= options_.trace_from && cycle <= options_.trace_to && options_.progress != nullptr) {
    *options_.progress << format("[model] cycle %llu: u %d ramp %d trigger %d pending %d boost %d pickable %02x "
                                 "picks %02x seen %02x integrator %lld A1 %lld A2 %lld\n",
                                 ull(cycle), loop_.u(), loop_.ramp(), trigger, pending_, boost, pickable, picks,
                                 observed, static_cast<long long>(loop_.integrator()),
                                 static_cast<long long>(loop_.ramp_one()), static_cast<long long>(loop_.ramp_two()));
  }
  pending_ = new_pending;
  last_picks_ = observed;
  check_interleave(cycle + 2, observed, boost, over_limit);

  // A trigger from a new PID output starts the latency watch
  if (loop_.trigger_from_sample() && pickable != 0) latency_watch_.push_back({loop_.trigger_sample_edge(), edge});
}

void Model::check_interleave(uint64_t start, uint32_t observed, bool boost, uint32_t over_limit) {
  if (observed == 0) return;
  const uint64_t from = start > kSteadyCycles ? start - kSteadyCycles : 0;
  const bool quiet = start > last_loud_sample_ + kSteadyCycles && start > enable_change_ + kEnableSettleCycles;
  const bool steady = rail_ == RailState::kRegulate && start >= rail_since_ + kRegulateSettle && !boost && quiet &&
                      popcount(observed) == 1 && ref_history_.in_window(from, start - 2).size() == 1;
  const int phase = __builtin_ctz(observed);
  if (!steady || interleave_phase_ < 0) {
    interleave_phase_ = steady ? phase : -1;
    interleave_cycle_ = start;
    return;
  }

  // Next active phase in rotation, and spacing against the running mean. A
  // phase over its overcurrent or valley limit at the pick is skipped, so it
  // is not expected.
  const PortSample* enables = sample(start);
  const uint32_t active = (enables != nullptr ? enables->ps_en : 0) & ~over_limit;
  int expected = phase;
  for (int offset = 1; offset <= kNumPhases; ++offset) {
    const int next = (interleave_phase_ + offset) % kNumPhases;
    if (bit(active, next)) {
      expected = next;
      break;
    }
  }
  interleave_possible_ = true;
  const double spacing = static_cast<double>(start - interleave_cycle_);

  // Starts at the trigger hold-off apart are a burst while u stays above the
  // restarted ramp, so only the rotation is scored and the mean starts again
  const bool burst = start - interleave_cycle_ <= kBurstSpacing;
  const bool gap_after_burst = after_burst_ && !burst;
  after_burst_ = burst;
  bool even = true;
  const bool judged = spacing_mean_ >= kSpacingSamples * kErrorSampleCycles;
  if (spacing_count_ >= kSpacingWarmup && !burst && !gap_after_burst && judged) {
    even = spacing >= spacing_mean_ * (1.0 - kSpacingTolerance) && spacing <= spacing_mean_ * (1.0 + kSpacingTolerance);
  }
  pending_spacing_.push_back({start, phase == expected && even,
                              format("start %llu on phase %d after phase %d (expected %d), spacing %.0f cycles against "
                                     "a mean of %.1f",
                                     ull(start), phase, interleave_phase_, expected, spacing, spacing_mean_)});
  if (burst) {
    spacing_count_ = 0;
  } else if (!gap_after_burst) {
    const double weight = std::min(static_cast<double>(spacing_count_ + 1), kSpacingAverage);
    spacing_mean_ += (spacing - spacing_mean_) / weight;
    ++spacing_count_;
  }
  interleave_phase_ = phase;
  interleave_cycle_ = start;
}

// A spacing is judged once the error samples after it are known, because the
// ADC shows a load step only some 60 cycles after the starts react to it
void Model::resolve_spacing(uint64_t cycle, bool final) {
  while (!pending_spacing_.empty() && (final || pending_spacing_.front().start + kSteadyCycles < cycle)) {
    const PendingSpacing& spacing = pending_spacing_.front();
    if (last_loud_sample_ < spacing.start) checks_.interleave.score(spacing.good, spacing.detail);
    pending_spacing_.pop_front();
  }
}

void Model::score_latency(uint64_t edge) {
  while (!latency_watch_.empty()) {
    const LatencyWatch watch = latency_watch_.front();
    if (watch.trigger_edge + kLatencySearch > edge) break;
    latency_watch_.pop_front();
    for (uint64_t start = watch.trigger_edge + 2; start <= watch.trigger_edge + kLatencySearch; ++start) {
      if (observed_starts(start) == 0) continue;
      const uint64_t latency = start - watch.sample_edge;
      max_latency_ = std::max(max_latency_, static_cast<int>(latency));
      checks_.sample_latency.score(latency <= static_cast<uint64_t>(options_.latency_limit),
                                   format("sample registered at edge %llu, pulse at edge %llu: %llu cycles",
                                          ull(watch.sample_edge), ull(start), ull(latency)));
      break;
    }
  }
}

// Registers

void Model::apply_commits(uint64_t edge) {
  if (!registers_.any_pending()) return;
  const PortSample* now = sample(edge);
  const uint64_t cycle = edge - 1;
  const bool running_state = rail_ == RailState::kSoftstart || rail_ == RailState::kRegulate;
  const bool start_strobe = observed_starts(edge) != 0;

  // The current-sense group is taken here at the first set that will be
  // accepted. With no active phase it may apply earlier, which only the
  // COMMIT_PENDING check allows for, because no set sees the difference.
  const bool set_accepted =
      now->isns_valid && (!sense_.any_accepted() || cycle >= sense_.last_accepted() + SenseModel::kIgnoreCycles);
  const bool safe[kGroupCount] = {
      now->adc_valid || !running_state,
      (!pending_before_ && !trigger_before_ && !start_strobe) || !running_state,
      set_accepted || edge > commit_edge_ + kSenseCommitLimit,
      true,
  };
  for (int group = 0; group < kGroupCount; ++group) {
    if (registers_.pending(group) && safe[group]) registers_.apply(group);
  }
}

void Model::offer_sense_set(uint64_t edge) {
  const PortSample* now = sample(edge);
  const PortSample* next = sample(edge + 1);
  if (now == nullptr || !now->isns_valid) return;
  const uint32_t active = next != nullptr ? next->ps_en : 0;
  if (sense_.offer(edge - 1, now->isns_sample, active, sense_config(registers_))) {
    protect_.sense_set(edge - 1, sense_.corrected());
  }
}

int Model::pending_allowed() const {
  bool others = false;
  for (int group = 0; group < kGroupCount; ++group) {
    if (group != kSenseGroup && registers_.pending(group)) others = true;
  }
  if (others) return kPendingOne;
  if (!registers_.pending(kSenseGroup)) return kPendingZero;

  // Definitely pending while a phase is active or the last set is being worked
  const PortSample* now = sample(stepping_edge_);
  const PortSample* ahead = sample(stepping_edge_ + 1);
  const uint64_t cycle = stepping_edge_ - 1;
  const bool active = (now != nullptr && now->ps_en != 0) || (ahead != nullptr && ahead->ps_en != 0);
  const bool working = sense_.any_accepted() && cycle <= sense_.last_accepted() + SenseModel::kIgnoreCycles;
  return active || working ? kPendingOne : kPendingZero | kPendingOne;
}

void Model::record_pending() {
  pending_history_.push_back(pending_allowed());
  while (pending_history_.size() > kReadWindow + 2) pending_history_.pop_front();
}

void Model::apb(uint64_t edge) {
  const PortSample* now = sample(edge);
  const bool access = now->psel && now->penable;
  if (now->psel && !now->penable) setup_edge_ = edge;
  if (!access) {
    access_cycles_ = 0;
    record_pending();
    return;
  }
  ++access_cycles_;
  if (!now->pready) {
    record_pending();
    return;
  }

  // A transfer whose setup phase fell in reset is outside the protocol
  if (setup_edge_ < release_edge_ || setup_edge_ == 0) {
    access_cycles_ = 0;
    if (skipped_transfers_++ == 0) {
      notes_.push_back(format("transfer at %03x completed at edge %llu had its setup phase while the core was in "
                              "reset; not scored",
                              now->paddr, ull(edge)));
    }
    return;
  }

  // A completed transfer, one wait state expected
  checks_.apb_protocol.score(access_cycles_ == 2, format("transfer at %03x ended after %d access cycles",
                                                          now->paddr, access_cycles_));
  access_cycles_ = 0;
  const uint32_t address = now->paddr & 0xFFF;
  if (now->pwrite) {
    const uint32_t rail_before = registers_.shadow(reg::kCtrl) & reg::kRailEnBit;
    const uint32_t ref_before = registers_.shadow(reg::kRefCfg);
    const bool error = registers_.write(address, now->pwdata, now->pstrb);
    if (address == reg::kCalCtrl && !error && (now->pwdata & reg::kCalStartBit) != 0 && (now->pstrb & 4u) != 0) {
      done_watch_.start_cause(edge, "START");
    }
    if (address == reg::kIrqStatus && !error && (now->pwdata & kIrqCalDoneBit) != 0 && (now->pstrb & 1u) != 0) {
      clear_irq_cal_done(edge);
    }
    if (registers_.commit_written()) {
      commit_edge_ = edge;
      registers_.clear_commit_written();
    }
    checks_.apb_error.score(now->pslverr == error, format("write %03x: pslverr %d, expected %d (setup at edge %llu, "
                                                           "%lld edges after the first functional edge)",
                                                           address, now->pslverr, error, ull(setup_edge_),
                                                           static_cast<long long>(setup_edge_ - release_edge_)));
    const uint32_t rail_after = registers_.shadow(reg::kCtrl) & reg::kRailEnBit;
    if (rail_after && !rail_before) {
      rail_enabled_ever_ = true;
      rail_enable_write_ = edge;
      if (rail_ == RailState::kOff) enter(RailState::kCalibrate, edge, "CTRL.RAIL_EN set");
    } else if (!rail_after && rail_before && rail_ != RailState::kLatched) {
      enter(RailState::kOff, edge, "CTRL.RAIL_EN cleared");
    }

    // FAULT_CLEAR takes a latched rail to OFF
    const bool fault_clear = address == reg::kCtrl && !error && (now->pwdata & reg::kFaultClearBit) != 0 &&
                             (now->pstrb & 1u) != 0;
    if (fault_clear) protect_.clear_restarts(edge);
    if (fault_clear && rail_ == RailState::kLatched) {
      enter(RailState::kOff, edge, "CTRL.FAULT_CLEAR");

      // OFF leaves for CALIBRATE while RAIL_EN stays set
      if (rail_after) enter(RailState::kCalibrate, edge, "CTRL.RAIL_EN still set");
    }
    if (((registers_.shadow(reg::kRefCfg) ^ ref_before) >> 16) != 0 && tick_locked_) {
      tick_locked_ = false;
      resync("tick", format("REF_CFG.TICK_DIV written at edge %llu; tick phase relearned", ull(edge)));
    }
  } else {
    const bool error = registers_.read_error(address);
    checks_.apb_error.score(now->pslverr == error, format("read %03x: pslverr %d, expected %d (setup at edge %llu, "
                                                           "%lld edges after the first functional edge)",
                                                           address, now->pslverr, error, ull(setup_edge_),
                                                           static_cast<long long>(setup_edge_ - release_edge_)));
    if (!error) check_read(edge, address, now->prdata);
  }
  record_pending();
}

void Model::check_read(uint64_t edge, uint32_t address, uint32_t data) {
  ++reads_seen_;
  uint32_t expected = 0;
  if (registers_.known_read(address, expected)) {
    checks_.apb_readback.score(data == expected, format("read %03x: %08x, expected %08x", address, data, expected));
    return;
  }
  const uint64_t from = edge > kReadWindow ? edge - kReadWindow : 0;
  auto any_cycle = [&](auto predicate) {
    for (uint64_t cycle = from; cycle < edge; ++cycle) {
      if (predicate(cycle)) return true;
    }
    return false;
  };

  if (address == reg::kStatus) {
    const bool pgood = (data >> 3) & 1u;
    checks_.apb_readback.score(any_cycle([&](uint64_t cycle) {
                                 const PortSample* out = sample(cycle + 1);
                                 return out != nullptr && out->pgood == pgood;
                               }),
                               format("STATUS.PGOOD %d at edge %llu disagrees with pgood_o", pgood, ull(edge)));
    const bool boost = (data >> 5) & 1u;
    checks_.status_boost.score(any_cycle([&](uint64_t cycle) { return (boost_history_.at(cycle + 1) != 0) == boost; }),
                               format("STATUS.BOOST %d at edge %llu, model %d", boost, ull(edge), loop_.boost()));
    const bool armed = (data >> 12) & 1u;
    checks_.status_boost_armed.score(
        any_cycle([&](uint64_t cycle) { return (boost_armed_history_.at(cycle + 1) != 0) == armed; }),
        format("STATUS.BOOST_ARMED %d at edge %llu, model %d", armed, ull(edge), loop_.boost_armed()));
    const uint32_t cal_done = (data >> 7) & 1u;
    checks_.status_cal_done.score(any_cycle([&](uint64_t cycle) {
                                    const uint32_t expected = cal_done_history_.at(cycle + 1);
                                    return expected == kCalDoneEither || expected == cal_done;
                                  }),
                                  format("STATUS.CAL_DONE %u at edge %llu, model %s (rail %s)", cal_done, ull(edge),
                                         cal_done_ == kCalDoneEither ? "either" : cal_done_ ? "1" : "0",
                                         rail_state_name(rail_)));
    const bool pending = (data >> 4) & 1u;
    const int wanted = pending ? kPendingOne : kPendingZero;
    bool agree = (pending_allowed() & wanted) != 0;
    for (int allowed : pending_history_) agree = agree || (allowed & wanted) != 0;
    checks_.commit_pending.score(agree, format("STATUS.COMMIT_PENDING %d at edge %llu, model %d (commit written at "
                                               "edge %llu, rail %s)",
                                               pending, ull(edge), registers_.any_pending(), ull(commit_edge_),
                                               rail_state_name(rail_)));

    // Restart counter; either value may show within a tick of the clear after WAIT_US in REGULATE
    const uint32_t restarts = (data >> 8) & 0xFu;
    const uint64_t tick_period = ((registers_.live(reg::kRefCfg) >> 16) & 0x1FF) + 1;
    const uint64_t clear_edge = protect_.regulate_clear_edge();
    checks_.restart_count.score(any_cycle([&](uint64_t cycle) {
                                  const bool near_clear = clear_edge != 0 && cycle + 1 + tick_period >= clear_edge &&
                                                          cycle + 1 <= clear_edge + tick_period;
                                  return protect_.restart_history().at(cycle + 1) == restarts ||
                                         (near_clear && (restarts == 0 ||
                                                         protect_.restart_history().at(clear_edge - 1) == restarts));
                                }),
                                format("STATUS.HICCUP_COUNT %u at edge %llu, model %d", restarts, ull(edge),
                                       protect_.restarts()));

    // Rail state, adopted where the model could not see the change
    const auto seen = static_cast<RailState>(data & 7u);
    const bool waiting = (rail_ == RailState::kFaultOff || rail_ == RailState::kHiccupWait) && !wait_predicted();
    const bool settled = edge >= rail_since_ + kReadWindow + 2;
    if (rail_ == RailState::kFault && (seen == RailState::kFaultOff || seen == RailState::kHiccupWait ||
                                       seen == RailState::kLatched)) {
      rail_ = seen;
    } else if (seen == RailState::kLatched && waiting) {
      // A SOFTSTART entry answered by a latch at once moves neither the code
      // nor the stages, so the read is the only sign of it
      resync("rail", format("STATUS shows LATCHED at edge %llu after %s", ull(edge), rail_state_name(rail_)));
      enter(RailState::kLatched, edge, "STATUS read");
    } else if (seen == RailState::kSoftstart &&
               (rail_ == RailState::kCalibrate || rail_ == RailState::kFault || waiting)) {
      // The end of calibration is not predicted, nor a wait whose ticks the
      // model could not count; the read shows the entry
      resync("rail", format("STATUS shows SOFTSTART at edge %llu", ull(edge)));
      enter(RailState::kSoftstart, edge, "STATUS read");
      release_known_ = false;
      held_samples_ = 0;
    } else if (settled && rail_ != RailState::kCalibrate) {
      const bool good = seen == rail_;
      checks_.status_rail_state.score(good, format("STATUS.RAIL_STATE %u at edge %llu, model %s", data & 7u, ull(edge),
                                                   rail_state_name(rail_)));
      if (!good) {
        resync("rail", format("adopted RAIL_STATE %u at edge %llu", data & 7u, ull(edge)));
        enter(seen, edge, "STATUS read");
      }
    }
    return;
  }
  if (address == reg::kIrqStatus) {
    const uint32_t seen = (data & kIrqCalDoneBit) != 0 ? 1u : 0u;
    checks_.irq_cal_done.score(any_cycle([&](uint64_t cycle) {
                                 const uint32_t expected = irq_cal_done_history_.at(cycle + 1);
                                 return expected == kCalDoneEither || expected == seen;
                               }),
                               format("IRQ_STATUS.CAL_DONE %u at edge %llu, model %s (rail %s)", seen, ull(edge),
                                      irq_cal_done_ == kCalDoneEither ? "either" : irq_cal_done_ ? "1" : "0",
                                      rail_state_name(rail_)));
    return;
  }
  if (address == reg::kRefStatus) {
    const uint32_t code = data & 0xFFF;
    checks_.apb_readback.score(any_cycle([&](uint64_t cycle) {
                                 const PortSample* out = sample(cycle + 1);
                                 return out != nullptr && out->dac_code == code;
                               }),
                               format("REF_STATUS.CODE %u at edge %llu disagrees with dac_ref_code_o", code, ull(edge)));

    // RAMPING only in REGULATE away from VID_TARGET, SS_DONE from VBOOT until the rail stops
    const bool ramping = (data >> 16) & 1u;
    const bool done = (data >> 17) & 1u;
    const bool ramping_good = any_cycle([&](uint64_t cycle) {
      const PortSample* out = sample(cycle + 1);
      return out != nullptr && (out->pgood && out->dac_code != vid_history_.at(cycle)) == ramping;
    });
    const bool done_good = any_cycle([&](uint64_t cycle) { return (ss_done_history_.at(cycle) != 0) == done; });
    checks_.ref_status.score(ramping_good && done_good,
                             format("REF_STATUS at edge %llu: RAMPING %d, SS_DONE %d, code %u, VID_TARGET %u, rail %s",
                                    ull(edge), ramping, done, code, vid_history_.at(edge - 1), rail_state_name(rail_)));
    return;
  }
  if (address == reg::kTonStatus) {
    const uint32_t vin = (data >> 16) & 0xFFF;
    const int base = static_cast<int>(data & 0x1FFF);
    const bool vin_good = any_cycle([&](uint64_t cycle) { return vin_history_.at(cycle) == vin; });
    const uint64_t last = edge - 1;
    const uint64_t first = last > static_cast<uint64_t>(kBaseTonWindow) ? last - kBaseTonWindow : 0;
    const auto candidates = base_ton_candidates(ref_history_, tsw_history_, vin_history_, min_on_history_, first, last);
    const bool base_good = candidates.count(base) != 0;
    checks_.ton_status.score(vin_good && base_good,
                             format("TON_STATUS at edge %llu: BASE_TON %d (%zu candidates, first %d), VIN_AVG %u "
                                    "(model %u)",
                                    ull(edge), base, candidates.size(), candidates.empty() ? -1 : *candidates.begin(),
                                    vin, vin_avg_));
    return;
  }
  if (address == reg::kPhaseState) {
    follow_phase_state(edge, data);
    return;
  }
  if (address == reg::kLogEntry) {
    follow_log_entry(edge, data);
    const bool valid = (data >> 31) & 1u;
    if (!valid) checks_.cause_log.score(data == 0, format("LOG_ENTRY %08x at edge %llu without VALID", data, ull(edge)));
    if (valid && static_cast<int>(data & 3u) == kSourceRail) check_rail_entry(edge, data);
    return;
  }
  if (address == reg::kCalStatus) {
    // A phase line's ring runs for its whole attempt, so each BUSY bit must
    // match its ring within a few cycles. DONE needs no line busy and a
    // finished attempt since reset, and a read with no line busy after the
    // first attempt is judged later from the retries that follow it.
    const uint32_t busy = data & 0x1FF;
    const bool done = (data >> 15) & 1u;
    bool rings_agree = true;
    for (int line = 0; line < kNumPhases; ++line) {
      bool seen = false;
      for (uint64_t cycle = from; cycle < edge + kBusySlack && !seen; ++cycle) {
        const PortSample* out = sample(cycle + 1);
        seen = out != nullptr && bit(out->ring_en, line) == bit(busy, line);
      }
      rings_agree = rings_agree && seen;
    }
    const bool finished = first_attempt_end_ != 0 && first_attempt_end_ + kReadWindow < edge;
    const bool done_good = done ? busy == 0 && first_attempt_end_ != 0 : true;
    if (busy == 0 && (done || finished)) done_watch_.read(edge, from, done);
    checks_.cal_status.score(rings_agree && done_good,
                             format("CAL_STATUS at edge %llu: BUSY %03x, DONE %d (first attempt ended at %llu)",
                                    ull(edge), busy, done, ull(first_attempt_end_)));
    return;
  }
  if (address >= reg::kTelPhase0 && address <= reg::kTelTotal) {
    // The total registers at v+13; a filtered phase current is recorded there
    // too but may show from the cycle after its correction, v+5 at the earliest
    const bool total = address == reg::kTelTotal;
    const int phase = static_cast<int>((address - reg::kTelPhase0) / 4);
    const int bits = total ? 16 : 12;
    const int shift = 32 - bits;
    const int current = static_cast<int32_t>(data << shift) >> shift;
    const uint64_t oldest = edge > kReadWindow + SenseModel::kTotalEdge ? edge - kReadWindow - SenseModel::kTotalEdge : 0;
    const ValueHistory& history = total ? sense_.total_history() : sense_.filtered_history(phase);
    bool good = false;
    const uint64_t newest = edge - 1 + (total ? 0 : SenseModel::kTotalEdge - SenseModel::kLimitEdge - 1);
    for (uint32_t value : history.in_window(oldest, newest)) good = good || static_cast<int32_t>(value) == current;
    checks_.telemetry.score(good, format("%s at edge %llu: CURRENT %d, model %d", total ? "TEL_TOTAL" : "TEL_PHASE",
                                         ull(edge), current,
                                         static_cast<int32_t>(history.at(edge - 1))));
    return;
  }
  if (address >= reg::kCalTable0 && address < reg::kCalTable0 + 4 * kNumLines) {
    const int line = static_cast<int>((address - reg::kCalTable0) / 4);
    table_reads_[line] = {edge, data};
    table_valid_[line] = true;
    check_cal_pair(line);
    return;
  }
  if (address >= reg::kCalCount0 && address < reg::kCalCount0 + 4 * kNumLines) {
    const int line = static_cast<int>((address - reg::kCalCount0) / 4);
    count_reads_[line] = {edge, data};
    count_valid_[line] = true;
    check_cal_pair(line);
  }
}

void Model::check_cal_pair(int line) {
  if (!table_valid_[line] || !count_valid_[line]) return;
  const uint64_t first = std::min(table_reads_[line].first, count_reads_[line].first);
  if (ring_activity_[line] >= first) return;
  table_valid_[line] = count_valid_[line] = false;

  const uint32_t table = table_reads_[line].second;
  const uint32_t counts = count_reads_[line].second;
  const uint32_t target_word = registers_.live(reg::kCalTarget);
  const int target = static_cast<int>(target_word & 0x1FFF);
  const int bracket = static_cast<int>((target_word >> 16) & 0xFF);
  const int cause = static_cast<int>((table >> 8) & 0xF);
  const int retries = static_cast<int>((table >> 12) & 0x3);
  const bool passed = (table >> 16) & 1u;
  const bool gave_up = (table >> 17) & 1u;
  const int count_k = static_cast<int>(counts & 0x1FFF);
  const int count_k1 = static_cast<int>((counts >> 16) & 0x1FFF);
  if (passed) {
    const int distance = std::min(std::abs(count_k - target), std::abs(count_k1 - target));
    checks_.sar_bracket.score(count_k >= target - 1 && count_k1 <= target && distance <= bracket,
                              format("line %d passed with code %u: count(k) %d, count(k+1) %d, target %d, limit %d",
                                     line, table & 0x3F, count_k, count_k1, target, bracket));
  } else if (retries > 0 || gave_up) {
    checks_.sar_bracket.score(cause >= 1 && cause <= 6,
                              format("line %d failed (retries %d, gave up %d) with cause %d", line, retries, gave_up,
                                     cause));
  }
}

// Rail and reference code

uint32_t Model::tick_step(uint32_t code) const {
  const uint32_t ref_cfg = registers_.live(reg::kRefCfg);
  const uint32_t vboot = registers_.live(reg::kVboot) & 0xFFF;
  const uint32_t target = registers_.live(reg::kVidTarget) & 0xFFF;
  if (rail_ == RailState::kSoftstart) return std::min(code + (ref_cfg & 0xFF), vboot);
  const uint32_t slew = (ref_cfg >> 8) & 0xFF;
  if (code < target) return std::min(code + slew, target);
  if (code > target) return code > slew ? std::max(code - slew, target) : target;
  return code;
}

void Model::enter(RailState state, uint64_t cycle, const char* why) {
  if (state == rail_) return;
  if (state == RailState::kOff || state == RailState::kLatched || rail_ == RailState::kOff) done_watch_.drop(cycle);
  if (state == RailState::kCalibrate) done_watch_.start_cause(cycle, "startup");
  if (state == RailState::kFaultOff || state == RailState::kHiccupWait) done_watch_.halt(cycle);
  progress(format("cycle %llu: rail %s -> %s (%s)", ull(cycle), rail_state_name(rail_), rail_state_name(state), why));
  const bool fault_state =
      state == RailState::kFaultOff || state == RailState::kHiccupWait || state == RailState::kLatched;
  if (!fault_state) protect_.leave_fault_states();
  if (state == RailState::kOff) protect_.clear_restarts(cycle);
  if (state == RailState::kSoftstart) {
    softstart_exact_ = false;
    softstart_counted_ = false;
  }

  // CAL_DONE holds from the end of the startup calibration to the next OFF,
  // and the interrupt sets once at that end
  if (state == RailState::kOff) {
    set_cal_done(cycle, 0, irq_cal_done_);
  } else if (state == RailState::kCalibrate) {
    irq_cleared_in_calibrate_ = false;
    set_cal_done(cycle, kCalDoneEither, irq_cal_done_ == 1 ? 1 : kCalDoneEither);
  } else if (state == RailState::kSoftstart && rail_ == RailState::kCalibrate) {
    set_cal_done(cycle, 1, irq_cleared_in_calibrate_ ? kCalDoneEither : 1);
  }
  rail_ = state;
  rail_since_ = cycle;
  if (state == RailState::kSoftstart) {
    code_ = 0;
    release_due_ = false;
    release_scored_ = false;
  }
  if (state == RailState::kRegulate) {
    regulated_ever_ = true;
    pgood_entry_open_ = true;
  }
}

void Model::set_cal_done(uint64_t cycle, uint32_t status, uint32_t irq) {
  cal_done_ = status;
  irq_cal_done_ = irq;
  cal_done_history_.record(cycle, status);
  irq_cal_done_history_.record(cycle, irq);
}

// A clear during CALIBRATE may come before or after the end, which sets the bit again
void Model::clear_irq_cal_done(uint64_t edge) {
  if (rail_ == RailState::kCalibrate) {
    irq_cleared_in_calibrate_ = true;
    set_cal_done(edge, cal_done_, kCalDoneEither);
  } else {
    set_cal_done(edge, cal_done_, 0);
  }
}

void Model::track_rail(uint64_t edge) {
  const PortSample* now = sample(edge);
  const uint64_t cycle = edge - 1;
  const uint32_t dac = now->dac_code;
  const bool stages = now->ps_en != 0;
  const uint32_t tick_div = (registers_.live(reg::kRefCfg) >> 16) & 0x1FF;
  const uint32_t vboot = registers_.live(reg::kVboot) & 0xFFF;
  const bool settled = cycle >= rail_since_ + kSettleCycles;

  const bool tick_now = tick_locked_ && cycle == next_tick_;
  if (tick_now) next_tick_ += tick_div + 1;
  tick_now_ = tick_now;

  // Leaving a stopped state shows as a code step or enabled stages
  const bool waiting = rail_ == RailState::kFaultOff || rail_ == RailState::kHiccupWait;
  const bool stopped = rail_ == RailState::kCalibrate || rail_ == RailState::kFault || (waiting && settled);
  if (stopped && (dac != 0 || stages)) {
    if (wait_predicted() && settled) {
      checks_.protection.miss(format("cycle %llu: %s left early (%s), wait of %s not over", ull(cycle),
                                     rail_state_name(rail_), stages ? "stages on" : "code step",
                                     rail_state_name(rail_)));
    }
    resync("rail", format("SOFTSTART seen in cycle %llu (%s)", ull(cycle), stages ? "stages on" : "code step"));
    enter(RailState::kSoftstart, cycle, "observed");
    release_known_ = false;
    held_samples_ = 0;
    if (stages) release_scored_ = true;
  }

  // Follow a protection response, which the model does not predict. A rail
  // that drops its code and its stages has left for a fault state, and the
  // STATUS reads then name it.
  const bool started = rail_ == RailState::kSoftstart || rail_ == RailState::kRegulate;
  const PortSample* ahead = sample(edge + 1);
  const bool stages_down = !stages || (ahead != nullptr && ahead->ps_en == 0);
  if (started && dac == 0 && code_ != 0 && stages_down && settled) {
    if (rail_ == RailState::kRegulate || softstart_exact_) {
      checks_.protection.miss(format("cycle %llu: code and stages down in %s with no response predicted", ull(cycle),
                                     rail_state_name(rail_)));
    }
    resync("rail", format("left %s in cycle %llu, code and stages down", rail_state_name(rail_), ull(cycle)));
    enter(RailState::kFault, cycle, "code and stages down");
  }

  switch (rail_) {
    case RailState::kSoftstart:
    case RailState::kRegulate: {
      if (tick_now) code_ = tick_step(code_);
      if (!tick_locked_) {
        if (dac != code_) {
          checks_.dac_code.score(dac == tick_step(code_), format("first step in cycle %llu: %u -> %u, expected %u",
                                                                 ull(cycle), code_, dac, tick_step(code_)));
          tick_locked_ = true;
          next_tick_ = cycle + tick_div + 1;
          code_ = dac;
        }
      } else {
        const bool good = checks_.dac_code.score(dac == code_, format("cycle %llu (%s): dac %u, expected %u",
                                                                      ull(cycle), rail_state_name(rail_), dac, code_));
        if (!good) {
          resync("code", format("dac %u adopted in cycle %llu", dac, ull(cycle)));
          code_ = dac;
          next_tick_ = cycle + tick_div + 1;
        }
      }
      break;
    }
    default:
      if (settled) {
        checks_.dac_code.score(dac == 0, format("cycle %llu (%s): dac %u, expected 0", ull(cycle),
                                               rail_state_name(rail_), dac));
        checks_.stages_off.score(!stages && now->pwm == 0,
                                 format("cycle %llu (%s): ps_en %02x pwm %02x", ull(cycle), rail_state_name(rail_),
                                        now->ps_en, now->pwm));
        checks_.pgood.score(!now->pgood, format("cycle %llu (%s): pgood high", ull(cycle), rail_state_name(rail_)));
      }
      code_ = 0;
      break;
  }

  // Soft-start: stages held until a sample that is not negative or VBOOT
  if (rail_ == RailState::kSoftstart) {
    // The entry was seen late: the hold counts as known once two negative
    // samples have passed with the stages still off
    if (!release_known_ && !stages && now->adc_valid && now->adc_sample < 0 && ++held_samples_ >= kHeldSamples) {
      release_known_ = true;
    }
    if (!release_due_ && release_known_) {
      const bool sample_ok = now->adc_valid && now->adc_sample >= 0;
      if (sample_ok || code_ == vboot) {
        release_due_ = true;
        release_due_cycle_ = edge;
      }
    }
    if (!release_scored_ && release_known_) {
      if (stages && !stages_before_) {
        release_scored_ = true;
        checks_.softstart_release.score(release_due_, format("stages enabled in cycle %llu before the release",
                                                             ull(cycle)));
      } else if (release_due_ && !stages && cycle > release_due_cycle_ + kReleaseSlack) {
        release_scored_ = true;
        checks_.softstart_release.score(false, format("stages still held in cycle %llu, release due at edge %llu",
                                                      ull(cycle), ull(release_due_cycle_)));
      }
    }
    if (settled) checks_.pgood.score(!now->pgood, format("cycle %llu (SOFTSTART): pgood high", ull(cycle)));
    if (code_ == vboot && tick_locked_) enter(RailState::kRegulate, cycle, "code reached VBOOT");
  } else if (rail_ == RailState::kRegulate) {
    if (pgood_entry_open_) {
      if (now->pgood) {
        pgood_entry_open_ = false;
        checks_.pgood.score(true);
      } else if (cycle > rail_since_ + kPgoodSlack) {
        pgood_entry_open_ = false;
        checks_.pgood.score(false, format("pgood not high by cycle %llu after REGULATE", ull(cycle)));
      }
    } else if (!now->pgood) {
      checks_.protection.miss(format("cycle %llu: power good fell in REGULATE with no response predicted", ull(cycle)));
      enter(RailState::kFault, cycle, "power good fell");
      resync("rail", format("left REGULATE in cycle %llu", ull(cycle)));
    } else {
      checks_.pgood.score(true);
    }
  }
  // SS_DONE from the cycle the soft-start code reaches VBOOT
  const bool in_service = rail_ == RailState::kSoftstart || rail_ == RailState::kRegulate;
  ss_done_ = in_service && (ss_done_ || rail_ == RailState::kRegulate || dac == vboot);
  ss_done_history_.record(cycle, ss_done_ ? 1u : 0u);
  stages_before_ = stages;
}

// Protection

bool Model::wait_predicted() const {
  const FaultState state = protect_.state();
  return (state == FaultState::kFaultOff || state == FaultState::kHiccupWait) && protect_.wait_known();
}

void Model::protect(uint64_t edge) {
  const PortSample* now = sample(edge);
  const uint64_t cycle = edge - 1;

  // Place a soft-start entry answered at once
  if (rail_ == RailState::kCalibrate) softstart_answered(edge);

  // Rail of cycle t; a soft-start entry seen only at the ports is not timed exactly
  ProtectCycle rail;
  rail.cycle = cycle;
  rail.softstart = rail_ == RailState::kSoftstart;
  rail.untimed = rail.softstart && !softstart_exact_ && !softstart_counted_;
  if (rail.softstart) softstart_counted_ = true;
  rail.regulate = now->pgood && (rail_ == RailState::kRegulate || rail_ == RailState::kSoftstart);
  rail.hold = rail_ == RailState::kSoftstart && !(release_due_ && edge > release_due_cycle_);
  rail.tick_known = tick_locked_;
  rail.tick = tick_now_;
  const ProtectEvent event = protect_.step(rail, protect_config(registers_));
  if (event.kind == ProtectEvent::kNone) return;

  // Leave FAULT_OFF or HICCUP_WAIT at this edge
  if (event.kind == ProtectEvent::kRestart) {
    if (!wait_predicted() && rail_ != RailState::kFaultOff && rail_ != RailState::kHiccupWait) return;
    enter(RailState::kSoftstart, edge, "wait over");
    softstart_exact_ = true;
    release_known_ = true;
    held_samples_ = 0;
    return;
  }

  // A response: its entries, and the fault state from this edge
  for (const RailLogEntry& entry : event.entries) {
    rail_entries_.push_back(entry);
    while (rail_entries_.size() > 64) rail_entries_.pop_front();
  }
  if (event.state == FaultState::kNone) return;
  check_response(cycle, event.condition);
  const RailState next = event.state == FaultState::kLatched  ? RailState::kLatched
                         : event.state == FaultState::kFaultOff ? RailState::kFaultOff
                                                                : RailState::kHiccupWait;
  enter(next, edge, event.at_bound ? "restart bound" : "protection response");
}

// A condition present when calibration ends rises in the first SOFTSTART
// cycle F and is answered at edge F+1, before the code steps or the stages
// are released. The rise of fault_alert_o in cycle F+1 is then the only sign
// at the ports, so F is taken from it. This works only while the cause log is
// empty, because fault_alert_o is already high otherwise, and the rail is then
// left to the STATUS reads. A calibration failure entry that raises
// fault_alert_o in the same cycle as a flagged condition cannot be told apart.
void Model::softstart_answered(uint64_t edge) {
  const PortSample* now = sample(edge);
  const PortSample* before = sample(edge - 1);
  if (now == nullptr || before == nullptr || edge < 3 || !now->fault_alert || before->fault_alert) return;
  const uint64_t rise = edge - 2;

  // Step the first SOFTSTART cycle, hold on
  ProtectCycle rail;
  rail.cycle = rise;
  rail.softstart = true;
  rail.hold = true;
  rail.tick_known = tick_locked_;
  const ProtectEvent event = protect_.step(rail, protect_config(registers_));

  // Leave a log-only answer to the stage release seen at the ports, since the
  // rail stays in SOFTSTART and the release is timed from there
  if (event.kind != ProtectEvent::kResponse || event.state == FaultState::kNone) return;

  // Enter SOFTSTART at edge F, and take the response
  resync("rail", format("fault_alert rose in cycle %llu with a condition in CALIBRATE", ull(edge - 1)));
  enter(RailState::kSoftstart, rise, "answered at entry");
  softstart_exact_ = true;
  softstart_counted_ = true;
  release_known_ = true;
  held_samples_ = 0;
  for (const RailLogEntry& entry : event.entries) {
    rail_entries_.push_back(entry);
    while (rail_entries_.size() > 64) rail_entries_.pop_front();
  }
  check_response(rise, event.condition);
  const RailState next = event.state == FaultState::kLatched  ? RailState::kLatched
                         : event.state == FaultState::kFaultOff ? RailState::kFaultOff
                                                                : RailState::kHiccupWait;
  enter(next, rise + 1, event.at_bound ? "restart bound" : "protection response");
}

// The state changes at edge F+1, and the stages fall at edge F+2
void Model::check_response(uint64_t rise, int condition) {
  const PortSample* before = sample(rise + 1);
  const PortSample* entered = sample(rise + 2);
  const PortSample* down = sample(rise + 3);
  if (before == nullptr || entered == nullptr || down == nullptr) return;
  const bool state_good = !entered->pgood && entered->fault_alert;
  const bool stages_good = down->ps_en == 0 && down->pwm == 0 && (before->ps_en == 0 || entered->ps_en != 0);
  checks_.protection.score(state_good && stages_good,
                           format("cause %d raised in cycle %llu: in cycle F+1 pgood %d alert %d ps_en %02x, in cycle "
                                  "F+2 ps_en %02x pwm %02x (ps_en %02x in cycle F)",
                                  kFirstProtectCause + condition, ull(rise), entered->pgood, entered->fault_alert,
                                  entered->ps_en, down->ps_en, down->pwm, before->ps_en));
}

// A rail entry in the log must be one that the model raised at least three cycles before
void Model::check_rail_entry(uint64_t edge, uint32_t data) {
  const int index = static_cast<int>((data >> 4) & 0xFu);
  const int cause = static_cast<int>((data >> 8) & 0xFu);
  const int action = static_cast<int>((data >> 12) & 7u);
  const int repeats = static_cast<int>((data >> 16) & 0xFFu);
  bool found = false;
  for (const RailLogEntry& entry : rail_entries_) {
    found = found || (entry.cause == cause && (entry.index == index || entry.index < 0) && entry.action == action &&
                      entry.repeats == repeats && entry.raised + 3 <= edge);
  }
  checks_.cause_log.score(found, format("LOG_ENTRY %08x at edge %llu: rail cause %d, index %d, action %d, repeats %d "
                                        "matches no predicted entry (%zu predicted)",
                                        data, ull(edge), cause, index, action, repeats, rail_entries_.size()));
}

// Pulse scoring

void Model::score_pulses(uint64_t edge) {
  for (int phase = 0; phase < kNumPhases; ++phase) {
    for (auto& pulse : history_[phase]) {
      if (pulse.scored || pulse.close_cycle + 2 > edge) continue;
      pulse.scored = true;
      score_pulse(pulse);
    }
  }
}

void Model::score_pulse(const SeenPulse& pulse) {
  const int phase = pulse.phase;
  const uint64_t start = pulse.start;
  if (pulse.cut_by_reset || pulse.cut_by_stage || start < 2 || pulse.count < 0) return;

  // Take BASE_TON from S-48 to S-1, and B, O and MIN_ON from S-2
  const uint32_t min_on = std::max<uint32_t>(min_on_history_.at(start - 2), kMinOnFloor);
  const int offset = static_cast<int>(offset_history_[phase].at(start - 2));
  const int balance = sense_.balance_at(phase, start - 2);
  const uint64_t first = start > static_cast<uint64_t>(kBaseTonWindow) ? start - kBaseTonWindow : 0;
  const auto bases = base_ton_candidates(ref_history_, tsw_history_, vin_history_, min_on_history_, first, start - 1);

  // Count and tap against every base the window allows
  const int seen_fine = pulse.count * kFinePerCycle + static_cast<int>(pulse.tap_at_start);
  bool match = false;
  for (int base : bases) {
    const PhaseOnTime on_time = phase_on_time(base, balance, offset, min_on, pulse.fine);
    match = match || (pulse.fine ? on_time.fine_lsb == seen_fine : on_time.count == pulse.count);
  }
  if (!bases.empty()) {
    last_predicted_ton_[phase] = phase_on_time(*bases.begin(), balance, offset, min_on, pulse.fine).fine_lsb;
  }
  checks_.pulse_ton.score(match, format("phase %d start %llu %s: C=%d k=%u, BASE_TON candidates %zu from %d, offset %d, "
                                        "MIN_ON %u, balance %d",
                                        phase, ull(start), pulse.fine ? "fine" : "coarse", pulse.count,
                                        pulse.tap_at_start, bases.size(), bases.empty() ? -1 : *bases.begin(), offset,
                                        min_on, balance));

  // Against Vref / Vin x Tsw in double precision, clamped as the design clamps
  const double floor = static_cast<double>(min_on) * kFinePerCycle;
  const double seen = pulse.fine ? seen_fine : pulse.count * kFinePerCycle;
  const double allowance = kFormulaToleranceLsb + (pulse.fine ? 0.0 : kFinePerCycle / 2.0);
  bool near = false;
  double best = 1e9;
  for (uint32_t code : ref_history_.in_window(first, start - 1)) {
    for (uint32_t tsw : tsw_history_.in_window(first, start - 1)) {
      for (uint32_t vin : vin_history_.in_window(first, start - 1)) {
        const double base = std::clamp(base_ton_ideal(code, tsw, vin), floor, static_cast<double>(kTonMax));
        const double commanded = std::clamp(base + balance - (pulse.fine ? offset : 0), floor,
                                            static_cast<double>(kTonMax));
        const bool capped = !pulse.fine && pulse.count == kCoarseMax && commanded >= kCoarseMax * kFinePerCycle;
        const double error = seen - commanded;
        best = std::min(best, std::fabs(error));
        near = near || std::fabs(error) <= allowance || capped;
      }
    }
  }
  checks_.ton_formula.score(near, format("phase %d start %llu: on-time %.0f LSB is %.3f LSB from the formula "
                                         "(allowed %.3f, balance %d, offset %d)",
                                         phase, ull(start), seen, best, allowance, balance,
                                         pulse.fine ? offset : 0));

  // Shape of the pulse
  const uint64_t count = static_cast<uint64_t>(pulse.count);
  const uint64_t width = pulse.fall_seen ? pulse.fall_ps - pulse.rise_ps : 0;
  const bool bounded = pulse.ended && pulse.end <= start + count + kMaxOverrunEdges && pulse.extra_rises == 0 &&
                       (!pulse.fall_seen || width <= (count + kMaxOverrunEdges) * static_cast<uint64_t>(kCyclePs));
  checks_.pulse_bound.score(bounded, format("phase %d start %llu: C=%d, pwm low from cycle %llu, width %llu ps, "
                                            "%d extra rises",
                                            phase, ull(start), pulse.count, ull(pulse.end), ull(width),
                                            pulse.extra_rises));
  if (pulse.fine) {
    checks_.pulse_tap.score(pulse.tap_at_launch == pulse.tap_at_start,
                            format("phase %d start %llu: tap %u at the start, %u at the launch", phase, ull(start),
                                   pulse.tap_at_start, pulse.tap_at_launch));
    checks_.launch_shape.score(pulse.launch_cycles == kLaunchHoldEdges && !pulse.launch_split,
                               format("phase %d start %llu: launch high %d cycles", phase, ull(start),
                                      pulse.launch_cycles));
  }
  if (pulse.coarse_at_start && !attempt_between(phase, coarse_since_[phase], start)) {
    checks_.bad_pulse_mode.score(!pulse.fine, format("phase %d start %llu launched after two bad pulses with no "
                                                     "attempt ended since",
                                                     phase, ull(start)));
  }

  // Measured width against the line, where the bench gives its timing
  if (pulse.fall_seen && !pulse.fine) {
    checks_.pwm_width.score(width == count * static_cast<uint64_t>(kCyclePs),
                            format("phase %d start %llu coarse C=%d: width %llu ps", phase, ull(start), pulse.count,
                                   ull(width)));
  } else if (pulse.fall_seen && options_.eop_delay_ps) {
    const double delay = options_.eop_delay_ps(phase, static_cast<int>(pulse.tap_at_start),
                                               static_cast<int>(pulse.trim_at_start),
                                               static_cast<uint64_t>(pulse.launch * kCyclePs));
    const double expected = std::min(count * kCyclePs + delay, (count + kMaxOverrunEdges) * kCyclePs);
    checks_.pwm_width.score(std::fabs(static_cast<double>(width) - expected) <= options_.width_tolerance_ps,
                            format("phase %d start %llu fine C=%d k=%u: width %llu ps, line gives %.1f ps", phase,
                                   ull(start), pulse.count, pulse.tap_at_start, ull(width), expected));
  }

  // Off-time since the previous pulse of the phase
  const SeenPulse* previous = nullptr;
  for (const auto& other : history_[phase]) {
    if (other.start < start && other.count >= 0 && !other.cut_by_reset) previous = &other;
  }
  if (previous != nullptr) {
    const uint32_t min_off = std::max<uint32_t>(min_off_history_.at(start - 2), kMinOffFloor);
    checks_.min_off.score(start >= previous->done() + min_off,
                          format("phase %d start %llu: previous done at %llu, MIN_OFF %u", phase, ull(start),
                                 ull(previous->done()), min_off));
  }
  checks_.trim_handoff.score(!pulse.trim_moved || !pulse.launched, pulse.trim_detail);
  ++pulses_scored_;
}

// Report

void Model::score_done(bool final) {
  const uint64_t seen_until = samples_.empty() ? 0 : first_sample_ + samples_.size() - 1;
  for (const DoneWatch::Verdict& verdict : done_watch_.resolve(seen_until, stepping_edge_, final)) {
    checks_.cal_status.score(verdict.good, verdict.detail);
  }
}

int Model::report(std::ostream& out) {
  resolve_spacing(0, true);
  score_done(true);

  // Launches with no later PHASE_STATE read are judged on the attempts alone
  for (int phase = 0; phase < kNumPhases; ++phase) {
    launches_unread_ += held_launches_[phase].size();
    while (!held_launches_[phase].empty()) {
      const HeldLaunch launch = held_launches_[phase].front();
      held_launches_[phase].pop_front();
      checks_.timing_mode.score(attempt_between(phase, coarse_since_[phase], launch.start),
                                format("phase %d launch in cycle %llu in coarse-only mode with no attempt ended since "
                                       "cycle %llu and no later PHASE_STATE read",
                                       phase, ull(launch.launch), ull(coarse_since_[phase])));
    }
  }
  if (launches_held_ > 0) {
    out << "reference model: " << launches_held_ << " launches in coarse-only mode held for a PHASE_STATE read, "
        << launches_unread_ << " of them judged without one\n";
  }
  out << "reference model: " << edges_stepped_ << " edges stepped, " << pulses_scored_ << " pulses scored, "
      << "largest sample-to-PWM latency " << max_latency_ << " cycles\n";
  out << "reference model: the last " << options_.lookahead << " edges before the report are not stepped\n";

  // Checks that the run's activity makes required
  std::set<std::string> required = {"apb_protocol", "apb_error", "reset_values"};
  if (reads_seen_ > 0) required.insert("apb_readback");
  if (rail_enabled_ever_) required.insert({"dac_code", "stages_off"});
  if (!options_.enable_tracking || (!options_.enable_shedding && regulated_ever_)) required.insert("parameters");
  if (interleave_possible_) required.insert("interleave");
  if (regulated_ever_) {
    required.insert({"pgood", "start_edge", "start_phase", "pulse_ton", "ton_formula", "pulse_bound", "min_off",
                     "trim_handoff", "sample_latency"});
  }
  if (launches_seen_ > 0) required.insert({"launch_shape", "launch_fine_only", "pulse_tap"});
  if (coarse_seen_ > 0 || (launches_seen_ > 0 && options_.eop_delay_ps)) required.insert("pwm_width");

  int misses = 0;
  const Check* all[] = {&checks_.apb_protocol, &checks_.apb_error,        &checks_.apb_readback,
                        &checks_.commit_pending, &checks_.reset_values,   &checks_.dac_code,
                        &checks_.pgood,         &checks_.stages_off,      &checks_.softstart_release,
                        &checks_.status_rail_state, &checks_.start_edge,  &checks_.start_phase,
                        &checks_.interleave,
                        &checks_.sample_latency, &checks_.pulse_ton,      &checks_.ton_formula,
                        &checks_.ton_status,    &checks_.pulse_tap,       &checks_.pulse_bound,
                        &checks_.launch_shape,  &checks_.launch_fine_only, &checks_.min_off,
                        &checks_.trim_handoff,  &checks_.trim_step,       &checks_.stage_cut,
                        &checks_.pwm_width,     &checks_.bad_pulse_mode,  &checks_.timing_mode,
                        &checks_.sar_bracket,
                        &checks_.tap_hold,      &checks_.ref_status,      &checks_.telemetry,
                        &checks_.cal_status,    &checks_.parameters,      &checks_.cause_log,
                        &checks_.shed_decision, &checks_.status_boost, &checks_.status_boost_armed,
                        &checks_.protection,    &checks_.restart_count,   &checks_.status_cal_done,
                        &checks_.irq_cal_done,    &checks_.fine_return};
  for (const Check* check : all) {
    const bool needed = required.count(check->name()) != 0;
    if (check->scored() == 0 && check->misses() == 0 && !needed) {
      out << "---- " << check->name() << ": nothing to score in this run\n";
      continue;
    }
    check->print(out);
    misses += static_cast<int>(check->misses());
    if (check->scored() == 0 && needed) ++misses;
  }
  for (const auto& [kind, count] : resyncs_) {
    out << "reference model: resynchronized " << kind << " " << count << " times\n";
  }
  if (skipped_transfers_ > 0) {
    out << "reference model: " << skipped_transfers_ << " transfers began in reset and were not scored\n";
  }
  for (const auto& note : notes_) out << "    note: " << note << "\n";
  return misses;
}

}  // namespace mrt
