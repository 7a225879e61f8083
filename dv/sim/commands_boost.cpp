// Boost through a load step

#include <algorithm>
#include <array>
#include <cmath>
#include <iostream>
#include <map>
#include <string>
#include <vector>

#include "commands.h"
#include "session.h"

namespace mrt::sim {

namespace {

constexpr uint64_t kPsPerUs = 1000000;
constexpr uint64_t kPollPs = 2 * kPsPerUs;
constexpr uint64_t kStatusLeadPs = 5 * kPsPerUs;
constexpr uint64_t kStatusSpanPs = 40 * kPsPerUs;
constexpr uint64_t kTailPs = 100 * kPsPerUs;
constexpr uint64_t kReadSlackEdges = 4;

// Bench figures: the specification bounds neither the return of a shed phase
// under boost nor the edge at which a boost pick shows as a pulse
constexpr uint64_t kAddBudgetPs = 20 * kPsPerUs;
constexpr uint64_t kPickToPulseEdges = 4;

// Sweep limits: boost may add at most 2 mV to either peak, and where a cut is
// asked for it must take a third off the undershoot
constexpr double kSweepMarginV = 2e-3;
constexpr double kCutFraction = 2.0 / 3.0;
constexpr int kSourceRail = 2;

uint64_t to_ps(double seconds) { return static_cast<uint64_t>(std::llround(seconds * 1e12)); }

bool bit(uint32_t word, int index) { return ((word >> index) & 1u) != 0; }

struct BoostChange {
  uint64_t edge = 0;
  bool high = false;
  int error = 0;
  uint32_t stages = 0;
};

struct ErrorSample {
  uint64_t edge = 0;
  int error = 0;
  bool boost = false;
};

// Sense correction and the limits that hold a phase's start
struct SenseLimits {
  std::array<int64_t, kNumPhases> offset{};
  std::array<int64_t, kNumPhases> gain{};
  bool valley_enable = false;
  int64_t valley_limit = 0;
  int64_t overcurrent_limit = 0;
};

constexpr uint64_t kIsnsMinSpacing = 27;
constexpr int kCorrectionShift = 11;

struct StatusRead {
  uint64_t edge = 0;
  bool boost = false;
  bool armed = false;
};

// Boost as the specification gives it, from the error samples at the ports:
// set when e > ON while armed and cleared when e < OFF at the edge after a
// sample registers, and cleared at any edge outside REGULATE or with EN low.
// A sample below -ON disarms it until (SETTLE + 4) x 16 samples in a row with
// boost low have been within the smaller of ON and OFF of the reference, and
// so does a sample under boost that rises past the setting sample's e + ON.
class BoostWatch : public PortObserver {
 public:
  BoostWatch(int on, int off, int settle, bool enable) : on_(on), off_(off), settle_(settle), enable_(enable) {}

  void set_sense(const SenseLimits& sense) { sense_ = sense; }

  void on_edge(const PortSample& sample) override {
    steps_.push_back({sample.cycle, sample.rst_n && sample.cycle != 0, sample.pgood, sample.adc_valid,
                      sample.adc_sample, static_cast<uint32_t>(sample.ps_en)});
    if (!sample.rst_n || sample.cycle == 0) return;
    const uint64_t edge = sample.cycle;
    if (stages_.empty() || stages_.back().second != sample.ps_en) stages_.push_back({edge - 1, sample.ps_en});

    // A phase over its valley or overcurrent limit is held from edge v+4+p
    // of the set accepted in cycle v
    if (sample.isns_valid && (last_set_ == 0 || sample.cycle >= last_set_ + kIsnsMinSpacing)) {
      last_set_ = sample.cycle;
      for (int phase = 0; phase < kNumPhases; ++phase) {
        const int64_t corrected =
            ((static_cast<int64_t>(sample.isns_sample[phase]) - sense_.offset[phase]) * sense_.gain[phase]) >>
            kCorrectionShift;
        const bool held = (sense_.valley_enable && corrected > sense_.valley_limit) || corrected > sense_.overcurrent_limit;
        auto& changes = held_[phase];
        if (changes.empty() ? held : changes.back().second != held) {
          changes.push_back({sample.cycle - 1 + 4 + static_cast<uint64_t>(phase), held});
        }
      }
    }
  }
  void on_pwm(const PwmEdge&) override {}

  // Boost and its arming over the recorded edges. A cycle t is saturated when
  // the rail is in REGULATE and triggers were registered at edges t and t-3.
  // Triggers are not at the ports, so they come from the reference model, and
  // without it no cycle is taken as saturated. Power good is high exactly in
  // REGULATE, and the sample at edge t+1 shows it for cycle t.
  void replay(const std::function<bool(uint64_t)>& trigger) {
    bool boost = false;
    bool armed = true;
    bool due = false;
    int error = 0;
    int run = 0;
    int rise_limit = 0;
    changes_.clear();
    samples_.clear();
    armed_changes_.clear();
    rearms_.clear();
    blocked_ = 0;
    saturation_disarms_ = 0;
    rise_disarms_ = 0;
    for (const auto& step : steps_) {
      if (!step.running) {
        boost = false;
        due = false;
        armed = true;
        run = 0;
        armed_changes_.clear();
        continue;
      }
      const uint64_t edge = step.cycle;
      const bool saturated = trigger && step.pgood && edge >= 4 && trigger(edge - 1) && trigger(edge - 4);
      bool next = boost;
      const bool was_armed = armed;
      if (due) {
        if (error < off_) next = false;
        if (error > on_ && armed && !saturated) next = true;
      }
      if (!enable_ || !step.pgood) next = false;

      // A saturated cycle disarms at the next edge, ahead of the sample rules
      if (saturated) {
        if (armed) ++saturation_disarms_;
        armed = false;
        run = 0;
      } else if (due) {
        const int band = std::min(on_, off_);
        const bool in_band = error >= -band && error <= band;
        run = (boost || !in_band) ? 0 : std::min(run + 1, 4096);
        if (error < -on_) {
          armed = false;
        } else if (boost && error > rise_limit) {
          if (armed) ++rise_disarms_;
          armed = false;
        } else if (!boost && in_band && run >= (settle_ + 4) * 16) {
          if (!armed) rearms_.push_back(edge);
          armed = true;
        }
      }
      if (due && !was_armed && !boost && error > on_) ++blocked_;
      if (due) samples_.push_back({edge, error, next});
      if (next != boost) changes_.push_back({edge, next, error, step.stages});

      // Register the rise limit at the edge that sets boost
      if (next && !boost) rise_limit = error + on_;
      if (armed != was_armed) armed_changes_.push_back({edge, armed});
      boost = next;
      due = step.adc_valid;
      error = step.adc_sample;
    }
  }

  // Level after an edge
  bool level_at(uint64_t edge) const {
    bool level = false;
    for (const auto& change : changes_) {
      if (change.edge > edge) break;
      level = change.high;
    }
    return level;
  }

  // Arming after an edge
  bool armed_at(uint64_t edge) const {
    bool armed = true;
    for (const auto& change : armed_changes_) {
      if (change.first > edge) break;
      armed = change.second;
    }
    return armed;
  }

  // Held over a current limit in a cycle
  bool held_at(int phase, uint64_t cycle) const {
    bool held = false;
    for (const auto& change : held_[phase]) {
      if (change.first > cycle) break;
      held = change.second;
    }
    return held;
  }

  // First cycle at or after a cycle in which a phase is enabled and not held, or 0
  uint64_t pickable_from(int phase, uint64_t cycle, uint64_t last) const {
    uint64_t candidate = enabled_from(phase, cycle);
    while (candidate != 0 && candidate <= last && held_at(phase, candidate)) {
      uint64_t release = 0;
      for (const auto& change : held_[phase]) {
        if (change.first > candidate && !change.second) {
          release = change.first;
          break;
        }
      }
      candidate = release == 0 ? 0 : enabled_from(phase, release);
    }
    return candidate;
  }

  // Stage enables after an edge
  uint32_t stages_at(uint64_t edge) const {
    uint32_t stages = 0;
    for (const auto& change : stages_) {
      if (change.first > edge) break;
      stages = change.second;
    }
    return stages;
  }

  // First edge at or after an edge whose stage enables include a phase, or 0
  uint64_t enabled_from(int phase, uint64_t edge) const {
    if (bit(stages_at(edge), phase)) return edge;
    for (const auto& change : stages_) {
      if (change.first > edge && bit(change.second, phase)) return change.first;
    }
    return 0;
  }

  const std::vector<BoostChange>& changes() const { return changes_; }
  const std::vector<ErrorSample>& samples() const { return samples_; }
  const std::vector<uint64_t>& rearms() const { return rearms_; }
  int blocked() const { return blocked_; }
  int saturation_disarms() const { return saturation_disarms_; }
  int rise_disarms() const { return rise_disarms_; }

 private:
  struct Step {
    uint64_t cycle = 0;
    bool running = false;
    bool pgood = false;
    bool adc_valid = false;
    int adc_sample = 0;
    uint32_t stages = 0;
  };

  int on_;
  int off_;
  int settle_;
  bool enable_;
  std::vector<Step> steps_;
  int blocked_ = 0;
  int saturation_disarms_ = 0;
  int rise_disarms_ = 0;
  std::vector<uint64_t> rearms_;
  std::vector<std::pair<uint64_t, bool>> armed_changes_;
  SenseLimits sense_;
  uint64_t last_set_ = 0;
  std::array<std::vector<std::pair<uint64_t, bool>>, kNumPhases> held_;
  std::vector<BoostChange> changes_;
  std::vector<ErrorSample> samples_;
  std::vector<std::pair<uint64_t, uint32_t>> stages_;
};

struct StepRun {
  double vref = 0.0;
  double undershoot = 0.0;
  uint32_t stages_before = 0;
  std::vector<StatusRead> reads;
};

bool start_run(Session& session, const std::string& title) {
  Report& report = session.report();
  const SimOptions& options = session.options();
  report.out() << format("mrt_sim boost, %s: %d phases, %.2f V in, %.3f V out, %.0f kHz, load %.1f A to %.1f A at %.1f us\n",
                         title.c_str(), options.phases, options.vin, options.vout, options.fsw / 1e3, options.load.from,
                         options.load.to, options.step_at_s * 1e6);
  report.out() << "design: " << dut_build_info() << "\n";
  if (!session.ready()) {
    report.fail("design", session.not_ready_reason());
    return false;
  }
  report.out() << "reset for " << kResetEdges << " cycles\n";
  session.bench().reset(kResetEdges);
  const bool configured = session.configure(session.settings(false));
  session.enable_rail();
  return configured;
}

// Run through the step, reading STATUS back to back around it
StepRun run_step_with_reads(Session& session, uint64_t at, uint64_t end) {
  Bench& bench = session.bench();
  StepRun run;
  session.run_until(at - kStatusLeadPs, kPollPs);
  run.stages_before = bench.outputs().ps_en;
  while (bench.now_ps() < at + kStatusSpanPs) {
    if (bench.now_ps() < at) run.stages_before = bench.outputs().ps_en;
    uint32_t status = 0;
    if (!session.read("STATUS", status)) break;
    run.reads.push_back({bench.edge(), session.field_of("STATUS", "BOOST", status) != 0,
                         session.field_of("STATUS", "BOOST_ARMED", status) != 0});
  }
  session.run_until(end, kPollPs);
  return run;
}

double undershoot_of(Session& session, uint64_t at, uint64_t end, double& vref) {
  vref = 0.0;
  for (const auto& point : session.bench().rail().points()) {
    if (point.time_ps > at) break;
    vref = point.vref;
  }
  return vref - session.bench().rail().min_vout(at, end);
}

// STATUS.BOOST against the boost that the samples give, a read matching any
// edge of its transfer
void status_check(Session& session, const BoostWatch& watch, const std::vector<StatusRead>& reads, uint64_t at) {
  std::vector<std::string> misses;
  int ones = 0;
  int ones_before = 0;
  for (const auto& read : reads) {
    bool agree = false;
    for (uint64_t edge = read.edge - kReadSlackEdges; edge <= read.edge; ++edge) {
      agree = agree || watch.level_at(edge) == read.boost;
    }
    if (read.boost) ++ones;
    if (read.boost && read.edge * kClockPeriodPs < at) ++ones_before;
    if (!agree) {
      misses.push_back(format("STATUS read at edge %llu shows BOOST %d, the samples give %d", static_cast<unsigned long long>(read.edge),
                              read.boost, watch.level_at(read.edge)));
    }
  }
  if (ones == 0) misses.push_back("no STATUS read showed BOOST set");
  if (ones_before > 0) misses.push_back(format("%d reads before the step showed BOOST set", ones_before));
  if (reads.empty()) misses.push_back("no STATUS read was made");
  session.report().check("STATUS.BOOST", misses.empty(),
                         format("%zu reads around the step, %d with BOOST set", reads.size(), ones), misses);
}

// STATUS.BOOST_ARMED against the bench's arming, a read matching any edge of
// its transfer
void armed_check(Session& session, const BoostWatch& watch, const std::vector<StatusRead>& reads,
                 const std::string& name) {
  std::vector<std::string> misses;
  int armed = 0;
  for (const auto& read : reads) {
    bool agree = false;
    for (uint64_t edge = read.edge - kReadSlackEdges; edge <= read.edge; ++edge) {
      agree = agree || watch.armed_at(edge) == read.armed;
    }
    armed += read.armed ? 1 : 0;
    if (!agree && misses.size() < 8) {
      misses.push_back(format("STATUS read at edge %llu shows BOOST_ARMED %d, the samples give %d",
                              static_cast<unsigned long long>(read.edge), read.armed, watch.armed_at(read.edge)));
    }
  }
  if (reads.empty()) misses.push_back("no STATUS read was made");

  // Changes that the reads show, against the edges at which the samples arm again
  std::string shown;
  for (size_t index = 1; index < reads.size(); ++index) {
    if (reads[index].armed != reads[index - 1].armed) {
      shown += format(" %s@%llu", reads[index].armed ? "armed" : "disarmed",
                      static_cast<unsigned long long>(reads[index].edge));
    }
  }
  std::string rearms;
  for (const uint64_t edge : watch.rearms()) rearms += format(" %llu", static_cast<unsigned long long>(edge));
  session.report().check(name, misses.empty(),
                         format("%zu reads, %d armed and %zu disarmed; reads show%s; the samples arm again at%s",
                                reads.size(), armed, reads.size() - armed, shown.empty() ? " no change" : shown.c_str(),
                                rearms.empty() ? " no edge" : rearms.c_str()),
                         misses);
}

// STATUS.BOOST read by read, with no demand that boost was seen
void boost_level_check(Session& session, const BoostWatch& watch, const std::vector<StatusRead>& reads,
                       const std::string& name) {
  std::vector<std::string> misses;
  int ones = 0;
  for (const auto& read : reads) {
    bool agree = false;
    for (uint64_t edge = read.edge - kReadSlackEdges; edge <= read.edge; ++edge) {
      agree = agree || watch.level_at(edge) == read.boost;
    }
    ones += read.boost ? 1 : 0;
    if (!agree && misses.size() < 8) {
      misses.push_back(format("STATUS read at edge %llu shows BOOST %d, the samples give %d",
                              static_cast<unsigned long long>(read.edge), read.boost, watch.level_at(read.edge)));
    }
  }
  if (reads.empty()) misses.push_back("no STATUS read was made");
  session.report().check(name, misses.empty(), format("%zu reads, %d with BOOST set", reads.size(), ones), misses);
}

// No protection cause in the cause log and power good held from its rise
void protection_check(Session& session, const std::string& name) {
  std::vector<std::string> misses;
  for (const auto& entry : session.log()) {
    if (entry.source != kSourceRail) continue;
    misses.push_back(format("rail entry at %.3f us: index %d cause %d action %d", ps_to_us(entry.seen_ps), entry.index,
                            entry.cause, entry.action));
  }
  if (session.bench().rail().pgood_rise_ps() == 0) misses.push_back("power good never rose");
  if (session.bench().rail().pgood_fall_count() > 0) misses.push_back("power good fell");
  session.report().check(name, misses.empty(),
                         format("%zu entries logged, none from the rail", session.log().size()), misses);
}

// Entry above ON and exit below OFF, with boost held over samples between them
void hysteresis_check(Session& session, const BoostWatch& watch, const std::vector<StatusRead>& reads, int on, int off,
                      uint64_t at, uint64_t& entry, uint64_t& exit) {
  std::vector<std::string> misses;
  entry = 0;
  exit = 0;
  const uint64_t step_edge = at / kClockPeriodPs;
  for (const auto& change : watch.changes()) {
    if (change.edge < step_edge) {
      misses.push_back(format("boost %s at edge %llu, before the step", change.high ? "set" : "cleared",
                              static_cast<unsigned long long>(change.edge)));
      continue;
    }
    if (change.high && entry == 0) {
      entry = change.edge;
      if (change.error <= on) misses.push_back(format("boost set by a sample of %d, not above ON %d", change.error, on));
    } else if (!change.high && entry != 0 && exit == 0) {
      exit = change.edge;
      if (change.error >= off) misses.push_back(format("boost cleared by a sample of %d, not below OFF %d", change.error, off));
    }
  }
  int entries = 0;
  for (const auto& change : watch.changes()) entries += change.high && change.edge >= step_edge ? 1 : 0;
  session.report().out() << format("boost set %d times after the step:", entries);
  for (const auto& change : watch.changes()) {
    if (change.edge >= step_edge) session.report().out() << format(" %s@%llu", change.high ? "on" : "off", static_cast<unsigned long long>(change.edge));
  }
  session.report().out() << format("\nboost armed again %zu times, %d samples above ON while disarmed\n",
                                    watch.rearms().size(), watch.blocked());
  if (entry == 0) {
    misses.push_back(format("boost never set after the step (%d samples above ON %d found it disarmed)", watch.blocked(),
                            on));
  }
  if (entry != 0 && exit == 0) misses.push_back("boost never cleared after the step");

  // Held samples between OFF and ON, each confirmed by a read before the next sample
  int held = 0;
  int confirmed = 0;
  for (size_t index = 0; index + 1 < watch.samples().size(); ++index) {
    const ErrorSample& sample = watch.samples()[index];
    if (sample.edge <= entry || (exit != 0 && sample.edge >= exit) || !sample.boost) continue;
    if (sample.error > on || sample.error < off) continue;
    ++held;
    const uint64_t next = watch.samples()[index + 1].edge;
    for (const auto& read : reads) {
      if (read.edge >= sample.edge + kReadSlackEdges && read.edge < next && read.boost) {
        ++confirmed;
        break;
      }
    }
  }
  // With OFF above ON every sample sets or clears boost, so there is no band to hold in
  if (off <= on && held == 0) misses.push_back(format("no sample between OFF %d and ON %d while boost was set", off, on));
  if (held > 0 && confirmed == 0) misses.push_back("no STATUS read confirmed boost held between OFF and ON");
  session.report().check("boost hysteresis", misses.empty(),
                         format("set at edge %llu, cleared at edge %llu (%.3f us), %d samples between OFF %d and ON %d "
                                "held it, %d confirmed by a read",
                                static_cast<unsigned long long>(entry), static_cast<unsigned long long>(exit),
                                exit > entry ? (exit - entry) * kClockPeriodPs * 1e-6 : 0.0, held, off, on, confirmed),
                         misses);
}

// Boost intervals after the step, each as its first and last cycle under boost
std::vector<std::pair<uint64_t, uint64_t>> episodes_after(const BoostWatch& watch, uint64_t step_edge, uint64_t last) {
  std::vector<std::pair<uint64_t, uint64_t>> episodes;
  for (const auto& change : watch.changes()) {
    if (change.edge < step_edge) continue;
    if (change.high) episodes.push_back({change.edge, last});
    if (!change.high && !episodes.empty() && episodes.back().second == last) episodes.back().second = change.edge - 1;
  }
  return episodes;
}

// Each boost interval starts every phase once, as soon as it is pickable: the
// pick in cycle n starts the pulse at edge n + 2, and n is the first cycle of
// the interval with the stage enabled and at least max(MIN_OFF, 4) - 2 cycles
// after the edge D that registered the phase's last pulse-done
void starts_check(Session& session, const BoostWatch& watch, uint64_t entry, uint64_t exit, uint32_t min_off,
                  uint64_t step_edge) {
  Bench& bench = session.bench();
  if (entry == 0 || exit == 0) {
    session.report().fail("starts under boost", "no boost interval after the step");
    return;
  }
  const uint64_t spacing = std::max<uint64_t>(min_off, 4);
  const uint64_t last_edge = bench.edge();
  const auto& pulses = bench.pulses().pulses();
  const auto episodes = episodes_after(watch, step_edge, last_edge);
  std::vector<std::string> misses;
  int slots = 0;
  int served = 0;
  for (size_t episode = 0; episode < episodes.size(); ++episode) {
    const uint64_t on = episodes[episode].first;
    const uint64_t off = episodes[episode].second;
    for (int phase = 0; phase < session.enabled_phases(); ++phase) {
      // Last pulse picked before the interval, and the first picked in it
      const PulseRecord* before = nullptr;
      const PulseRecord* first = nullptr;
      for (const auto& pulse : pulses) {
        if (pulse.phase != phase) continue;
        if (pulse.start_edge < on + 2) before = &pulse;
        if (pulse.start_edge >= on + 2 && first == nullptr) first = &pulse;
      }
      if (before != nullptr && !before->done_known) continue;
      const uint64_t ready = before != nullptr ? std::max(before->done_edge + spacing - 2, on) : on;
      const uint64_t free = watch.pickable_from(phase, ready, off);
      if (free == 0 || free > off || free + 2 > last_edge) continue;
      const uint64_t due = free + 2;
      ++slots;
      if (first != nullptr && first->start_edge <= due) {
        ++served;
      } else {
        misses.push_back(format("phase %d free from edge %llu in boost interval %zu, %s", phase,
                                static_cast<unsigned long long>(due), episode + 1,
                                first ? format("started at edge %llu", static_cast<unsigned long long>(first->start_edge)).c_str()
                                      : "never started again"));
      }
    }
  }

  // Overlapping on-times
  int overlap = 0;
  for (const auto& pulse : pulses) {
    if (pulse.start_edge < entry || pulse.start_edge > exit + 2 || !pulse.fell) continue;
    int live = 0;
    for (const auto& other : pulses) {
      if (other.fell && other.rise_ps <= pulse.rise_ps && other.fall_ps > pulse.rise_ps) ++live;
    }
    overlap = std::max(overlap, live);
  }
  if (slots == 0) misses.push_back("no phase became free while boost was set");
  if (overlap < 2) misses.push_back("no two on-times overlapped under boost");
  session.report().check("starts under boost", misses.empty(),
                         format("%d of %d first boost starts on time in %zu boost intervals from edge %llu "
                                "(max(MIN_OFF, 4) = %llu), up to %d on-times at once",
                                served, slots, episodes.size(), static_cast<unsigned long long>(entry),
                                static_cast<unsigned long long>(spacing), overlap),
                         misses);
}

// A phase started again in the same boost interval must be a request pick: the
// only start of its cycle, with a request in the pick cycle as the reference
// model has it, and the first phase in rotation order after the last one
// started that is free in the pick cycle
void once_check(Session& session, const BoostWatch& watch, uint32_t min_off, uint64_t step_edge) {
  Bench& bench = session.bench();
  const uint64_t spacing = std::max<uint64_t>(min_off, 4);
  const auto& pulses = bench.pulses().pulses();
  const auto episodes = episodes_after(watch, step_edge, bench.edge());

  // Starts grouped by edge, in edge order
  std::map<uint64_t, uint32_t> starts;
  for (const auto& pulse : pulses) starts[pulse.start_edge] |= 1u << pulse.phase;

  // Free in pick cycle n, as the bench sees it; unknown counts as not free
  auto free_in = [&](int phase, uint64_t cycle) {
    if (!bit(watch.stages_at(cycle), phase) || watch.held_at(phase, cycle)) return false;
    const PulseRecord* last = nullptr;
    for (const auto& pulse : pulses) {
      if (pulse.phase == phase && pulse.start_edge <= cycle + 1) last = &pulse;
    }
    if (last == nullptr) return true;
    if (!last->done_known || last->start_edge == cycle + 1) return false;
    return cycle + 2 >= last->done_edge + spacing;
  };

  std::vector<std::string> misses;
  const auto& request_in = session.model().boost_request;
  if (!request_in) misses.push_back("no reference model to give the requests under boost");
  int repeats = 0;
  int boost_starts = 0;
  int rotation = kNumPhases - 1;
  for (const auto& [edge, phases] : starts) {
    const uint64_t cycle = edge - 2;
    const std::pair<uint64_t, uint64_t>* episode = nullptr;
    for (const auto& interval : episodes) {
      if (cycle >= interval.first && cycle <= interval.second) episode = &interval;
    }

    // Phases already started in this interval
    uint32_t again = 0;
    if (episode != nullptr) {
      boost_starts += __builtin_popcount(phases);
      for (const auto& [earlier, earlier_phases] : starts) {
        if (earlier >= edge) break;
        if (earlier >= episode->first + 2) again |= earlier_phases & phases;
      }
    }
    for (int phase = 0; phase < kNumPhases && again != 0; ++phase) {
      if (!bit(again, phase)) continue;
      ++repeats;
      if (phases != (1u << phase)) {
        misses.push_back(format("phase %d started again at edge %llu in one boost interval, together with %02x", phase,
                                static_cast<unsigned long long>(edge), phases & ~(1u << phase)));
        continue;
      }
      if (request_in && !request_in(cycle)) {
        misses.push_back(format("phase %d started again at edge %llu in one boost interval, with no request in cycle %llu",
                                phase, static_cast<unsigned long long>(edge), static_cast<unsigned long long>(cycle)));
        continue;
      }
      for (int offset = 1; offset < kNumPhases; ++offset) {
        const int other = (rotation + offset) % kNumPhases;
        if (other == phase) break;
        if (other < session.enabled_phases() && free_in(other, cycle)) {
          misses.push_back(format("phase %d started again at edge %llu in one boost interval, passing over free phase %d "
                                  "after phase %d",
                                  phase, static_cast<unsigned long long>(edge), other, rotation));
          break;
        }
      }
    }

    // Last start in rotation order sets the rotation point
    int last = rotation;
    for (int offset = 1; offset <= kNumPhases; ++offset) {
      const int phase = (rotation + offset) % kNumPhases;
      if (bit(phases, phase)) last = phase;
    }
    rotation = last;
  }
  if (boost_starts == 0) misses.push_back("no start was picked under boost");
  session.report().check("one boost start per phase", misses.empty(),
                         format("%d starts picked under boost in %zu boost intervals, %d of them repeats, each a "
                                "request pick",
                                boost_starts, episodes.size(), repeats),
                         misses);
}

// Every phase shed before the step is back within the bench budget of the boost entry
void add_check(Session& session, uint32_t stages_before, uint64_t entry) {
  Bench& bench = session.bench();
  const uint32_t shed = session.phase_mask() & ~stages_before;
  std::vector<std::string> misses;
  if (shed == 0) misses.push_back("no phase was shed before the step, so the case did not arise");
  if (entry == 0) misses.push_back("boost never set");
  std::string detail;
  for (int phase = 0; phase < kNumPhases && entry != 0; ++phase) {
    if (!bit(shed, phase)) continue;
    uint64_t back = 0;
    for (const auto& pulse : bench.pulses().pulses()) {
      if (pulse.phase == phase && pulse.start_edge >= entry && pulse.stage_enabled) {
        back = pulse.start_edge;
        break;
      }
    }
    detail += format(" p%d %s", phase, back ? format("%.3f us", (back - entry) * kClockPeriodPs * 1e-6).c_str() : "never");
    if (back == 0 || (back - entry) * kClockPeriodPs > kAddBudgetPs) {
      misses.push_back(format("phase %d %s", phase,
                              back ? format("first started %.3f us after boost set", (back - entry) * kClockPeriodPs * 1e-6).c_str()
                                   : "never started again after boost set"));
    }
  }
  session.report().check("shed phases added under boost", misses.empty(),
                         format("shed before the step %02x, first start after boost:%s (bench limit %.0f us)", shed,
                                detail.c_str(), ps_to_us(kAddBudgetPs)),
                         misses);
}

// Within the recovery band from the settling time after the step to the end
// of the run
void settle_check(Session& session, uint64_t at, uint64_t end, uint64_t settle) {
  const SimOptions& options = session.options();
  const RailMonitor& rail = session.bench().rail();
  const double band = options.recovery_band * options.vout;
  const uint64_t outside = rail.last_outside(at, end, options.vout, band);
  const double vref = options.vout;
  std::vector<std::string> misses;
  if (end <= at + settle) misses.push_back("the run ends before the settling time");
  if (outside >= at + settle) {
    misses.push_back(format("outside %.1f mV at %.3f us, %.3f us after the step", band * 1e3, ps_to_us(outside),
                            ps_to_us(outside - at)));
  }
  if (rail.pgood_fall_count() > 0) misses.push_back("power good fell");
  session.report().check("settling", misses.empty(),
                         format("last outside %.1f mV (1%% of %.3f V) %.3f us after the step, limit %.1f us, checked to "
                                "%.1f us; %.2f mV below and %.2f mV above after the step",
                                band * 1e3, options.vout, outside > at ? ps_to_us(outside - at) : 0.0, ps_to_us(settle),
                                ps_to_us(end), (vref - rail.min_vout(at, end)) * 1e3,
                                (rail.max_vout(at, end) - vref) * 1e3),
                         misses);
}

// Boost and arming from the recorded samples, with the reference model's
// triggers for the disarm on a saturated loop
void follow_boost(Session& session, BoostWatch& watch, const std::string& suffix) {
  const auto& trigger = session.model().trigger;
  watch.replay(trigger);
  session.report().check("saturation rule" + suffix, static_cast<bool>(trigger),
                         trigger ? format("%d disarms on a saturated loop, %d on a rise under boost",
                                          watch.saturation_disarms(), watch.rise_disarms())
                                 : std::string("the reference model gives no triggers, so the bench cannot follow "
                                               "the disarm on a saturated loop"));
}

struct BoostConfig {
  int on = 0;
  int off = 0;
  int settle = 0;
  bool enable = false;
};

SenseLimits read_sense_limits(Session& session) {
  SenseLimits sense;
  uint32_t word = 0;
  for (int phase = 0; phase < kNumPhases; ++phase) {
    session.read("ISNS_CAL[" + std::to_string(phase) + "]", word);
    sense.offset[phase] = session.field_of("ISNS_CAL[0]", "OFFSET", word);
    sense.gain[phase] = session.field_of("ISNS_CAL[0]", "GAIN", word);
  }
  session.read("ILIM_CFG", word);
  sense.valley_enable = session.field_of("ILIM_CFG", "EN", word) != 0;
  sense.valley_limit = session.field_of("ILIM_CFG", "LIMIT", word);
  session.read("OC_PHASE_CFG", word);
  sense.overcurrent_limit = session.field_of("OC_PHASE_CFG", "LIMIT", word);
  return sense;
}

BoostConfig read_boost_config(Session& session) {
  uint32_t word = 0;
  session.read("BOOST_CFG", word);
  return {static_cast<int>(session.field_of("BOOST_CFG", "ON", word)),
          static_cast<int>(session.field_of("BOOST_CFG", "OFF", word)),
          static_cast<int>(session.field_of("BOOST_CFG", "SETTLE", word)),
          session.field_of("BOOST_CFG", "EN", word) != 0};
}

// Peaks of one run of the sweep
struct SweepRun {
  double on_mv = 0.0;
  double undershoot = 0.0;
  double overshoot = 0.0;
  size_t entries = 0;
  bool ran = false;
};

SweepRun sweep_run(const SimOptions& options, Report& report, double on_mv, uint64_t at, uint64_t end) {
  SweepRun result;
  result.on_mv = on_mv;
  SimOptions run_options = options;
  if (on_mv > 0.0) {
    const uint32_t on = static_cast<uint32_t>(std::lround(on_mv * 1e-3 / kAdcLsbV));
    run_options.settings.push_back({"BOOST_CFG", "ON", on});
    run_options.settings.push_back({"BOOST_CFG", "OFF", on / 2});
    run_options.settings.push_back({"BOOST_CFG", "EN", 1});
  } else {
    run_options.settings.push_back({"BOOST_CFG", "EN", 0});
  }
  const std::string title = on_mv > 0.0 ? format("ON %.0f mV", on_mv) : std::string("EN 0");
  Session session(run_options, report);
  if (!start_run(session, title)) return result;
  const BoostConfig config = read_boost_config(session);
  report.out() << format("BOOST_CFG: ON %d, OFF %d, SETTLE %d, EN %d\n", config.on, config.off, config.settle,
                         config.enable);
  BoostWatch watch(config.on, config.off, config.settle, config.enable);
  session.bench().add_observer(&watch);
  const StepRun run = run_step_with_reads(session, at, end);
  follow_boost(session, watch, ", " + title);
  double vref = 0.0;
  result.undershoot = undershoot_of(session, at, end, vref);
  result.overshoot = session.bench().rail().max_vout(at, end) - vref;
  for (const auto& change : watch.changes()) result.entries += change.high ? 1 : 0;
  result.ran = true;
  boost_level_check(session, watch, run.reads, "STATUS.BOOST, " + title);
  armed_check(session, watch, run.reads, "STATUS.BOOST_ARMED, " + title);
  protection_check(session, "protection causes, " + title);
  session.common_checks(session.bench().rail().pgood_rise_ps());
  report.out() << format("%s: undershoot %.2f mV, overshoot %.2f mV, boost set %zu times\n", title.c_str(),
                         result.undershoot * 1e3, result.overshoot * 1e3, result.entries);
  return result;
}

// The step once with EN at 0 and once for each ON of the sweep, OFF at half of ON
int run_sweep(const SimOptions& options, Report& report, uint64_t at, uint64_t end) {
  const SweepRun plain = sweep_run(options, report, 0.0, at, end);
  if (!plain.ran) return report.finish();
  std::vector<SweepRun> runs;
  for (const double on_mv : options.sweep_on_mv) {
    runs.push_back(sweep_run(options, report, on_mv, at, end));
    if (!runs.back().ran) return report.finish();
  }

  // One line per run, then the limits
  std::ostream& out = report.out();
  out << "\n  ON mV  OFF mV  undershoot mV  overshoot mV  under - EN 0  over - EN 0  under / EN 0  boost entries\n";
  out << format("  %5s  %6s  %13.2f  %12.2f  %12s  %11s  %12s  %13s\n", "EN 0", "-", plain.undershoot * 1e3,
                plain.overshoot * 1e3, "-", "-", "-", "-");
  for (const auto& run : runs) {
    out << format("  %5.0f  %6.1f  %13.2f  %12.2f  %+12.2f  %+11.2f  %12.3f  %13zu\n", run.on_mv, run.on_mv / 2.0,
                  run.undershoot * 1e3, run.overshoot * 1e3, (run.undershoot - plain.undershoot) * 1e3,
                  (run.overshoot - plain.overshoot) * 1e3,
                  plain.undershoot > 0.0 ? run.undershoot / plain.undershoot : 0.0, run.entries);
  }
  out << "\n";
  for (const auto& run : runs) {
    std::vector<std::string> misses;
    if (run.undershoot > plain.undershoot + kSweepMarginV) {
      misses.push_back(format("undershoot %.2f mV, more than 2 mV over %.2f mV with EN 0", run.undershoot * 1e3,
                              plain.undershoot * 1e3));
    }
    if (run.overshoot > plain.overshoot + kSweepMarginV) {
      misses.push_back(format("overshoot %.2f mV, more than 2 mV over %.2f mV with EN 0", run.overshoot * 1e3,
                              plain.overshoot * 1e3));
    }
    const bool cut = std::find(options.sweep_cut_mv.begin(), options.sweep_cut_mv.end(), run.on_mv) !=
                     options.sweep_cut_mv.end();
    if (cut && run.undershoot > kCutFraction * plain.undershoot) {
      misses.push_back(format("undershoot %.2f mV, not cut to two thirds of %.2f mV with EN 0", run.undershoot * 1e3,
                              plain.undershoot * 1e3));
    }
    report.check(format("sweep ON %.0f mV", run.on_mv), misses.empty(),
                 format("undershoot %.2f mV, overshoot %.2f mV against %.2f and %.2f mV with EN 0%s",
                        run.undershoot * 1e3, run.overshoot * 1e3, plain.undershoot * 1e3, plain.overshoot * 1e3,
                        cut ? ", cut to two thirds required" : ""),
                 misses);
  }
  return report.finish();
}

}  // namespace

int run_boost(const SimOptions& options) {
  Report report(std::cout);
  if (!options.load.is_step) {
    report.fail("load step", "--load gives no step (use --load A:B)");
    return report.finish();
  }
  const uint64_t at = to_ps(options.step_at_s);
  const uint64_t end = options.until_given ? to_ps(options.until_s) : at + kTailPs;
  if (end < at + kStatusSpanPs) {
    report.fail("load step", "the run must last at least 40 us past the step");
    return report.finish();
  }
  if (!options.sweep_on_mv.empty()) return run_sweep(options, report, at, end);

  // Same step with boost disabled
  SimOptions plain = options;
  plain.settings.push_back({"BOOST_CFG", "EN", 0});
  double plain_undershoot = 0.0;
  if (!options.boost_only) {
    Session session(plain, report);
    if (!start_run(session, "boost disabled")) return report.finish();
    const BoostConfig config = read_boost_config(session);
    BoostWatch watch(config.on, config.off, config.settle, config.enable);
    session.bench().add_observer(&watch);
    const StepRun run = run_step_with_reads(session, at, end);
    follow_boost(session, watch, " without boost");
    double vref = 0.0;
    plain_undershoot = undershoot_of(session, at, end, vref);
    int ones = 0;
    for (const auto& read : run.reads) ones += read.boost ? 1 : 0;
    std::vector<std::string> misses;
    if (session.bench().rail().pgood_rise_ps() == 0) misses.push_back("power good never rose");
    if (ones > 0) misses.push_back(format("%d STATUS reads showed BOOST set with BOOST_CFG.EN at 0", ones));
    report.check("step without boost", misses.empty(),
                 format("undershoot %.2f mV (reference %.4f V), %zu STATUS reads with BOOST clear", plain_undershoot * 1e3,
                        vref, run.reads.size() - ones),
                 misses);
    armed_check(session, watch, run.reads, "STATUS.BOOST_ARMED without boost");
  }

  // Step with boost as configured
  Session session(options, report);
  if (!start_run(session, "boost enabled")) return report.finish();
  const BoostConfig config = read_boost_config(session);
  const int on = config.on;
  const int off = config.off;
  const int settle = config.settle;
  const bool enable = config.enable;
  uint32_t dwell = 0;
  session.read("SHED_DWELL", dwell);
  const bool shedding = session.field_of("SHED_DWELL", "EN", dwell) != 0;
  report.out() << format("BOOST_CFG: ON %d (%.1f mV), OFF %d (%.1f mV), SETTLE %d (%d samples), EN %d\n", on,
                         on * kAdcLsbV * 1e3, off, off * kAdcLsbV * 1e3, settle, (settle + 4) * 16, enable);
  BoostWatch watch(on, off, settle, enable);
  watch.set_sense(read_sense_limits(session));
  session.bench().add_observer(&watch);
  const StepRun run = run_step_with_reads(session, at, end);
  follow_boost(session, watch, "");
  double vref = 0.0;
  const double undershoot = undershoot_of(session, at, end, vref);

  if (!enable) report.fail("boost setup", "BOOST_CFG.EN is 0");

  // Largest error sample after the step
  int largest = kAdcMin;
  for (const auto& sample : watch.samples()) {
    if (sample.edge * kClockPeriodPs >= at) largest = std::max(largest, sample.error);
  }

  // A step that never crosses ON, or finds boost disarmed by the loop's
  // saturation or an overshoot, must leave boost low; the boost checks need a
  // boost and are left out
  bool due = false;
  for (const auto& change : watch.changes()) due = due || (change.high && change.edge * kClockPeriodPs >= at);
  if (options.boost_only && !due) {
    int ones = 0;
    for (const auto& read : run.reads) ones += read.boost ? 1 : 0;
    std::vector<std::string> misses;
    if (!watch.changes().empty()) misses.push_back("the samples set boost");
    if (ones > 0) misses.push_back(format("%d STATUS reads showed BOOST set", ones));
    report.check("boost stays low", misses.empty(),
                 format("largest error after the step %d (%.1f mV) against ON %d, %d samples above ON found boost "
                        "disarmed, %d disarms on a saturated loop, and %zu STATUS reads with BOOST clear; hysteresis, "
                        "starts and shed checks left out, since no boost was due",
                        largest, largest * kAdcLsbV * 1e3, on, watch.blocked(), watch.saturation_disarms(),
                        run.reads.size() - ones),
                 misses);
  } else {
    status_check(session, watch, run.reads, at);
    uint64_t entry = 0;
    uint64_t exit = 0;
    hysteresis_check(session, watch, run.reads, on, off, at, entry, exit);
    uint32_t pulse_config = 0;
    session.read("PULSE_CFG", pulse_config);
    const uint32_t min_off = session.field_of("PULSE_CFG", "MIN_OFF", pulse_config);
    starts_check(session, watch, entry, exit, min_off, at / kClockPeriodPs);
    once_check(session, watch, min_off, at / kClockPeriodPs);
    if (shedding) add_check(session, run.stages_before, entry);
  }
  if (options.boost_only) {
    report.out() << format("undershoot with boost %.2f mV (reference %.4f V), no run without boost\n", undershoot * 1e3, vref);
  } else {
    const bool smaller = options.boost_cut ? undershoot < plain_undershoot : undershoot <= plain_undershoot;
    report.check("undershoot with boost", smaller,
                 format("%.2f mV with boost, %.2f mV without (reference %.4f V)", undershoot * 1e3, plain_undershoot * 1e3,
                        vref),
                 smaller ? std::vector<std::string>{}
                         : std::vector<std::string>{format("%.2f mV with boost is %s %.2f mV without", undershoot * 1e3,
                                                           options.boost_cut ? "not below" : "worse than",
                                                           plain_undershoot * 1e3)});
  }
  armed_check(session, watch, run.reads, "STATUS.BOOST_ARMED");
  protection_check(session, "protection causes");
  if (options.need_shed >= 0) {
    const uint32_t shed = session.phase_mask() & ~run.stages_before;
    const int count = __builtin_popcount(shed);
    report.check("phases shed before the step", count == options.need_shed,
                 format("stage enables %02x before the step, %d phases shed, %d required", run.stages_before, count,
                        options.need_shed));
  }
  if (options.settle_given) settle_check(session, at, end, to_ps(options.settle_s));
  session.common_checks(session.bench().rail().pgood_rise_ps());
  return report.finish();
}

}  // namespace mrt::sim
