// Protection responses from regulation

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <iostream>
#include <string>
#include <vector>

#include "commands.h"
#include "samplers.h"
#include "session.h"

namespace mrt::sim {

namespace {

constexpr uint64_t kPsPerUs = 1000000;
constexpr uint64_t kStatusPollPs = 100000;
constexpr uint64_t kLogPollPs = 1 * kPsPerUs;
constexpr uint64_t kArmQuietPs = 20 * kPsPerUs;
constexpr uint64_t kLatchHoldPs = 50 * kPsPerUs;
constexpr uint64_t kLogOnlyRunPs = 150 * kPsPerUs;
constexpr uint64_t kCountSettlePs = 2 * kPsPerUs;

// Bench figures: the specification bounds neither a full restart nor the
// recovery of a rail that only logged its overshoot
constexpr uint64_t kRestartBudgetPs = 700 * kPsPerUs;
constexpr uint64_t kResponseBudgetPs = 400 * kPsPerUs;
constexpr uint64_t kRecoveryPs = 60 * kPsPerUs;
constexpr uint64_t kClearToRestartEdges = 40;

// SOFTSTART is read back only when it lasts past a few STATUS reads before
// the first code step
constexpr uint64_t kSoftstartReadEdges = 3 * kStatusPollPs / kClockPeriodPs;

// Second load pulse of the hiccup-limit run, after power good returns
constexpr uint64_t kPulseUpPs = 5 * kPsPerUs;
constexpr uint64_t kPulseDownPs = 35 * kPsPerUs;
constexpr double kPulseHighA = 140.0;

constexpr int kSourceRail = 2;
constexpr int kCauseOvervoltage = 9;
constexpr int kCauseUndervoltage = 10;
constexpr int kCausePhaseOvercurrent = 11;
constexpr int kCauseTotalOvercurrent = 12;
constexpr int kCauseOvertemp = 13;
constexpr int kCauseHiccupLimit = 14;
constexpr int kActionLogged = 0;
constexpr int kActionLatch = 4;
constexpr int kActionShutdown = 5;
constexpr int kActionHiccup = 6;

constexpr uint32_t kStateOff = 0;
constexpr uint32_t kStateCalibrate = 1;
constexpr uint32_t kStateSoftstart = 2;
constexpr uint32_t kStateRegulate = 3;
constexpr uint32_t kStateFaultOff = 4;
constexpr uint32_t kStateHiccupWait = 5;
constexpr uint32_t kStateLatched = 6;

constexpr uint64_t kIsnsMinSpacing = 27;
constexpr int kCorrectionShift = 11;

// Load step of the undervoltage restarts, after power good returns
constexpr uint64_t kRestepPs = 5 * kPsPerUs;

enum class Cause { kOv, kUv, kOcPhase, kOt, kOcTotal };
enum class Response { kLatch = 0, kShutdown = 1, kHiccup = 2, kLog = 3 };

const char* const kStateNames[] = {"OFF", "CALIBRATE", "SOFTSTART", "REGULATE", "FAULT_OFF", "HICCUP_WAIT", "LATCHED", "?"};
const char* const kResponseNames[] = {"latch", "shutdown", "hiccup", "log only"};

uint64_t to_ps(double seconds) { return static_cast<uint64_t>(std::llround(seconds * 1e12)); }

int action_of(Response response) {
  switch (response) {
    case Response::kLatch:
      return kActionLatch;
    case Response::kShutdown:
      return kActionShutdown;
    case Response::kHiccup:
      return kActionHiccup;
    default:
      return kActionLogged;
  }
}

uint32_t state_of_response(Response response) {
  switch (response) {
    case Response::kLatch:
      return kStateLatched;
    case Response::kShutdown:
      return kStateFaultOff;
    case Response::kHiccup:
      return kStateHiccupWait;
    default:
      return kStateRegulate;
  }
}

// Limits as programmed, read back after the commit
struct Limits {
  uint32_t ov_threshold = 0;
  uint32_t ov_count = 1;
  uint32_t uv_threshold = 0;
  uint32_t uv_count = 1;
  uint32_t oc_limit = 0;
  uint32_t oc_count = 1;
  uint32_t total_limit = 0;
  uint32_t total_count = 1;
  uint32_t ot_limit = 0;
  uint32_t ot_hysteresis = 0;
  uint32_t hiccup_wait_us = 0;
  uint32_t hiccup_max = 0;
  uint32_t ss_step = 0;
  uint32_t vboot = 0;
  uint32_t tick_div = 0;
  std::array<uint32_t, kNumPhases> isns_offset{};
  std::array<uint32_t, kNumPhases> isns_gain{};
};

// A rise or fall of a protection condition, as the specification derives it
// from the samples at the ports
struct Edge {
  uint64_t edge = 0;
  bool rising = false;
  int index = 0;
};

// Outputs registered at one edge
struct Outputs {
  uint8_t ps_en = 0;
  uint8_t pwm = 0;
  uint16_t dac = 0;
  bool pgood = false;
  bool alert = false;
};

// Records the outputs of every edge and derives each condition from the samples
class ProtectWatch : public PortObserver {
 public:
  ProtectWatch(Cause cause, const Limits& limits, uint32_t phase_mask)
      : cause_(cause), limits_(limits), mask_(phase_mask) {}

  void on_edge(const PortSample& sample) override {
    if (sample.cycle == 0) return;
    const uint64_t registered = sample.cycle - 1;
    if (outputs_.size() <= registered) outputs_.resize(registered + 1);
    outputs_[registered] = {static_cast<uint8_t>(sample.ps_en), static_cast<uint8_t>(sample.pwm),
                            static_cast<uint16_t>(sample.dac_code), sample.pgood, sample.fault_alert};
    if (!sample.rst_n) return;

    // Over- and undervoltage count at E0+1
    if (sample.adc_valid && (cause_ == Cause::kOv || cause_ == Cause::kUv)) {
      const bool over = cause_ == Cause::kOv ? sample.adc_sample < -static_cast<int>(limits_.ov_threshold)
                                             : sample.adc_sample > static_cast<int>(limits_.uv_threshold);
      const uint32_t needed = std::max<uint32_t>(cause_ == Cause::kOv ? limits_.ov_count : limits_.uv_count, 1);
      run_ = over ? run_ + 1 : 0;
      extreme_ = cause_ == Cause::kOv ? std::min(extreme_, sample.adc_sample) : std::max(extreme_, sample.adc_sample);
      set_flag(run_ >= needed, sample.cycle + 1, 0);
    }

    // Overcurrent counts per set; the set is accepted in cycle v, the one
    // before the edge that registers it
    const bool overcurrent = cause_ == Cause::kOcPhase || cause_ == Cause::kOcTotal;
    if (sample.isns_valid && overcurrent && (last_set_ == 0 || sample.cycle >= last_set_ + kIsnsMinSpacing)) {
      last_set_ = sample.cycle;
      const uint64_t accepted = sample.cycle - 1;
      int64_t total = 0;
      for (int phase = 0; phase < kNumPhases; ++phase) {
        const int64_t corrected = ((static_cast<int64_t>(sample.isns_sample[phase]) - limits_.isns_offset[phase]) *
                                   static_cast<int64_t>(limits_.isns_gain[phase])) >> kCorrectionShift;
        total += corrected;
        if (cause_ != Cause::kOcPhase || ((mask_ >> phase) & 1u) == 0) continue;
        extreme_ = std::max(extreme_, static_cast<int>(corrected));
        phase_runs_[phase] = corrected > static_cast<int64_t>(limits_.oc_limit) ? phase_runs_[phase] + 1 : 0;
      }

      // Flag of phase p at v+4+p, so the lowest phase over raises the condition
      if (cause_ == Cause::kOcPhase) {
        for (int phase = 0; phase < kNumPhases; ++phase) {
          phase_flags_[phase] = phase_runs_[phase] >= std::max<uint32_t>(limits_.oc_count, 1);
          int lowest = -1;
          for (int other = kNumPhases - 1; other >= 0; --other) lowest = phase_flags_[other] ? other : lowest;
          set_flag(lowest >= 0, accepted + 4 + static_cast<uint64_t>(phase), lowest);
        }
      }

      // Sum of all eight corrected samples at v+12
      if (cause_ == Cause::kOcTotal) {
        extreme_ = std::max(extreme_, static_cast<int>(total));
        run_ = total > static_cast<int64_t>(limits_.total_limit) ? run_ + 1 : 0;
        set_flag(run_ >= std::max<uint32_t>(limits_.total_count, 1), accepted + 12, 0);
      }
    }

    // Over-temperature with hysteresis
    if (sample.temp_valid && cause_ == Cause::kOt) {
      extreme_ = std::max(extreme_, sample.temp_sample);
      bool flag = flag_;
      if (sample.temp_sample > static_cast<int>(limits_.ot_limit)) flag = true;
      if (sample.temp_sample < static_cast<int>(limits_.ot_limit) - static_cast<int>(limits_.ot_hysteresis)) {
        flag = false;
      }
      set_flag(flag, sample.cycle + 1, 0);
    }
  }

  void on_pwm(const PwmEdge&) override {}

  const std::vector<Outputs>& outputs() const { return outputs_; }
  const std::vector<Edge>& edges() const { return edges_; }
  bool flag() const { return flag_; }
  int extreme() const { return extreme_; }
  void reset_extreme() { extreme_ = cause_ == Cause::kOv ? 0 : -100000; }

  // First rise at or after an edge, and the first fall after it
  const Edge* rise_after(uint64_t edge) const {
    for (const auto& item : edges_) {
      if (item.rising && item.edge >= edge) return &item;
    }
    return nullptr;
  }
  const Edge* fall_after(uint64_t edge) const {
    for (const auto& item : edges_) {
      if (!item.rising && item.edge > edge) return &item;
    }
    return nullptr;
  }
  int rises_between(uint64_t from, uint64_t to) const {
    int count = 0;
    for (const auto& item : edges_) count += item.rising && item.edge >= from && item.edge < to ? 1 : 0;
    return count;
  }

 private:
  Cause cause_;
  Limits limits_;
  uint32_t mask_;
  std::vector<Outputs> outputs_;
  std::vector<Edge> edges_;
  bool flag_ = false;
  uint32_t run_ = 0;
  uint64_t last_set_ = 0;
  std::array<uint32_t, kNumPhases> phase_runs_{};
  std::array<bool, kNumPhases> phase_flags_{};
  int extreme_ = 0;

  void set_flag(bool flag, uint64_t edge, int index) {
    if (flag != flag_) edges_.push_back({edge, flag, index});
    flag_ = flag;
  }
};

struct StateRead {
  uint64_t edge = 0;
  uint32_t state = 0;
  uint32_t hiccups = 0;
};

// One rail entry as the specification gives it; a raising edge of 0 leaves
// its stamp unchecked
struct ExpectedEntry {
  int cause = 0;
  int action = 0;
  int index = 0;
  uint64_t raised = 0;
};

class Protect {
 public:
  Protect(Session& session, Cause cause, Response response)
      : session_(session), bench_(session.bench()), report_(session.report()), cause_(cause), response_(response) {}

  int run();

 private:
  Session& session_;
  Bench& bench_;
  Report& report_;
  Cause cause_;
  Response response_;
  Limits limits_;
  ProtectWatch* watch_ = nullptr;
  std::vector<StateRead> reads_;
  size_t arm_log_ = 0;
  int oc_index_ = -1;
  uint64_t tick_phase_ = 0;
  bool tick_known_ = false;

  const char* cause_name() const {
    static const char* const names[] = {"overvoltage", "undervoltage", "per-phase overcurrent", "over-temperature",
                                        "total overcurrent"};
    return names[static_cast<int>(cause_)];
  }
  int cause_code() const {
    static const int codes[] = {kCauseOvervoltage, kCauseUndervoltage, kCausePhaseOvercurrent, kCauseOvertemp,
                                kCauseTotalOvercurrent};
    return codes[static_cast<int>(cause_)];
  }
  std::string response_register() const {
    static const char* const names[] = {"OV_CFG", "UV_CFG", "OC_PHASE_CFG", "OT_CFG", "OC_TOTAL_CFG"};
    return names[static_cast<int>(cause_)];
  }
  uint64_t now_edge() const { return bench_.now_ps() / kClockPeriodPs; }

  void read_limits();
  StateRead read_state();
  bool run_watching(uint64_t until_ps, uint32_t stop_state = 99, bool stop_on_pgood = false);
  uint64_t stages_down_edge(uint64_t from_edge) const;
  uint64_t stages_up_edge(uint64_t from_edge) const;
  uint64_t dac_up_edge(uint64_t from_edge) const;
  std::vector<LogEntry> rail_entries() const;
  std::string describe(const LogEntry& entry) const;
  std::string state_name(uint32_t state) const { return kStateNames[std::min<uint32_t>(state, 7)]; }

  uint64_t counted_rise_after(uint64_t edge) const;
  uint64_t clear_cycle_after(uint64_t raised_edge) const;
  void find_tick_phase();
  uint64_t first_tick_from(uint64_t cycle) const;
  uint64_t expected_leave(uint64_t entry_edge, uint64_t clear_cycle) const;
  uint64_t expected_first_step(uint64_t entry_edge, uint64_t clear_cycle) const;
  int entry_index(const Edge& rise) const { return cause_ == Cause::kOcPhase ? rise.index : 0; }

  void check_condition(const Edge* rise, uint64_t arm_edge);
  void check_stages_off(const std::string& name, uint64_t from_edge, uint64_t to_edge);
  uint64_t check_response_timing(const std::string& name, uint64_t raised, bool from_regulation);
  void check_restart_edge(const std::string& name, uint64_t restart, uint64_t expected, uint64_t entry_edge,
                          uint64_t clear_cycle);
  void check_softstart(const std::string& name, uint64_t from_edge, uint64_t to_edge = UINT64_MAX);
  void check_states(const std::string& name, uint64_t from_edge, uint64_t to_edge, uint32_t state);
  void check_counts(const std::string& name, uint64_t from_edge, uint64_t to_edge, uint32_t count);
  void check_entries(const std::vector<ExpectedEntry>& expected);
  void move_load_after_fault();
  uint64_t clear_and_restart(uint64_t down_edge);
  uint64_t run_restart_bound(uint64_t raised, std::vector<ExpectedEntry>& expected);
};

void Protect::read_limits() {
  uint32_t word = 0;
  session_.read("OV_CFG", word);
  limits_.ov_threshold = session_.field_of("OV_CFG", "THRESHOLD", word);
  limits_.ov_count = session_.field_of("OV_CFG", "COUNT", word);
  session_.read("UV_CFG", word);
  limits_.uv_threshold = session_.field_of("UV_CFG", "THRESHOLD", word);
  limits_.uv_count = session_.field_of("UV_CFG", "COUNT", word);
  session_.read("OC_PHASE_CFG", word);
  limits_.oc_limit = session_.field_of("OC_PHASE_CFG", "LIMIT", word);
  limits_.oc_count = session_.field_of("OC_PHASE_CFG", "COUNT", word);
  session_.read("OC_TOTAL_CFG", word);
  limits_.total_limit = session_.field_of("OC_TOTAL_CFG", "LIMIT", word);
  limits_.total_count = session_.field_of("OC_TOTAL_CFG", "COUNT", word);
  session_.read("OT_CFG", word);
  limits_.ot_limit = session_.field_of("OT_CFG", "LIMIT", word);
  limits_.ot_hysteresis = session_.field_of("OT_CFG", "HYSTERESIS", word);
  session_.read("HICCUP_CFG", word);
  limits_.hiccup_wait_us = session_.field_of("HICCUP_CFG", "WAIT_US", word);
  limits_.hiccup_max = session_.field_of("HICCUP_CFG", "MAX", word);
  session_.read("REF_CFG", word);
  limits_.ss_step = session_.field_of("REF_CFG", "SS_STEP", word);
  limits_.tick_div = session_.field_of("REF_CFG", "TICK_DIV", word);
  session_.read("VBOOT", word);
  limits_.vboot = session_.field_of("VBOOT", "CODE", word);
  for (int phase = 0; phase < kNumPhases; ++phase) {
    session_.read("ISNS_CAL[" + std::to_string(phase) + "]", word);
    limits_.isns_offset[phase] = session_.field_of("ISNS_CAL[0]", "OFFSET", word);
    limits_.isns_gain[phase] = session_.field_of("ISNS_CAL[0]", "GAIN", word);
  }
}

StateRead Protect::read_state() {
  uint32_t status = 0;
  session_.read("STATUS", status);
  StateRead read{now_edge(), session_.field_of("STATUS", "RAIL_STATE", status),
                 session_.field_of("STATUS", "HICCUP_COUNT", status)};
  if (reads_.empty() || reads_.back().state != read.state || reads_.back().hiccups != read.hiccups) {
    report_.out() << format("  %.3f us: RAIL_STATE %s, HICCUP_COUNT %u\n", ps_to_us(bench_.now_ps()),
                            state_name(read.state).c_str(), read.hiccups);
  }
  reads_.push_back(read);
  return read;
}

// Run with STATUS read every 0.1 us; true once the state or power good is seen
bool Protect::run_watching(uint64_t until_ps, uint32_t stop_state, bool stop_on_pgood) {
  while (bench_.now_ps() < until_ps) {
    session_.run_until(std::min(until_ps, bench_.now_ps() + kStatusPollPs), kLogPollPs);
    const StateRead read = read_state();
    if (read.state == stop_state) return true;
    if (stop_on_pgood && bench_.outputs().pgood) return true;
  }
  return false;
}

uint64_t Protect::stages_down_edge(uint64_t from_edge) const {
  const auto& outputs = watch_->outputs();
  for (uint64_t edge = from_edge; edge < outputs.size(); ++edge) {
    if (outputs[edge].ps_en == 0) return edge;
  }
  return 0;
}

uint64_t Protect::stages_up_edge(uint64_t from_edge) const {
  const auto& outputs = watch_->outputs();
  for (uint64_t edge = from_edge; edge < outputs.size(); ++edge) {
    if (outputs[edge].ps_en != 0) return edge;
  }
  return 0;
}

uint64_t Protect::dac_up_edge(uint64_t from_edge) const {
  const auto& outputs = watch_->outputs();
  for (uint64_t edge = from_edge; edge < outputs.size(); ++edge) {
    if (outputs[edge].dac != 0) return edge;
  }
  return 0;
}

// Cycle F in which the condition rises after an edge, or 0. Undervoltage
// counts only in REGULATE, which power good shows in the same cycle, so a
// flag that stands at the REGULATE entry rises there.
uint64_t Protect::counted_rise_after(uint64_t edge) const {
  const Edge* rise = watch_->rise_after(edge);
  if (rise == nullptr) return 0;
  if (cause_ != Cause::kUv) return rise->edge;
  const Edge* fall = watch_->fall_after(rise->edge);
  const auto& outputs = watch_->outputs();
  const uint64_t last = fall != nullptr ? fall->edge : outputs.size();
  for (uint64_t cycle = rise->edge; cycle < last && cycle < outputs.size(); ++cycle) {
    if (outputs[cycle].pgood) return cycle;
  }
  return fall != nullptr ? counted_rise_after(fall->edge) : 0;
}

// First cycle after a response in which the flag is low; undervoltage is
// masked from the edge at which power good falls
uint64_t Protect::clear_cycle_after(uint64_t raised_edge) const {
  const uint64_t entry = raised_edge + 1;
  if (cause_ == Cause::kUv) return entry;
  const Edge* fall = watch_->fall_after(raised_edge);
  if (fall == nullptr) return 0;
  return std::max(fall->edge, entry);
}

// Tick phase from the first soft-start: a tick in cycle t steps the code at
// edge t+1
void Protect::find_tick_phase() {
  const uint64_t first = dac_up_edge(1);
  tick_known_ = first != 0;
  if (tick_known_) tick_phase_ = (first - 1) % (limits_.tick_div + 1);
}

uint64_t Protect::first_tick_from(uint64_t cycle) const {
  const uint64_t period = limits_.tick_div + 1;
  const uint64_t offset = (tick_phase_ + period - cycle % period) % period;
  return cycle + offset;
}

// First soft-start step after a fault state entered at edge S. Ticks in
// cycles S and later count, each from the edge after it. The state is left
// at the edge after the first cycle in which WAIT_US ticks are counted and
// the condition has been seen clear, and the code steps at the edge after
// the first tick in SOFTSTART.
uint64_t Protect::expected_leave(uint64_t entry_edge, uint64_t clear_cycle) const {
  const uint64_t period = limits_.tick_div + 1;
  uint64_t counted = entry_edge;
  if (limits_.hiccup_wait_us > 0) {
    counted = first_tick_from(entry_edge) + uint64_t{limits_.hiccup_wait_us - 1} * period + 1;
  }
  return std::max(counted, clear_cycle) + 1;
}

uint64_t Protect::expected_first_step(uint64_t entry_edge, uint64_t clear_cycle) const {
  return first_tick_from(expected_leave(entry_edge, clear_cycle)) + 1;
}

std::vector<LogEntry> Protect::rail_entries() const {
  std::vector<LogEntry> entries;
  for (size_t index = arm_log_; index < session_.log().size(); ++index) {
    if (session_.log()[index].source == kSourceRail) entries.push_back(session_.log()[index]);
  }
  return entries;
}

std::string Protect::describe(const LogEntry& entry) const {
  return format("source %d index %d cause %d action %d repeats %d, stamp %u us, read at %.3f us", entry.source,
                entry.index, entry.cause, entry.action, entry.repeats, entry.time_us, ps_to_us(entry.seen_ps));
}

// The condition rose from the samples, and the plant really crossed
void Protect::check_condition(const Edge* rise, uint64_t arm_edge) {
  std::vector<std::string> misses;
  std::string figures;
  const double release_us = ps_to_us(arm_edge * kClockPeriodPs);
  if (rise == nullptr) {
    misses.push_back(format("the samples never raised %s after %.3f us", cause_name(), release_us));
    report_.check("condition", false, "no rise", misses);
    return;
  }
  const uint64_t from_ps = arm_edge * kClockPeriodPs;
  const uint64_t to_ps = rise->edge * kClockPeriodPs;
  switch (cause_) {
    case Cause::kOv: {
      const double threshold = limits_.ov_threshold * kAdcLsbV;
      double worst = 0.0;
      for (const auto& point : bench_.rail().points()) {
        if (point.time_ps >= from_ps && point.time_ps <= to_ps) worst = std::max(worst, point.vout_max - static_cast<double>(point.vref));
      }
      figures = format("OV_CFG.THRESHOLD %.1f mV, COUNT %u: Vout rose %.1f mV over the reference before the rise at "
                       "edge %llu, lowest sample %d LSB",
                       threshold * 1e3, limits_.ov_count, worst * 1e3, static_cast<unsigned long long>(rise->edge),
                       watch_->extreme());
      if (worst <= threshold) misses.push_back("the plant's output never went over the threshold");
      break;
    }
    case Cause::kUv: {
      const double threshold = limits_.uv_threshold * kAdcLsbV;
      double worst = 0.0;
      for (const auto& point : bench_.rail().points()) {
        if (point.time_ps >= from_ps && point.time_ps <= to_ps) worst = std::max(worst, static_cast<double>(point.vref) - point.vout_min);
      }
      figures = format("UV_CFG.THRESHOLD %.1f mV, COUNT %u: Vout fell %.1f mV under the reference before the rise at "
                       "edge %llu, highest sample %d LSB",
                       threshold * 1e3, limits_.uv_count, worst * 1e3, static_cast<unsigned long long>(rise->edge),
                       watch_->extreme());
      if (worst <= threshold) misses.push_back("the plant's output never went under the threshold");
      break;
    }
    case Cause::kOcPhase: {
      double worst = 0.0;
      for (const auto& point : bench_.rail().points()) {
        if (point.time_ps < from_ps || point.time_ps > to_ps) continue;
        for (int phase = 0; phase < session_.enabled_phases(); ++phase) {
          worst = std::max(worst, static_cast<double>(point.phase_current[phase]));
        }
      }
      figures = format("OC_PHASE_CFG.LIMIT %.1f A, COUNT %u: phase %d over it, highest corrected sample %.1f A, "
                       "largest phase current %.1f A",
                       limits_.oc_limit / 10.0, limits_.oc_count, rise->index, watch_->extreme() / 10.0, worst);
      if (watch_->extreme() <= static_cast<int>(limits_.oc_limit)) misses.push_back("no corrected sample over the limit");
      break;
    }
    case Cause::kOcTotal: {
      double worst = 0.0;
      for (const auto& point : bench_.rail().points()) {
        if (point.time_ps < from_ps || point.time_ps > to_ps) continue;
        double total = 0.0;
        for (int phase = 0; phase < session_.enabled_phases(); ++phase) total += point.phase_current[phase];
        worst = std::max(worst, total);
      }
      figures = format("OC_TOTAL_CFG.LIMIT %.1f A, COUNT %u: highest corrected sum %.1f A, largest total inductor "
                       "current %.1f A",
                       limits_.total_limit / 10.0, limits_.total_count, watch_->extreme() / 10.0, worst);
      if (watch_->extreme() <= static_cast<int>(limits_.total_limit)) misses.push_back("no corrected sum over the limit");
      break;
    }
    case Cause::kOt: {
      const double limit = limits_.ot_limit * kTempLsbC;
      const double temp = bench_.temperature_at(to_ps);
      figures = format("OT_CFG.LIMIT %.2f C: %.2f C at the rise, highest sample %.3f C", limit, temp,
                       watch_->extreme() * kTempLsbC);
      if (temp <= limit) misses.push_back("the die was not over the limit at the rise");
      break;
    }
  }
  report_.check("condition", misses.empty(), figures, misses);
}

void Protect::check_stages_off(const std::string& name, uint64_t from_edge, uint64_t to_edge) {
  std::vector<std::string> misses;
  const auto& outputs = watch_->outputs();
  if (from_edge == 0 || to_edge <= from_edge || to_edge > outputs.size()) {
    misses.push_back(format("no span to check (edges %llu to %llu)", static_cast<unsigned long long>(from_edge),
                            static_cast<unsigned long long>(to_edge)));
  }
  for (uint64_t edge = from_edge; misses.empty() && edge < to_edge; ++edge) {
    const Outputs& out = outputs[edge];
    if (out.ps_en != 0 || out.pwm != 0 || out.dac != 0 || out.pgood) {
      misses.push_back(format("edge %llu: ps_en %02x pwm %02x dac %u pgood %d",
                              static_cast<unsigned long long>(edge), out.ps_en, out.pwm, out.dac, out.pgood));
    }
  }
  report_.check(name, misses.empty(),
                format("every ps_en_o and ps_pwm_o low, code 0 and power good low from edge %llu to %llu (%.2f us)",
                       static_cast<unsigned long long>(from_edge), static_cast<unsigned long long>(to_edge),
                       ps_to_us((to_edge - std::min(to_edge, from_edge)) * kClockPeriodPs)),
                misses);
}

// The state, power good and the alert change at edge F+1, and every stage
// enable and pulse is low from edge F+2
uint64_t Protect::check_response_timing(const std::string& name, uint64_t raised, bool from_regulation) {
  const auto& outputs = watch_->outputs();
  std::vector<std::string> misses;
  if (raised + 3 > outputs.size()) {
    report_.fail(name, format("the run ended before edge %llu", static_cast<unsigned long long>(raised + 2)));
    return 0;
  }
  const Outputs& before = outputs[raised];
  const Outputs& entry = outputs[raised + 1];
  const Outputs& off = outputs[raised + 2];
  if (from_regulation && !before.pgood) misses.push_back("power good already low at edge F");
  if (entry.pgood) misses.push_back("power good still high at edge F+1");
  if (!entry.alert) misses.push_back("fault_alert_o low at edge F+1");
  if (before.ps_en != 0 && entry.ps_en == 0) misses.push_back("every ps_en_o already low at edge F+1");
  if (off.ps_en != 0 || off.pwm != 0) {
    misses.push_back(format("edge F+2: ps_en_o %02x, ps_pwm_o %02x", off.ps_en, off.pwm));
  }
  report_.check(name, misses.empty(),
                format("condition raised at edge F = %llu (%.3f us): at F+1 power good %d, alert %d, stages %02x; at "
                       "F+2 stages %02x, pulses %02x; alert at F %d",
                       static_cast<unsigned long long>(raised), ps_to_us(raised * kClockPeriodPs), entry.pgood,
                       entry.alert, entry.ps_en, off.ps_en, off.pwm, before.alert),
                misses);
  return raised + 2;
}

// First soft-start step exactly where the off-time rule puts it
void Protect::check_restart_edge(const std::string& name, uint64_t restart, uint64_t expected, uint64_t entry_edge,
                                 uint64_t clear_cycle) {
  std::vector<std::string> misses;
  if (!tick_known_) misses.push_back("the tick phase is unknown, since the first soft-start was not seen");
  if (restart == 0) misses.push_back("the code never left 0");
  if (clear_cycle == 0) misses.push_back("the condition never cleared in the samples");
  if (misses.empty() && restart != expected) {
    misses.push_back(format("first soft-start step at edge %llu, %lld edges from the expected %llu",
                            static_cast<unsigned long long>(restart),
                            static_cast<long long>(restart) - static_cast<long long>(expected),
                            static_cast<unsigned long long>(expected)));
  }
  report_.check(name, misses.empty(),
                format("fault state from edge %llu, condition clear in cycle %llu, HICCUP_CFG.WAIT_US %u: first "
                       "soft-start step at edge %llu (%.3f us after the entry), expected %llu",
                       static_cast<unsigned long long>(entry_edge), static_cast<unsigned long long>(clear_cycle),
                       limits_.hiccup_wait_us, static_cast<unsigned long long>(restart),
                       ps_to_us((restart - std::min(restart, entry_edge)) * kClockPeriodPs),
                       static_cast<unsigned long long>(expected)),
                misses);
}

// Code from 0 in steps of SS_STEP at the ticks up to VBOOT, or up to the
// edge that answers the next response
void Protect::check_softstart(const std::string& name, uint64_t from_edge, uint64_t to_edge) {
  std::vector<std::string> misses;
  const auto& outputs = watch_->outputs();
  uint32_t code = 0;
  uint64_t steps = 0;
  uint64_t last_step = 0;
  const uint64_t tick = limits_.tick_div + 1;
  const uint64_t last = std::min<uint64_t>(outputs.size(), to_edge);
  for (uint64_t edge = from_edge; edge < last && code < limits_.vboot; ++edge) {
    if (outputs[edge].dac == code) continue;
    const uint32_t expected = std::min(code + limits_.ss_step, limits_.vboot);
    if (outputs[edge].dac != expected && misses.size() < 5) {
      misses.push_back(format("edge %llu: code %u after %u, expected %u", static_cast<unsigned long long>(edge),
                              outputs[edge].dac, code, expected));
    }
    if (last_step != 0 && edge - last_step != tick && misses.size() < 5) {
      misses.push_back(format("edge %llu: step %llu edges after the last, tick every %llu",
                              static_cast<unsigned long long>(edge),
                              static_cast<unsigned long long>(edge - last_step),
                              static_cast<unsigned long long>(tick)));
    }
    last_step = edge;
    code = outputs[edge].dac;
    ++steps;
  }
  const bool cut = to_edge != UINT64_MAX;
  if (!cut && code != limits_.vboot) misses.push_back(format("the code reached %u, not VBOOT %u", code, limits_.vboot));
  if (steps == 0) misses.push_back("the code never stepped");
  report_.check(name, misses.empty(),
                format("%llu steps of %u from edge %llu up to %u%s", static_cast<unsigned long long>(steps),
                       limits_.ss_step, static_cast<unsigned long long>(from_edge), code,
                       cut ? format(" before edge %llu", static_cast<unsigned long long>(to_edge)).c_str() : ""),
                misses);
}

void Protect::check_states(const std::string& name, uint64_t from_edge, uint64_t to_edge, uint32_t state) {
  std::vector<std::string> misses;
  int reads = 0;
  for (const auto& read : reads_) {
    if (read.edge < from_edge || read.edge > to_edge) continue;
    ++reads;
    if (read.state != state && misses.size() < 5) {
      misses.push_back(format("edge %llu: %s", static_cast<unsigned long long>(read.edge), state_name(read.state).c_str()));
    }
  }
  if (reads == 0) misses.push_back("no STATUS read in the span");
  report_.check(name, misses.empty(),
                format("%d STATUS reads from %.3f us to %.3f us show %s", reads, ps_to_us(from_edge * kClockPeriodPs),
                       ps_to_us(to_edge * kClockPeriodPs), state_name(state).c_str()),
                misses);
}

void Protect::check_counts(const std::string& name, uint64_t from_edge, uint64_t to_edge, uint32_t count) {
  std::vector<std::string> misses;
  int reads = 0;
  for (const auto& read : reads_) {
    if (read.edge < from_edge || read.edge > to_edge) continue;
    ++reads;
    if (read.hiccups != count && misses.size() < 5) {
      misses.push_back(format("edge %llu: HICCUP_COUNT %u", static_cast<unsigned long long>(read.edge), read.hiccups));
    }
  }
  if (reads == 0) misses.push_back("no STATUS read in the span");
  report_.check(name, misses.empty(),
                format("%d STATUS reads from %.3f us to %.3f us show HICCUP_COUNT %u", reads,
                       ps_to_us(from_edge * kClockPeriodPs), ps_to_us(to_edge * kClockPeriodPs), count),
                misses);
}

// Every entry since the rail was armed, in order: source rail, index, cause,
// action, repeat count 1 and the stamp of the raising cycle
void Protect::check_entries(const std::vector<ExpectedEntry>& expected) {
  const std::vector<LogEntry> entries = rail_entries();
  std::vector<std::string> misses;
  std::string seen;
  for (const auto& entry : entries) seen += format(" %d/%d/%d", entry.cause, entry.action, entry.index);
  if (entries.size() != expected.size()) {
    misses.push_back(format("%zu entries, expected %zu", entries.size(), expected.size()));
  }
  const uint64_t release_ps = bench_.reset_release_edge() * kClockPeriodPs;
  for (size_t index = 0; index < std::min(entries.size(), expected.size()); ++index) {
    const LogEntry& entry = entries[index];
    const ExpectedEntry& want = expected[index];
    if (entry.source != kSourceRail || entry.cause != want.cause || entry.action != want.action ||
        entry.repeats != 1 || entry.index != want.index) {
      misses.push_back(format("entry %zu: %s, expected rail index %d cause %d action %d repeats 1", index,
                              describe(entry).c_str(), want.index, want.cause, want.action));
    }

    // The phase of the microsecond count is not given, so the stamp may be
    // up to 1 us from the raising cycle
    if (want.raised != 0) {
      const double offset = ps_to_us(want.raised * kClockPeriodPs - release_ps) - entry.time_us;
      if (offset <= -1.0 || offset >= 1.0) {
        misses.push_back(format("entry %zu: stamp %u us is %.3f us from the raising edge %llu", index, entry.time_us,
                                offset, static_cast<unsigned long long>(want.raised)));
      }
    }
  }
  std::string wanted;
  for (const auto& item : expected) wanted += format(" %d/%d/%d", item.cause, item.action, item.index);
  report_.check("cause log",
                misses.empty(),
                format("cause/action/index logged:%s, expected:%s", seen.empty() ? " none" : seen.c_str(),
                       wanted.c_str()),
                misses);
}

// Take the load back to its first value so that the restart can regulate
void Protect::move_load_after_fault() {
  const SimOptions& options = session_.options();
  const bool overcurrent = cause_ == Cause::kOcPhase || cause_ == Cause::kOcTotal;
  if (!overcurrent && !(options.persistent && cause_ == Cause::kUv)) return;
  bench_.plant().move_load(bench_.now_ps() * 1e-12, options.load.from);
  report_.out() << format("  %.3f us: load back to %.1f A\n", ps_to_us(bench_.now_ps()), options.load.from);
}

// FAULT_CLEAR with RAIL_EN still set: OFF, then a full start from CALIBRATE
uint64_t Protect::clear_and_restart(uint64_t down_edge) {
  const uint64_t clear_from = now_edge();
  session_.modify("CTRL", {{"FAULT_CLEAR", 1}});
  const StateRead cleared = read_state();
  const uint64_t clear_edge = now_edge();
  std::vector<std::string> misses;
  if (cleared.state != kStateOff && cleared.state != kStateCalibrate) {
    misses.push_back("RAIL_STATE " + state_name(cleared.state) + " after FAULT_CLEAR");
  }
  if (cleared.hiccups != 0) misses.push_back(format("HICCUP_COUNT %u after FAULT_CLEAR", cleared.hiccups));
  const bool back = run_watching(bench_.now_ps() + kRestartBudgetPs, 99, true);
  bool calibrate_seen = false;
  for (const auto& read : reads_) calibrate_seen = calibrate_seen || (read.edge > clear_edge && read.state == kStateCalibrate);
  if (!calibrate_seen) misses.push_back("no CALIBRATE read after FAULT_CLEAR");
  if (!back) misses.push_back("power good did not return");
  check_stages_off("stages off while latched", down_edge, clear_from);
  report_.check("restart after FAULT_CLEAR", misses.empty(),
                format("%s after FAULT_CLEAR, HICCUP_COUNT %u, power good again at %.3f us",
                       state_name(cleared.state).c_str(), cleared.hiccups, ps_to_us(bench_.now_ps())),
                misses);
  check_softstart("restart soft-start", clear_edge);
  return bench_.now_ps();
}

// A condition that returns after every restart: HICCUP_CFG.MAX shutdowns,
// each left by the off-time rule, then the latch with the hiccup-limit entry
uint64_t Protect::run_restart_bound(uint64_t raised, std::vector<ExpectedEntry>& expected) {
  const SimOptions& options = session_.options();
  std::ostream& out = report_.out();
  uint64_t last_down = raised + 2;
  std::vector<std::string> gaps;
  for (uint32_t restart = 1; restart <= limits_.hiccup_max; ++restart) {
    const std::string label = format(" %u", restart);
    const uint64_t entry_edge = raised + 1;

    // Off for the minimum time, then soft-start from 0
    uint64_t restart_edge = 0;
    const uint64_t budget = bench_.now_ps() + kRestartBudgetPs;
    while (bench_.now_ps() < budget && restart_edge == 0) {
      run_watching(std::min(budget, bench_.now_ps() + kPsPerUs));
      restart_edge = dac_up_edge(raised + 2);
    }
    const uint64_t clear_cycle = clear_cycle_after(raised);
    const uint64_t expected_step = expected_first_step(entry_edge, clear_cycle);
    check_restart_edge("restart" + label + " after the off time", restart_edge, expected_step, entry_edge, clear_cycle);
    if (restart_edge == 0) return 0;
    // The soft-start hold can release the stages before the first code step
    const uint64_t leave = expected_leave(entry_edge, clear_cycle);
    check_stages_off("stages off in FAULT_OFF" + label, raised + 2, std::min(leave, restart_edge));
    check_states("FAULT_OFF" + label, entry_edge + 8, leave - 8, kStateFaultOff);
    if (restart_edge > leave + kSoftstartReadEdges) {
      check_states("SOFTSTART entry" + label, leave + 8, restart_edge, kStateSoftstart);
    }
    check_counts("hiccup count" + label, entry_edge + 8, restart_edge, restart);
    gaps.push_back(format("%.3f", ps_to_us((restart_edge - entry_edge) * kClockPeriodPs)));

    // The undervoltage load steps again soon after power good returns
    if (cause_ == Cause::kUv) {
      const bool back = run_watching(bench_.now_ps() + kRestartBudgetPs, 99, true);
      if (!back) {
        report_.fail("power good" + label, "power good did not return after the restart");
        return 0;
      }
      const uint64_t step_ps = bench_.now_ps() + kRestepPs;
      bench_.plant().move_load(step_ps * 1e-12, options.load.to);
      out << format("  power good at %.3f us, load to %.1f A at %.3f us\n", ps_to_us(bench_.now_ps()), options.load.to,
                    ps_to_us(step_ps));
    }

    // The next response, a latch once the count stands at MAX
    const bool last = restart == limits_.hiccup_max;
    const uint32_t state = last ? kStateLatched : kStateFaultOff;
    const uint64_t from_edge = now_edge();
    const bool seen = run_watching(bench_.now_ps() + kRestartBudgetPs, state);
    const uint64_t next = counted_rise_after(restart_edge);
    if (!seen || next == 0) {
      report_.fail("response" + format(" %u", restart + 1),
                   format("no %s after restart %u (from %.3f us)", last ? "latch" : "shutdown", restart,
                          ps_to_us(from_edge * kClockPeriodPs)));
      session_.print_log();
      return 0;
    }
    const Edge* rise = watch_->rise_after(restart_edge);
    const int index = rise != nullptr ? entry_index(*rise) : -1;
    out << format("%s raised again at edge %llu (%.3f us), %s\n", cause_name(), static_cast<unsigned long long>(next),
                  ps_to_us(next * kClockPeriodPs), last ? "latch expected" : "shutdown expected");
    check_softstart("restart soft-start" + label, restart_edge - 1, cause_ == Cause::kUv ? UINT64_MAX : next + 1);
    last_down = check_response_timing("response timing" + format(" %u", restart + 1), next, cause_ == Cause::kUv);
    expected.push_back({cause_code(), last ? kActionLatch : kActionShutdown, index, next});
    if (cause_ == Cause::kUv && !last) move_load_after_fault();
    raised = next;
  }

  // Held in LATCHED with the count at MAX
  run_watching(bench_.now_ps() + kLatchHoldPs);
  expected.push_back({kCauseHiccupLimit, kActionLatch, 0, raised});
  check_states("latched at the restart bound", raised + 1 + kStatusPollPs / kClockPeriodPs, now_edge(), kStateLatched);
  check_counts("hiccup count at the latch", raised + 1 + kStatusPollPs / kClockPeriodPs, now_edge(),
               limits_.hiccup_max);
  out << "  FAULT_OFF entry to the first soft-start step in us:";
  for (const auto& gap : gaps) out << " " << gap;
  out << "\n";

  // Restart with the stimulus removed
  bench_.plant().move_load(bench_.now_ps() * 1e-12, options.load.from);
  out << format("  %.3f us: load back to %.1f A\n", ps_to_us(bench_.now_ps()), options.load.from);
  const uint64_t window = clear_and_restart(last_down);
  run_watching(bench_.now_ps() + 20 * kPsPerUs);
  return window;
}

int Protect::run() {
  const SimOptions& options = session_.options();
  std::ostream& out = report_.out();

  // Configure with the response under test
  out << "reset for " << kResetEdges << " cycles\n";
  bench_.reset(kResetEdges);
  std::vector<Setting> settings = session_.settings(true);
  settings.push_back({response_register(), "RESPONSE", static_cast<uint32_t>(response_)});
  const bool configured = session_.configure(settings);
  read_limits();
  ProtectWatch watch(cause_, limits_, session_.phase_mask());
  watch_ = &watch;
  bench_.add_observer(&watch);
  session_.enable_rail();
  if (!configured) return report_.finish();
  if (options.persistent && response_ != Response::kShutdown) {
    report_.fail("setup", "--persistent needs the shutdown response");
    return report_.finish();
  }
  if (options.persistent && cause_ != Cause::kUv && cause_ != Cause::kOcPhase && cause_ != Cause::kOcTotal) {
    report_.fail("setup", "--persistent needs uv, oc_phase or oc_total");
    return report_.finish();
  }

  int oc_phase = -1;
  if (cause_ == Cause::kOcPhase) {
    double offset = 0.0;
    for (size_t index = 0; index < options.isns_offset.size(); ++index) {
      if (options.isns_offset[index] > offset) {
        offset = options.isns_offset[index];
        oc_phase = static_cast<int>(index);
      }
    }
    if (oc_phase < 0) {
      report_.fail("setup", "per-phase overcurrent needs --isns-offset on one phase");
      return report_.finish();
    }
    bench_.pulses().set_idle_exempt(1u << oc_phase);
  }

  // Regulation before the event, with no rail cause
  const uint64_t arm_ps = to_ps(options.step_at_s) - kArmQuietPs;
  session_.run_until(arm_ps, kLogPollPs);
  const StateRead armed = read_state();
  const uint64_t pgood_ps = bench_.rail().pgood_rise_ps();
  arm_log_ = session_.log().size();
  find_tick_phase();
  {
    std::vector<std::string> misses;
    if (pgood_ps == 0) misses.push_back("power good never rose before the event");
    if (armed.state != kStateRegulate) misses.push_back("RAIL_STATE " + state_name(armed.state));
    for (const auto& entry : session_.log()) {
      if (entry.source == kSourceRail) misses.push_back("rail entry before the event: " + describe(entry));
    }
    if (watch.flag()) misses.push_back("the condition already stands");
    if (!tick_known_) misses.push_back("no soft-start step seen, so the tick phase is unknown");
    report_.check("regulation before the event", misses.empty(),
                  format("power good at %.3f us, %s at %.3f us, %zu entries logged, tick in cycles %llu modulo %u",
                         ps_to_us(pgood_ps), state_name(armed.state).c_str(), ps_to_us(arm_ps), session_.log().size(),
                         static_cast<unsigned long long>(tick_phase_), limits_.tick_div + 1),
                  misses);
    if (!misses.empty()) return report_.finish();
  }
  check_softstart("startup soft-start", 1);
  const uint64_t arm_edge = now_edge();
  watch.reset_extreme();

  // Wait for the response
  const uint32_t response_state = state_of_response(response_);
  const uint64_t budget = bench_.now_ps() + kResponseBudgetPs;
  bool seen = false;
  if (response_ == Response::kLog) {
    while (bench_.now_ps() < budget && !seen) {
      session_.run_until(std::min(budget, bench_.now_ps() + kStatusPollPs), kLogPollPs);
      read_state();
      seen = session_.log().size() > arm_log_;
    }
  } else {
    seen = run_watching(budget, response_state);
  }
  const Edge* rise = watch.rise_after(arm_edge);
  const uint64_t raised = counted_rise_after(arm_edge);
  check_condition(rise, arm_edge);
  if (!seen || rise == nullptr || raised == 0) {
    report_.fail("response", format("no %s response within %.0f us of %.3f us", kResponseNames[static_cast<int>(response_)],
                                    ps_to_us(kResponseBudgetPs), ps_to_us(arm_ps)));
    session_.print_log();
    return report_.finish();
  }
  Edge first_rise = *rise;
  first_rise.edge = raised;
  oc_index_ = first_rise.index;
  const uint64_t response_edge = now_edge();
  out << format("%s raised in cycle %llu (%.3f us), %s seen at %.3f us\n", cause_name(),
                static_cast<unsigned long long>(first_rise.edge), ps_to_us(first_rise.edge * kClockPeriodPs),
                kResponseNames[static_cast<int>(response_)], ps_to_us(bench_.now_ps()));
  uint64_t down = stages_down_edge(first_rise.edge);
  if (response_ != Response::kLog) {
    down = check_response_timing("response timing", first_rise.edge, true);
    if (!options.persistent || cause_ == Cause::kUv) move_load_after_fault();
  }
  if (cause_ == Cause::kOcPhase) {
    report_.check("overcurrent index", first_rise.index == oc_phase,
                  format("lowest phase over the limit %d, offset on phase %d", first_rise.index, oc_phase));
  }

  // Response-specific sequence
  const int first_index = entry_index(first_rise);
  std::vector<ExpectedEntry> expected{{cause_code(), action_of(response_), first_index, first_rise.edge}};
  uint64_t window_from_ps = 0;
  switch (response_) {
    case Response::kLatch: {
      // Held through the hold time, then FAULT_CLEAR with RAIL_EN still set
      run_watching(bench_.now_ps() + kLatchHoldPs);
      const uint64_t hold_end = now_edge();
      check_states("latched", response_edge, hold_end, kStateLatched);
      if (cause_ == Cause::kOt) {
        // Still hot: the restart is answered again at the SOFTSTART entry
        session_.modify("CTRL", {{"FAULT_CLEAR", 1}});
        const StateRead cleared = read_state();
        report_.check("fault clear while hot", cleared.state == kStateOff || cleared.state == kStateCalibrate,
                      "RAIL_STATE " + state_name(cleared.state) + " after FAULT_CLEAR");
        const uint64_t clear_edge = now_edge();
        const bool relatched = run_watching(bench_.now_ps() + kRestartBudgetPs, kStateLatched);
        const uint64_t soft = stages_up_edge(clear_edge);
        std::vector<std::string> misses;
        if (!relatched) misses.push_back("the rail did not latch again");
        bool softstart_seen = false;
        for (const auto& read : reads_) softstart_seen = softstart_seen || (read.edge > clear_edge && read.state == kStateSoftstart);
        if (bench_.rail().pgood_fall_count() != 1) misses.push_back("power good rose again while hot");
        report_.check("answered at SOFTSTART entry", misses.empty(),
                      format("LATCHED again at %.3f us, SOFTSTART read %s, stages %s", ps_to_us(bench_.now_ps()),
                             softstart_seen ? "yes" : "no", soft ? "enabled" : "never enabled"),
                      misses);
        expected.push_back({cause_code(), kActionLatch, 0, 0});
        session_.modify(response_register(), {{"LIMIT", limits_.ot_limit + 2 * limits_.ot_hysteresis + 400}});
        session_.modify("CTRL", {{"COMMIT", 1}});
        session_.run_until(bench_.now_ps() + 25 * kPsPerUs, kLogPollPs);
      }
      window_from_ps = clear_and_restart(down);
      run_watching(bench_.now_ps() + 20 * kPsPerUs);
      break;
    }
    case Response::kShutdown: {
      if (options.persistent) {
        window_from_ps = run_restart_bound(first_rise.edge, expected);
        if (window_from_ps == 0) return report_.finish();
        break;
      }

      // FAULT_OFF until the condition has cleared and WAIT_US has passed, then SOFTSTART
      const bool back = run_watching(bench_.now_ps() + kRestartBudgetPs, 99, true);
      const uint64_t entry_edge = first_rise.edge + 1;
      const uint64_t clear_cycle = clear_cycle_after(first_rise.edge);
      const uint64_t restart = dac_up_edge(down);
      report_.check("power good after the restart", back, format("power good again at %.3f us", ps_to_us(bench_.now_ps())));
      check_restart_edge("restart when cleared", restart, expected_first_step(entry_edge, clear_cycle), entry_edge,
                         clear_cycle);
      const uint64_t leave = expected_leave(entry_edge, clear_cycle);
      check_stages_off("stages off in FAULT_OFF", down, std::min(leave, restart ? restart : now_edge()));
      check_states("FAULT_OFF", entry_edge + 8, leave - 8, kStateFaultOff);
      if (restart > leave + kSoftstartReadEdges) check_states("SOFTSTART entry", leave + 8, restart, kStateSoftstart);
      check_counts("hiccup count", entry_edge + 8, restart ? restart : now_edge(), 1);
      if (restart != 0) check_softstart("restart soft-start", restart - 1);
      window_from_ps = bench_.now_ps();
      run_watching(bench_.now_ps() + 20 * kPsPerUs);
      break;
    }
    case Response::kHiccup: {
      // HICCUP_WAIT for WAIT_US, then soft-start
      const StateRead during = read_state();
      report_.check("hiccup count", during.hiccups == 1,
                    format("HICCUP_COUNT %u in HICCUP_WAIT, expected 1", during.hiccups));
      const uint64_t wait_edges = uint64_t{limits_.hiccup_wait_us} * (limits_.tick_div + 1);
      const uint64_t tick = limits_.tick_div + 1;
      if (cause_ == Cause::kOt) {
        // The condition stands: each SOFTSTART entry is answered again until the limit
        const bool latched = run_watching(bench_.now_ps() + kRestartBudgetPs, kStateLatched);
        const uint64_t latched_edge = now_edge();
        for (uint32_t count = 2; count <= limits_.hiccup_max; ++count) {
          expected.push_back({cause_code(), kActionHiccup, 0, 0});
        }
        expected.push_back({cause_code(), kActionLatch, 0, 0});
        expected.push_back({kCauseHiccupLimit, kActionLatch, 0, 0});
        std::vector<std::string> misses;
        if (!latched) misses.push_back("the rail did not latch at the hiccup limit");
        uint32_t highest = 0;
        for (const auto& read : reads_) highest = std::max(highest, read.hiccups);
        if (highest != limits_.hiccup_max || reads_.back().hiccups != limits_.hiccup_max) {
          misses.push_back(format("HICCUP_COUNT reached %u and reads %u at the latch, HICCUP_CFG.MAX %u", highest,
                                  reads_.back().hiccups, limits_.hiccup_max));
        }
        if (bench_.rail().pgood_fall_count() != 1) misses.push_back("power good returned while hot");
        // Every wait lasts WAIT_US, and each SOFTSTART entry is answered
        // before its first tick, so only the count and the state show them
        std::vector<uint64_t> steps;
        uint32_t last_count = 0;
        for (const auto& read : reads_) {
          if (read.edge < response_edge) continue;
          if (read.hiccups != last_count || (read.state == kStateLatched && steps.size() == limits_.hiccup_max)) {
            steps.push_back(read.edge);
            last_count = read.hiccups;
          }
        }
        std::string spacing;
        for (size_t index = 1; index < steps.size(); ++index) {
          const uint64_t gap = steps[index] - steps[index - 1];
          spacing += format(" %.2f", ps_to_us(gap * kClockPeriodPs));
          if (gap + tick < wait_edges || gap > wait_edges + tick + kClearToRestartEdges + kStatusPollPs / kClockPeriodPs) {
            misses.push_back(format("answer %zu came %.3f us after the one before, HICCUP_CFG.WAIT_US %u", index + 1,
                                    ps_to_us(gap * kClockPeriodPs), limits_.hiccup_wait_us));
          }
        }
        if (steps.size() != limits_.hiccup_max + 1) {
          misses.push_back(format("%zu answers seen in the STATUS reads, expected %u", steps.size(), limits_.hiccup_max + 1));
        }
        out << "  spacing of the answers in us:" << spacing << "\n";
        report_.check("hiccup limit", misses.empty(),
                      format("LATCHED at %.3f us, HICCUP_COUNT %u, HICCUP_CFG.MAX %u", ps_to_us(bench_.now_ps()),
                             reads_.back().hiccups, limits_.hiccup_max),
                      misses);
        check_stages_off("stages off until the latch", down, now_edge());

        // Cool the limit down so that the restart can regulate
        session_.modify(response_register(), {{"LIMIT", limits_.ot_limit + 2 * limits_.ot_hysteresis + 400}});
        session_.modify("CTRL", {{"COMMIT", 1}});
        session_.run_until(bench_.now_ps() + 25 * kPsPerUs, kLogPollPs);
        window_from_ps = clear_and_restart(latched_edge);
        run_watching(bench_.now_ps() + 20 * kPsPerUs);
        break;
      }

      const bool back = run_watching(bench_.now_ps() + kRestartBudgetPs, 99, true);
      const uint64_t restart = dac_up_edge(down);
      const uint64_t entry_edge = first_rise.edge + 1;
      report_.check("power good after the restart", back, format("power good again at %.3f us", ps_to_us(bench_.now_ps())));
      check_restart_edge("restart after the wait", restart, expected_first_step(entry_edge, entry_edge), entry_edge,
                         entry_edge);
      const uint64_t leave = expected_leave(entry_edge, entry_edge);
      check_stages_off("stages off in HICCUP_WAIT", down, std::min(leave, restart ? restart : now_edge()));
      check_states("hiccup wait", entry_edge + 8, leave - 8, kStateHiccupWait);
      if (restart > leave + kSoftstartReadEdges) check_states("SOFTSTART entry", leave + 8, restart, kStateSoftstart);
      if (restart != 0) check_softstart("restart soft-start", restart - 1);
      const uint64_t regulate_ps = bench_.now_ps();
      const StateRead back_read = read_state();
      report_.check("hiccup count after the restart", back_read.hiccups == 1,
                    format("HICCUP_COUNT %u just after power good, expected 1", back_read.hiccups));

      if (cause_ == Cause::kOv) {
        // A second release within WAIT_US of REGULATE finds the count at MAX
        const double high = kPulseHighA;
        const double low = options.load.to;
        bench_.plant().move_load((regulate_ps + kPulseUpPs) * 1e-12, high);
        session_.run_until(regulate_ps + kPulseUpPs + kPsPerUs, kLogPollPs);
        bench_.plant().move_load((regulate_ps + kPulseDownPs) * 1e-12, low);
        out << format("  load to %.0f A at %.3f us and back to %.0f A at %.3f us\n", high,
                      ps_to_us(regulate_ps + kPulseUpPs), low, ps_to_us(regulate_ps + kPulseDownPs));
        const uint64_t second_from = now_edge();
        const bool latched = run_watching(regulate_ps + kPulseDownPs + 100 * kPsPerUs, kStateLatched);
        const Edge* second = watch.rise_after(second_from);
        std::vector<std::string> limit_misses;
        if (limits_.hiccup_max != 1) limit_misses.push_back(format("HICCUP_CFG.MAX %u, the run needs 1", limits_.hiccup_max));
        if (!latched) limit_misses.push_back("no latch at the second overvoltage");
        if (second == nullptr) limit_misses.push_back("the samples show no second overvoltage");
        const StateRead last = read_state();
        if (last.hiccups != limits_.hiccup_max) limit_misses.push_back(format("HICCUP_COUNT %u at the latch", last.hiccups));
        if (second != nullptr && second->edge * kClockPeriodPs > regulate_ps + uint64_t{limits_.hiccup_wait_us} * kPsPerUs) {
          limit_misses.push_back("the second overvoltage came after WAIT_US in REGULATE, so the count was cleared");
        }
        uint64_t second_down = now_edge();
        if (second != nullptr) second_down = check_response_timing("response timing at the limit", second->edge, true);
        report_.check("hiccup limit", limit_misses.empty(),
                      format("second overvoltage raised in cycle %llu, LATCHED at %.3f us, HICCUP_COUNT %u",
                             second ? static_cast<unsigned long long>(second->edge) : 0ULL, ps_to_us(bench_.now_ps()),
                             last.hiccups),
                      limit_misses);
        const uint64_t second_edge = second != nullptr ? second->edge : 0;
        expected.push_back({cause_code(), kActionLatch, 0, second_edge});
        expected.push_back({kCauseHiccupLimit, kActionLatch, 0, second_edge});
        run_watching(bench_.now_ps() + 10 * kPsPerUs);
        window_from_ps = clear_and_restart(second_down);
        run_watching(bench_.now_ps() + 20 * kPsPerUs);
      } else {
        // The count clears after WAIT_US in REGULATE
        run_watching(regulate_ps + uint64_t{limits_.hiccup_wait_us} * kPsPerUs - kCountSettlePs);
        const StateRead before = read_state();
        run_watching(regulate_ps + uint64_t{limits_.hiccup_wait_us} * kPsPerUs + kCountSettlePs);
        const StateRead later = read_state();
        std::vector<std::string> clear_misses;
        if (before.hiccups != 1) clear_misses.push_back(format("HICCUP_COUNT %u before WAIT_US in REGULATE", before.hiccups));
        if (later.state != kStateRegulate) clear_misses.push_back("RAIL_STATE " + state_name(later.state));
        if (later.hiccups != 0) clear_misses.push_back(format("HICCUP_COUNT %u", later.hiccups));
        report_.check("hiccup count cleared in regulation", clear_misses.empty(),
                      format("HICCUP_COUNT %u 2 us before and %u 2 us after WAIT_US (%u us) in REGULATE", before.hiccups,
                             later.hiccups, limits_.hiccup_wait_us),
                      clear_misses);
        window_from_ps = regulate_ps;
      }
      break;
    }
    case Response::kLog: {
      // Nothing changes: every read REGULATE, power good and the stages up
      const uint64_t end = bench_.now_ps() + kLogOnlyRunPs;
      run_watching(end);
      check_states("rail state unchanged", arm_edge, now_edge(), kStateRegulate);
      std::vector<std::string> misses;
      if (bench_.rail().pgood_fall_count() != 0) misses.push_back("power good fell");
      const uint64_t dropped = stages_down_edge(arm_edge);
      if (dropped != 0) misses.push_back(format("every stage disabled at edge %llu", static_cast<unsigned long long>(dropped)));
      const double low = limits_.uv_threshold * kAdcLsbV;
      const double high = limits_.ov_threshold * kAdcLsbV;
      const uint64_t settle = first_rise.edge * kClockPeriodPs + kRecoveryPs;
      double worst = 0.0;
      for (const auto& point : bench_.rail().points()) {
        if (point.time_ps < settle) continue;
        const double below = point.vref - static_cast<double>(point.vout_min);
        const double above = static_cast<double>(point.vout_max) - point.vref;
        worst = std::max({worst, below, above});
        if ((below > low || above > high) && misses.size() < 5) {
          misses.push_back(format("at %.3f us vout %.4f..%.4f V against %.4f V", ps_to_us(point.time_ps),
                                  point.vout_min, point.vout_max, point.vref));
        }
      }
      report_.check("regulation kept", misses.empty(),
                    format("power good held, worst deviation %.1f mV from %.0f us after the rise to the end, window "
                           "-%.1f/+%.1f mV",
                           worst * 1e3, ps_to_us(kRecoveryPs), low * 1e3, high * 1e3),
                    misses);

      // Alert high exactly while the log holds the entry, from F+3
      uint64_t alert = 0;
      const auto& outputs = watch.outputs();
      for (uint64_t edge = arm_edge; edge < outputs.size() && alert == 0; ++edge) alert = outputs[edge].alert ? edge : 0;
      report_.check("fault alert", alert == first_rise.edge + 3,
                    format("fault_alert_o high from edge %llu, cause raised at edge %llu, expected F+3",
                           static_cast<unsigned long long>(alert), static_cast<unsigned long long>(first_rise.edge)));

      // One entry per rise while the rail ran
      expected.clear();
      for (const auto& item : watch.edges()) {
        if (item.rising && item.edge >= arm_edge && item.edge < now_edge()) {
          expected.push_back({cause_code(), kActionLogged, entry_index(item), item.edge});
        }
      }
      window_from_ps = settle;
      break;
    }
  }

  session_.print_log();
  check_entries(expected);
  const std::vector<std::string> rules = session_.cause_log_misses();
  report_.check("cause log rules", rules.empty(), format("%zu entries", session_.log().size()), rules);
  session_.common_checks(window_from_ps);
  return report_.finish();
}

}  // namespace

int run_protect(const SimOptions& options) {
  Report report(std::cout);
  static const char* const causes[] = {"ov", "uv", "oc_phase", "ot", "oc_total"};
  static const char* const responses[] = {"latch", "shutdown", "hiccup", "log"};
  int cause = -1;
  int response = -1;
  if (options.arguments.size() == 2) {
    for (int index = 0; index < 5; ++index) {
      if (options.arguments[0] == causes[index]) cause = index;
      if (index < 4 && options.arguments[1] == responses[index]) response = index;
    }
  }
  if (cause < 0 || response < 0) {
    report.fail("arguments", "protect needs a cause (ov, uv, oc_phase, oc_total, ot) and a response (latch, shutdown, hiccup, log)");
    return report.finish();
  }
  Session session(options, report);
  report.out() << format("mrt_sim protect %s %s: %d phases, %.1f V in, %.2f V out, %.0f kHz, load %.1f A to %.1f A at "
                         "%.1f us\n",
                         causes[cause], responses[response], options.phases, options.vin, options.vout,
                         options.fsw / 1e3, options.load.from, options.load.to, options.step_at_s * 1e6);
  if (!session.ready()) {
    report.fail("design", session.not_ready_reason());
    return report.finish();
  }
  Protect protect(session, static_cast<Cause>(cause), static_cast<Response>(response));
  return protect.run();
}

}  // namespace mrt::sim
