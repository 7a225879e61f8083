// Recovery and PHASE_EN changes in regulation

#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <iostream>
#include <limits>
#include <map>
#include <stdexcept>
#include <string>
#include <vector>

#include "commands.h"
#include "rail_stops.h"
#include "session.h"

namespace mrt::sim {

namespace {

constexpr uint64_t kPsPerUs = 1000000;
constexpr uint64_t kPollPs = 250000;
constexpr uint64_t kDefaultTailPs = 300 * kPsPerUs;
constexpr uint64_t kWindowLeadPs = 20 * kPsPerUs;
constexpr uint64_t kApplyTimeoutEdges = 400;
constexpr int kFallbackPeriods = 3;
constexpr double kRailLimitV = 20e-3;
constexpr int kCauseRingStopped = 1;
constexpr int kCauseEopMissing = 7;
constexpr int kCauseEopEarly = 8;
constexpr int kActionLogged = 0;
constexpr int kActionRetry = 1;
constexpr int kActionCoarseOnly = 2;
constexpr int kSourceLine = 0;
constexpr int kSourcePhase = 1;
constexpr int kAttemptsToGiveUp = 4;
constexpr int kSecondBadPulse = 2;

// An attempt is a health check, the wait for a window, six SAR and three
// verify windows of 4,096 cycles each followed by a 64-cycle gap
constexpr uint64_t kWindowEdges = 4096 + 64;
constexpr uint64_t kAttemptWindows = 9;
constexpr uint64_t kMinAttemptEdges = kAttemptWindows * kWindowEdges;

// The answer to a failure comes a few cycles after the ring stops
constexpr uint64_t kAnswerSlackEdges = 32;

// A cause stamp is the microsecond of the cycle that raised it
constexpr uint64_t kStampSlackPs = 2 * kPsPerUs;

// A phase that returns waits for a ready line, about ten cycles, or returns at once
constexpr uint64_t kReturnSettlePs = 20 * kPsPerUs;

// Power good is sampled every 8 edges, so a stage enable may fall up to 8 edges before it
constexpr uint64_t kStopLeadPs = 16 * kClockPeriodPs;

bool bit(uint32_t word, int index) { return ((word >> index) & 1u) != 0; }

uint64_t to_ps(double seconds) { return static_cast<uint64_t>(std::llround(seconds * 1e12)); }


struct Change {
  uint64_t edge = 0;
  bool high = false;
};

// Stage enable and ring enable of every line, edge by edge
class PortLog : public PortObserver {
 public:
  void on_edge(const PortSample& sample) override {
    if (!sample.rst_n || sample.cycle == 0) return;
    const uint64_t edge = sample.cycle - 1;
    for (int phase = 0; phase < kNumPhases; ++phase) {
      const bool stage = bit(sample.ps_en, phase);
      if (stage != bit(stage_before_, phase)) stages_[phase].push_back({edge, stage});
    }
    for (int line = 0; line < kNumLines; ++line) {
      const bool ring = bit(sample.ring_en, line);
      if (ring != bit(ring_before_, line)) rings_[line].push_back({edge, ring});
    }
    stage_before_ = sample.ps_en;
    ring_before_ = sample.ring_en;
  }
  void on_pwm(const PwmEdge&) override {}

  const std::vector<Change>& stage(int phase) const { return stages_[phase]; }
  const std::vector<Change>& ring(int line) const { return rings_[line]; }

  // Level of a history at an edge, from its changes
  static bool level_at(const std::vector<Change>& changes, uint64_t edge) {
    bool level = false;
    for (const auto& change : changes) {
      if (change.edge > edge) break;
      level = change.high;
    }
    return level;
  }

 private:
  std::array<std::vector<Change>, kNumPhases> stages_{};
  std::array<std::vector<Change>, kNumLines> rings_{};
  uint32_t stage_before_ = 0;
  uint32_t ring_before_ = 0;
};

// --event WHEN:REG.FIELD=VALUE[,FIELD=VALUE...][,commit]
// WHEN is a time, a time followed by /pP+N (N cycles into phase P's next
// pulse at or after that time), +N (N cycles after the previous event) or
// +dP+N (N cycles after the pulse-done of phase P's pulse in flight at the
// previous event, or after that event when none is in flight)
struct Event {
  std::string text;
  uint64_t time_ps = 0;
  bool relative = false;
  int phase = -1;
  int done_phase = -1;
  uint64_t cycles = 0;
  std::string reg;
  std::vector<std::pair<std::string, uint32_t>> fields;
  bool commit = false;
  double load_a = -1.0;

  // Filled in as it runs
  uint64_t pulse_edge = 0;
  uint64_t done_edge = 0;
  uint64_t write_edge = 0;
  uint64_t applied_edge = 0;
  uint64_t done_ps = 0;
  uint32_t word = 0;
  uint32_t cal_status = 0;
};

uint64_t parse_count(const std::string& text, const std::string& what) {
  char* end = nullptr;
  const unsigned long long value = std::strtoull(text.c_str(), &end, 0);
  if (text.empty() || *end != '\0') throw std::runtime_error("bad " + what + " '" + text + "'");
  return value;
}

Event parse_event(const std::string& text) {
  Event event;
  event.text = text;
  const auto colon = text.find(':');
  if (colon == std::string::npos) throw std::runtime_error("event '" + text + "' has no action");
  const std::string when = text.substr(0, colon);
  const std::string action = text.substr(colon + 1);

  // Time, phase offset or relative offset
  if (when.size() > 1 && when[0] == '+' && when[1] == 'd') {
    const std::string rest = when.substr(2);
    const auto plus = rest.find('+');
    if (plus == std::string::npos) throw std::runtime_error("event '" + text + "' needs +dP+N");
    event.relative = true;
    event.done_phase = static_cast<int>(parse_count(rest.substr(0, plus), "phase"));
    event.cycles = parse_count(rest.substr(plus + 1), "cycle offset");
    if (event.done_phase >= kNumPhases) throw std::runtime_error("event phase out of range in '" + text + "'");
  } else if (!when.empty() && when[0] == '+') {
    event.relative = true;
    event.cycles = parse_count(when.substr(1), "cycle offset");
  } else {
    const auto slash = when.find("/p");
    event.time_ps = to_ps(parse_time(when.substr(0, slash)));
    if (slash != std::string::npos) {
      const std::string rest = when.substr(slash + 2);
      const auto plus = rest.find('+');
      if (plus == std::string::npos) throw std::runtime_error("event '" + text + "' needs /pP+N");
      event.phase = static_cast<int>(parse_count(rest.substr(0, plus), "phase"));
      event.cycles = parse_count(rest.substr(plus + 1), "cycle offset");
      if (event.phase >= kNumPhases) throw std::runtime_error("event phase out of range in '" + text + "'");
    }
  }

  // Load step
  if (action.rfind("LOAD=", 0) == 0) {
    char* end = nullptr;
    event.load_a = std::strtod(action.c_str() + 5, &end);
    if (action.size() == 5 || *end != '\0' || event.load_a < 0.0) throw std::runtime_error("bad load in event '" + text + "'");
    event.reg = "LOAD";
    return event;
  }

  // Register, fields and commit
  const RegisterMap& map = RegisterMap::instance();
  size_t start = 0;
  bool first = true;
  while (start <= action.size()) {
    const auto comma = action.find(',', start);
    const std::string item = action.substr(start, comma == std::string::npos ? std::string::npos : comma - start);
    start = comma == std::string::npos ? action.size() + 1 : comma + 1;
    if (item.empty()) continue;
    if (item == "commit") {
      event.commit = true;
      continue;
    }
    std::string name = item;
    if (first) {
      const auto dot = item.find('.');
      if (dot == std::string::npos) throw std::runtime_error("event '" + text + "' names no REG.FIELD");
      const RegisterInfo* reg = map.find(item.substr(0, dot));
      if (reg == nullptr) throw std::runtime_error("unknown register in event '" + text + "'");
      event.reg = reg->name;
      name = item.substr(dot + 1);
      first = false;
    }
    const auto equals = name.find('=');
    const std::string field = name.substr(0, equals);
    if (map.field(map.at(event.reg), field) == nullptr) {
      throw std::runtime_error("no field " + field + " in " + event.reg + " in event '" + text + "'");
    }
    const uint32_t value = equals == std::string::npos ? 1u : static_cast<uint32_t>(parse_count(name.substr(equals + 1), "value"));
    event.fields.push_back({field, value});
  }
  if (event.reg.empty()) throw std::runtime_error("event '" + text + "' writes nothing");
  return event;
}

class RecoveryRun {
 public:
  RecoveryRun(Session& session, std::vector<Event> events) : session_(session), events_(std::move(events)) {
    session_.bench().add_observer(&ports_);
  }

  void start(uint64_t first_event_ps) { first_event_ps_ = first_event_ps; }
  void run(uint64_t end_ps);
  void check(uint64_t end_ps);

 private:
  Session& session_;
  std::vector<Event> events_;
  PortLog ports_;
  uint64_t first_event_ps_ = 0;

  Bench& bench() { return session_.bench(); }
  std::ostream& out() { return session_.report().out(); }
  uint64_t edge_ps(uint64_t edge) const { return edge * kClockPeriodPs; }

  void execute(Event& event, const Event* previous);
  uint64_t write_event(Event& event);
  uint64_t wait_applied();
  uint64_t wait_pulse_done(int phase, uint64_t from_edge);

  const PulseRecord* pulse_at(int phase, uint64_t edge) const;
  std::vector<const PulseRecord*> pulses_of(int phase, uint64_t from_ps, uint64_t to_ps) const;
  std::vector<LogEntry> entries(int source, int index, uint64_t from_ps) const;

  void check_rail(uint64_t end_ps);
  void check_stages(uint64_t end_ps);
  void check_phase_en(uint64_t end_ps);
  void check_stop(const FaultSpec& fault, uint64_t end_ps);
  void check_cal_start(const Event& event, uint64_t end_ps);
  void check_shed_boost(const Event& shed, const Event* boost, uint64_t end_ps);
  void check_on_time(uint64_t end_ps);

  // Phases expected in fine mode at the end, and since when
  std::array<uint64_t, kNumPhases> fine_from_ps_{};
  std::array<bool, kNumPhases> coarse_at_end_{};

  // Pulses of a stopped line that are not scored for on-time
  std::array<std::pair<uint64_t, uint64_t>, kNumPhases> unscored_{};

  // Hiccups and shutdowns after the first event, which cut pulses and let the rail fall
  std::vector<RailStop> stops_;
  OnTimeStats score_outside_stops(int phase, uint64_t from_ps, uint64_t to_ps);

  double widest_gap(int phase, uint64_t from_ps, uint64_t to_ps) const;
  uint64_t software_start(int phase, uint64_t after_ps) const;
  uint64_t attempt_pass(int line, uint64_t after_ps);
};

uint64_t RecoveryRun::write_event(Event& event) {
  const RegisterMap& map = RegisterMap::instance();
  const RegisterInfo& reg = map.at(event.reg);
  uint32_t word = 0;
  for (const auto& item : event.fields) word = map.field(reg, item.first)->insert(word, item.second);
  event.word = word;
  session_.write(event.reg, word);
  return bench().edge();
}

// Poll STATUS.COMMIT_PENDING until it clears, and return the edge it was seen clear
uint64_t RecoveryRun::wait_applied() {
  const uint64_t limit = bench().edge() + kApplyTimeoutEdges;
  while (bench().edge() < limit) {
    uint32_t status = 0;
    if (!session_.read("STATUS", status)) break;
    if (session_.field_of("STATUS", "COMMIT_PENDING", status) == 0) return bench().edge();
  }
  return 0;
}

// Pulse-done of the phase's pulse in flight at an edge, once the pulse
// monitor knows it, or the edge itself when no pulse is in flight
uint64_t RecoveryRun::wait_pulse_done(int phase, uint64_t from_edge) {
  const uint64_t limit = bench().edge() + static_cast<uint64_t>(4 * session_.tsw_ps() / kClockPeriodPs);
  while (true) {
    const PulseRecord* flight = pulse_at(phase, from_edge);
    if (flight == nullptr || (flight->done_known && flight->done_edge < from_edge)) return from_edge;
    if (flight->done_known) return flight->done_edge;
    if (bench().edge() >= limit) return 0;
    bench().run_edges(1);
  }
}

void RecoveryRun::execute(Event& event, const Event* previous) {
  const RegisterMap& map = RegisterMap::instance();
  const FieldInfo* rail = map.field(map.at("CTRL"), "RAIL_EN");
  const FieldInfo* commit = map.field(map.at("CTRL"), "COMMIT");
  const uint64_t commit_word = commit->insert(rail->insert(0, 1), 1);

  // Reach the time, then the pulse or the cycle offset
  uint64_t target_edge = 0;
  bool shadow_written = false;
  if (event.done_phase >= 0) {
    // Write the shadow first, so that only the commit waits for the pulse-done
    if (event.commit) {
      write_event(event);
      shadow_written = true;
    }
    const uint64_t base = previous->applied_edge ? previous->applied_edge : previous->write_edge;
    event.done_edge = wait_pulse_done(event.done_phase, base);
    if (event.done_edge == 0) throw std::runtime_error("event " + event.text + ": the phase's pulse never ended");
    target_edge = event.done_edge + event.cycles;
  } else if (event.relative) {
    const uint64_t base = previous != nullptr ? (previous->applied_edge ? previous->applied_edge : previous->write_edge) : bench().edge();
    target_edge = base + event.cycles;
  } else {
    session_.run_until(event.time_ps, kPollPs);
    if (event.phase >= 0) {
      const uint64_t limit = bench().edge() + static_cast<uint64_t>(4 * session_.tsw_ps() / kClockPeriodPs);
      bool before = bit(bench().outputs().pwm, event.phase);
      while (bench().edge() < limit) {
        bench().run_edges(1);
        const bool now = bit(bench().outputs().pwm, event.phase);
        if (now && !before) break;
        before = now;
      }
      event.pulse_edge = bench().edge();
      target_edge = event.pulse_edge + event.cycles;
    }
  }

  // A load step starts its slew at the chosen edge
  if (event.reg == "LOAD") {
    if (bench().edge() < target_edge) bench().run_edges(target_edge - bench().edge());
    bench().plant().move_load(bench().now_ps() * 1e-12, event.load_a);
    event.write_edge = bench().edge();
  } else if (event.commit) {
    if (!shadow_written) write_event(event);
    if (bench().edge() + 3 < target_edge) bench().run_edges(target_edge - 3 - bench().edge());
    session_.write("CTRL", commit_word);
    event.write_edge = bench().edge();
    event.applied_edge = wait_applied();
  } else {
    if (bench().edge() + 3 < target_edge) bench().run_edges(target_edge - 3 - bench().edge());
    event.write_edge = write_event(event);
  }
  if (event.reg == "CAL_CTRL") session_.read("CAL_STATUS", event.cal_status);
  event.done_ps = bench().now_ps();
  if (event.reg == "LOAD") {
    out() << format("[%9.3f us] event %s: load to %.1f A at edge %llu", ps_to_us(bench().now_ps()), event.text.c_str(),
                    event.load_a, static_cast<unsigned long long>(event.write_edge));
  } else {
    out() << format("[%9.3f us] event %s: %s = 0x%08x at edge %llu", ps_to_us(bench().now_ps()), event.text.c_str(),
                    event.reg.c_str(), event.word, static_cast<unsigned long long>(event.write_edge));
  }
  if (event.done_edge) {
    out() << format(", %lld cycles after phase %d's pulse-done at edge %llu",
                    static_cast<long long>(event.write_edge) - static_cast<long long>(event.done_edge), event.done_phase,
                    static_cast<unsigned long long>(event.done_edge));
  }
  if (event.pulse_edge) {
    out() << format(", %lld cycles into phase %d's pulse", static_cast<long long>(event.write_edge - event.pulse_edge),
                    event.phase);
  }
  if (event.commit) {
    out() << (event.applied_edge ? format(", applied by edge %llu", static_cast<unsigned long long>(event.applied_edge))
                                 : std::string(", commit still pending"));
  }
  out() << "\n";
  out().flush();
}

void RecoveryRun::run(uint64_t end_ps) {
  const Event* previous = nullptr;
  for (auto& event : events_) {
    if (event.relative && previous == nullptr) throw std::runtime_error("event " + event.text + " has no event before it");
    if (!event.relative && event.time_ps < bench().now_ps()) {
      throw std::runtime_error("event " + event.text + " is due before the run reaches it");
    }
    execute(event, previous);
    previous = &event;
  }
  session_.run_until(end_ps, kPollPs);
}

const PulseRecord* RecoveryRun::pulse_at(int phase, uint64_t edge) const {
  const PulseRecord* found = nullptr;
  for (const auto& pulse : session_.bench().pulses().pulses()) {
    if (pulse.phase != phase) continue;
    if (pulse.start_edge > edge) break;
    found = &pulse;
  }
  return found;
}

std::vector<const PulseRecord*> RecoveryRun::pulses_of(int phase, uint64_t from_ps, uint64_t to_ps) const {
  std::vector<const PulseRecord*> list;
  for (const auto& pulse : session_.bench().pulses().pulses()) {
    if (pulse.phase == phase && pulse.rise_ps >= from_ps && pulse.rise_ps < to_ps) list.push_back(&pulse);
  }
  return list;
}

std::vector<LogEntry> RecoveryRun::entries(int source, int index, uint64_t from_ps) const {
  std::vector<LogEntry> list;
  for (const auto& entry : session_.log()) {
    if (entry.source == source && entry.index == index && entry.seen_ps >= from_ps) list.push_back(entry);
  }
  return list;
}

// Widest time without a pulse while the stage stays enabled
double RecoveryRun::widest_gap(int phase, uint64_t from_ps, uint64_t to_ps) const {
  double widest = 0.0;
  uint64_t last = from_ps;
  auto measure = [&](uint64_t until) {
    bool stage_dropped = !PortLog::level_at(ports_.stage(phase), last / kClockPeriodPs);
    for (const auto& change : ports_.stage(phase)) {
      if (edge_ps(change.edge) > last && edge_ps(change.edge) < until && !change.high) stage_dropped = true;
    }
    if (!stage_dropped) widest = std::max(widest, static_cast<double>(until - last));
    last = until;
  };
  for (const auto* pulse : pulses_of(phase, from_ps, to_ps)) measure(pulse->rise_ps);
  if (to_ps > last) measure(to_ps);
  return widest;
}

// End of the first attempt ending after a time with no cause logged for it,
// when CAL_TABLE shows the line's last attempt passed. CAL_RESULT.PASSED
// stays set from the startup pass, so it cannot show a later one.
uint64_t RecoveryRun::attempt_pass(int line, uint64_t after_ps) {
  uint32_t table = 0;
  const std::string name = "CAL_TABLE[" + std::to_string(line) + "]";
  if (!session_.read(name, table) || session_.field_of(name, "PASSED", table) == 0) return 0;
  uint64_t start = 0;
  for (const auto& change : ports_.ring(line)) {
    if (change.high) {
      start = change.edge;
      continue;
    }
    if (start == 0 || edge_ps(change.edge) < after_ps) continue;
    bool failed = false;
    for (const auto& entry : session_.log()) {
      failed = failed || (entry.source == kSourceLine && entry.index == line && entry.seen_ps >= edge_ps(start) &&
                          entry.seen_ps <= edge_ps(change.edge) + kStampSlackPs);
    }
    if (!failed) return edge_ps(change.edge);
  }
  return 0;
}

// First CAL_CTRL start that names the phase after a time
uint64_t RecoveryRun::software_start(int phase, uint64_t after_ps) const {
  for (const auto& event : events_) {
    if (event.reg != "CAL_CTRL" || event.done_ps < after_ps) continue;
    if (bit(session_.field_of("CAL_CTRL", "PHASES", event.word), phase)) return event.done_ps;
  }
  return 0;
}

// Rail within +/-20 mV from before the first event to the end
void RecoveryRun::check_rail(uint64_t end_ps) {
  const uint64_t pgood = bench().rail().pgood_rise_ps();
  if (pgood == 0) {
    session_.report().fail("rail through the events", "power good never rose");
    return;
  }
  if (first_event_ps_ < pgood + kWindowLeadPs) {
    session_.report().fail("rail through the events",
                           format("the first event at %.1f us is less than 20 us after power good at %.1f us, so the "
                                  "window cannot start before it",
                                  ps_to_us(first_event_ps_), ps_to_us(pgood)));
    return;
  }
  const uint64_t from = first_event_ps_ - kWindowLeadPs;

  // Score the rail outside each stop, from power good to the next fall
  double deviation = 0.0;
  double low = std::numeric_limits<double>::infinity();
  double high = -std::numeric_limits<double>::infinity();
  for (const auto& span : outside_rail_stops(stops_, from, end_ps, 0, 0)) {
    deviation = std::max(deviation, bench().rail().max_deviation(span.first, span.second));
    low = std::min(low, bench().rail().min_vout(span.first, span.second));
    high = std::max(high, bench().rail().max_vout(span.first, span.second));
  }
  session_.report().check("rail through the events", deviation <= kRailLimitV,
                          format("max |Vout - Vref| %.2f mV (Vout %.4f..%.4f V) from %.1f us to %.1f us at %.0f A, "
                                 "limit 20 mV",
                                 deviation * 1e3, low, high, ps_to_us(from), ps_to_us(end_ps),
                                 session_.options().load.to) +
                              describe_rail_stops(stops_));
}

// No stage enable falls before the pulse-done of its phase's last pulse
void RecoveryRun::check_stages(uint64_t end_ps) {
  std::vector<std::string> misses;
  int falls = 0;
  const uint64_t pgood = bench().rail().pgood_rise_ps();
  for (int phase = 0; phase < kNumPhases; ++phase) {
    for (const auto& change : ports_.stage(phase)) {
      if (change.high || edge_ps(change.edge) < pgood || edge_ps(change.edge) > end_ps) continue;

      // A rail stop disables every stage and cuts the pulses in flight by design
      if (in_rail_stop(stops_, edge_ps(change.edge), kStopLeadPs, 0)) continue;
      ++falls;
      const PulseRecord* last = pulse_at(phase, change.edge);
      if (last == nullptr) continue;
      if (!last->done_known || last->done_edge > change.edge || !last->fell || last->fall_ps > edge_ps(change.edge)) {
        misses.push_back(format("phase %d stage enable fell at edge %llu (%.3f us) with its pulse from edge %llu not "
                                "done (pulse-done %s)",
                                phase, static_cast<unsigned long long>(change.edge), ps_to_us(edge_ps(change.edge)),
                                static_cast<unsigned long long>(last->start_edge),
                                last->done_known ? format("edge %llu", static_cast<unsigned long long>(last->done_edge)).c_str()
                                                 : "never"));
      }
    }
  }
  session_.report().check("no pulse cut", misses.empty(),
                          format("%d stage-enable falls after power good, each after its phase's pulse-done", falls),
                          misses);
}

// PHASE_EN clears and sets: take-out after the pulse-done, a set while
// draining keeps the phase in rotation, and a phase that was out returns
void RecoveryRun::check_phase_en(uint64_t end_ps) {
  const uint32_t initial = session_.phase_mask();
  uint32_t mask = initial;
  // A commit applies between its write and the read that shows it applied
  struct Apply {
    uint64_t edge;
    uint64_t written;
    uint32_t mask;
  };
  std::vector<Apply> applies;
  for (const auto& event : events_) {
    if (event.reg != "PHASE_EN" || !event.commit) continue;
    const uint32_t next = session_.field_of("PHASE_EN", "MASK", event.word);
    if (event.applied_edge == 0) {
      session_.report().fail("PHASE_EN " + event.text, "the commit did not apply within 400 cycles");
      continue;
    }
    applies.push_back({event.applied_edge, event.write_edge, next});
  }
  if (applies.empty()) return;

  for (int phase = 0; phase < session_.enabled_phases(); ++phase) {
    // Spans in which the bit was clear: the commit's write edge to the set's applied edge
    struct Span {
      uint64_t clear_edge;
      uint64_t set_edge;
      uint64_t set_written;
    };
    std::vector<Span> spans;
    mask = initial;
    uint64_t cleared = 0;
    for (size_t index = 0; index < applies.size(); ++index) {
      const bool was = bit(mask, phase);
      const bool now = bit(applies[index].mask, phase);
      if (was && !now) cleared = applies[index].written;
      if (!was && now) spans.push_back({cleared, applies[index].edge, applies[index].written});
      mask = applies[index].mask;
    }
    if (!bit(mask, phase) && bit(initial, phase)) spans.push_back({cleared, 0, 0});

    for (const auto& span : spans) {
      const uint64_t clear_edge = span.clear_edge;
      const uint64_t set_edge = span.set_edge;
      const std::string name = format("PHASE_EN phase %d out at %.3f us", phase, ps_to_us(edge_ps(clear_edge)));
      std::vector<std::string> misses;

      // The pulse in flight at the clear decides between draining and out
      const PulseRecord* flight = pulse_at(phase, clear_edge);
      const bool in_flight = flight != nullptr && (!flight->done_known || flight->done_edge > clear_edge);
      const uint64_t drained_edge = in_flight ? (flight->done_known ? flight->done_edge : clear_edge) : clear_edge;
      const bool cancelled = set_edge != 0 && in_flight && set_edge <= drained_edge;

      // A fall of the stage enable, and a ring turned on, inside the span
      uint64_t fall = 0;
      for (const auto& change : ports_.stage(phase)) {
        if (!change.high && change.edge >= clear_edge && (set_edge == 0 || change.edge <= set_edge + 4)) {
          fall = change.edge;
          break;
        }
      }
      uint64_t ring_on = 0;
      for (const auto& change : ports_.ring(phase)) {
        if (change.high && change.edge >= clear_edge) {
          ring_on = change.edge;
          break;
        }
      }

      if (cancelled) {
        // A set while draining cancels the take-out and its recalibration
        uint64_t late_fall = 0;
        for (const auto& change : ports_.stage(phase)) {
          if (!change.high && change.edge >= clear_edge) {
            late_fall = change.edge;
            break;
          }
        }
        if (late_fall != 0) {
          misses.push_back(format("stage enable fell at edge %llu, %lld cycles after the clear", static_cast<unsigned long long>(late_fall),
                                  static_cast<long long>(late_fall - clear_edge)));
        }
        if (ring_on != 0) {
          misses.push_back(format("its ring turned on at edge %llu, so a recalibration started", static_cast<unsigned long long>(ring_on)));
        }
        const auto after = pulses_of(phase, edge_ps(drained_edge), end_ps);
        const int expected = static_cast<int>((end_ps - edge_ps(drained_edge)) / session_.tsw_ps()) - 1;
        if (static_cast<int>(after.size()) < expected) {
          misses.push_back(format("%zu pulses after the drained pulse, at least %d expected in rotation", after.size(), expected));
        }
        session_.report().check(name + " and back while draining", misses.empty(),
                                format("clear applied %lld cycles into the pulse from edge %llu, set applied %lld cycles "
                                       "before its pulse-done; stage enable %s, ring %s",
                                       static_cast<long long>(clear_edge - flight->start_edge),
                                       static_cast<unsigned long long>(flight->start_edge),
                                       static_cast<long long>(drained_edge - set_edge), late_fall ? "fell" : "held",
                                       ring_on ? "on" : "off"),
                                misses);
        continue;
      }

      // Out: no start after the commit, the stage falls after the last pulse-done
      // The set may apply at its write edge, ahead of the read that shows it applied
      const uint64_t span_end_ps = set_edge ? edge_ps(span.set_written) : end_ps;
      for (const auto* pulse : pulses_of(phase, edge_ps(clear_edge + 2), span_end_ps)) {
        misses.push_back(format("pulse started at edge %llu after the clear", static_cast<unsigned long long>(pulse->start_edge)));
      }
      if (fall == 0) {
        misses.push_back("stage enable never fell");
      } else if (fall < drained_edge) {
        misses.push_back(format("stage enable fell at edge %llu before the pulse-done at edge %llu",
                                static_cast<unsigned long long>(fall), static_cast<unsigned long long>(drained_edge)));
      }
      std::string detail = format("stage enable fell %lld cycles after the last pulse-done",
                                  fall ? static_cast<long long>(fall) - static_cast<long long>(drained_edge) : -1LL);

      // A phase with a passed trim is recalibrated while out
      if (ring_on != 0 && ring_on < drained_edge) {
        misses.push_back(format("ring turned on at edge %llu before the pulse-done", static_cast<unsigned long long>(ring_on)));
      }
      detail += ring_on ? format(", recalibration from %.3f us", ps_to_us(edge_ps(ring_on))) : ", no recalibration";
      const bool was_fine = flight != nullptr && flight->launched;
      const uint64_t out_until = set_edge ? set_edge : end_ps / kClockPeriodPs;
      if (was_fine && out_until > drained_edge + kStampSlackPs / kClockPeriodPs &&
          (ring_on == 0 || edge_ps(ring_on - drained_edge) > kStampSlackPs)) {
        misses.push_back("a fine-mode phase taken out was not recalibrated within 2 us of its pulse-done");
      }

      // An attempt running at the set: a coarse-only phase keeps it, a fine one aborts it
      const uint64_t set_written = span.set_written;
      if (set_edge != 0 && PortLog::level_at(ports_.ring(phase), set_written)) {
        uint64_t ring_from = 0;
        uint64_t ring_to = 0;
        for (const auto& change : ports_.ring(phase)) {
          if (change.high && change.edge <= set_written) ring_from = change.edge;
          if (!change.high && change.edge > set_written) {
            ring_to = change.edge;
            break;
          }
        }
        const PulseRecord* before = pulse_at(phase, clear_edge);
        const bool coarse = before != nullptr && !before->launched;
        if (coarse) {
          detail += format(", attempt kept through the set (%.1f..%.1f us)", ps_to_us(edge_ps(ring_from)),
                           ring_to ? ps_to_us(edge_ps(ring_to)) : -1.0);
          if (ring_to == 0 || ring_to - ring_from < kMinAttemptEdges) {
            misses.push_back(format("coarse-only phase's attempt from edge %llu ended at edge %llu, %llu cycles, shorter "
                                    "than a full attempt of %llu",
                                    static_cast<unsigned long long>(ring_from), static_cast<unsigned long long>(ring_to),
                                    static_cast<unsigned long long>(ring_to ? ring_to - ring_from : 0),
                                    static_cast<unsigned long long>(kMinAttemptEdges)));
          } else {
            const uint64_t passed = attempt_pass(phase, edge_ps(ring_to));
            const auto later = pulses_of(phase, edge_ps(ring_to), end_ps);
            const bool fine = std::any_of(later.begin(), later.end(), [](const PulseRecord* pulse) { return pulse->launched; });
            if (passed == 0 || !fine) misses.push_back("the attempt kept through the set did not return the phase to fine mode");
          }
        } else {
          detail += format(", attempt aborted %.3f us after the set", ring_to ? ps_to_us(edge_ps(ring_to - set_written)) : -1.0);
          if (ring_to == 0 || edge_ps(ring_to - set_written) > kStampSlackPs) {
            misses.push_back("the recalibration of a fine-mode phase was not aborted at the set");
          }
          const auto back = pulses_of(phase, edge_ps(set_edge), end_ps);
          if (!back.empty() && !back.front()->launched) misses.push_back("a phase with a passed trim returned coarse-only");
        }
      }

      // Replica deltas while out, from the end of its recalibration to its first start back
      const uint64_t recal_end = [&]() -> uint64_t {
        for (const auto& change : ports_.ring(phase)) {
          if (!change.high && ring_on != 0 && change.edge > ring_on) return change.edge;
        }
        return 0;
      }();
      const auto first_back = set_edge ? pulses_of(phase, edge_ps(set_edge), end_ps) : std::vector<const PulseRecord*>{};
      if (recal_end != 0 && !first_back.empty() && attempt_pass(phase, edge_ps(recal_end)) == edge_ps(recal_end) &&
          first_back.front()->launched) {
        const uint64_t from = edge_ps(recal_end) + kClockPeriodPs;
        const uint64_t to = first_back.front()->rise_ps;
        int replica = 0;
        int own = 0;
        for (const auto& change : bench().pulses().trim_changes()) {
          if (change.time_ps <= from || change.time_ps >= to) continue;
          if (change.line == kReplicaIndex) replica += change.to - change.from;
          if (change.line == phase) own += change.to - change.from;
        }
        detail += format(", replica moved %+d and the phase %+d while out", replica, own);
        if (replica != own) {
          misses.push_back(format("the replica moved %+d codes while the phase was out after its recalibration, the "
                                  "phase's trim %+d before its first start back",
                                  replica, own));
        }
      }

      // Return after the set: in rotation again, fine once its line has passed
      if (set_edge != 0) {
        const auto back = pulses_of(phase, edge_ps(set_edge), end_ps);
        if (back.empty()) {
          misses.push_back("no pulse after the set");
        } else {
          detail += format(", first pulse %.3f us after the set (%s)", ps_to_us(back.front()->rise_ps - edge_ps(set_edge)),
                           back.front()->launched ? "fine" : "coarse-only");
          if (back.front()->rise_ps - edge_ps(set_edge) > kReturnSettlePs) {
            misses.push_back(format("first pulse %.3f us after the set", ps_to_us(back.front()->rise_ps - edge_ps(set_edge))));
          }
          for (const auto* pulse : back) {
            if (pulse->launched) {
              fine_from_ps_[phase] = std::max(fine_from_ps_[phase], pulse->rise_ps);
              break;
            }
          }
        }
      }
      session_.report().check(name, misses.empty(), detail, misses);
    }
  }
}

// A stopped line: bad pulses, fallback, cause log, background attempt
void RecoveryRun::check_stop(const FaultSpec& fault, uint64_t end_ps) {
  const int phase = fault.line;
  const uint64_t inject = to_ps(fault.time_s);
  const double tsw = session_.tsw_ps();
  const std::string name = format("stop phase %d", phase);
  const LineDriver& driver = bench().driver(phase);
  const uint64_t cleared = driver.stop_end_ps();
  const bool transient = cleared != kNever || fault.clear_at_ring || fault.duration_s > 0.0;
  const int bad_cause = fault.stuck_high ? kCauseEopEarly : kCauseEopMissing;

  // Bad pulses: launched pulses that end on the clock, not on the line
  std::vector<const PulseRecord*> bad;
  const auto after = pulses_of(phase, inject > static_cast<uint64_t>(tsw) ? inject - static_cast<uint64_t>(tsw) : 0, end_ps);
  const PulseRecord* first_after_fallback = nullptr;
  for (const auto* pulse : after) {
    if (bad.size() >= kSecondBadPulse) {
      first_after_fallback = pulse;
      break;
    }
    if (pulse->launched && pulse->fell && pulse->fall_on_clock && edge_ps(pulse->launch_edge) + 2 * kClockPeriodPs >= inject) {
      bad.push_back(pulse);
    }
  }
  std::vector<std::string> misses;
  uint64_t fallback_ps = 0;
  unscored_[phase] = {bad.empty() ? inject : std::min(inject, bad.front()->rise_ps), end_ps};
  coarse_at_end_[phase] = !transient;
  if (bad.size() < kSecondBadPulse) {
    misses.push_back(format("%zu bad pulses seen after the stop, two expected", bad.size()));
  } else {
    fallback_ps = edge_ps(bad[1]->done_edge);
    if (static_cast<double>(fallback_ps - inject) > kFallbackPeriods * tsw) {
      misses.push_back(format("second bad pulse done %.3f us after the stop, budget %.3f us", ps_to_us(fallback_ps - inject),
                              kFallbackPeriods * tsw * 1e-6));
    }
    if (first_after_fallback == nullptr) {
      misses.push_back("no pulse after the second bad pulse");
    } else if (first_after_fallback->launched) {
      misses.push_back(format("pulse at %.3f us after the second bad pulse launched its line", ps_to_us(first_after_fallback->rise_ps)));
    }
  }
  session_.report().check(name + " fallback", misses.empty(),
                          fallback_ps ? format("bad pulses at %.3f and %.3f us, coarse-only from %.3f us, %.2f periods "
                                               "after the stop (budget 3)",
                                               ps_to_us(bad[0]->rise_ps), ps_to_us(bad[1]->rise_ps), ps_to_us(fallback_ps),
                                               static_cast<double>(fallback_ps - inject) / tsw)
                                      : "no fallback",
                          misses);
  if (fallback_ps == 0) return;

  // Phase entries: the run logged once, then coarse-only at the second
  misses.clear();
  const auto phase_entries = entries(kSourcePhase, phase, inject);
  std::string listed;
  for (const auto& entry : phase_entries) listed += format(" (%d,%d,x%d)", entry.cause, entry.action, entry.repeats);
  if (phase_entries.size() != 2 || phase_entries[0].cause != bad_cause || phase_entries[0].action != kActionLogged ||
      phase_entries[0].repeats != 1 || phase_entries[1].cause != bad_cause || phase_entries[1].action != kActionCoarseOnly ||
      phase_entries[1].repeats != 2) {
    misses.push_back(format("phase entries%s, expected (%d,logged,x1) (%d,coarse-only,x2)", listed.c_str(), bad_cause, bad_cause));
  }

  // Line entries: ring stopped with its retries, while the line was stopped
  const auto line_entries = entries(kSourceLine, phase, inject);
  std::string line_listed;
  int failed = 0;
  bool gave_up = false;
  uint64_t gave_up_ps = 0;
  for (const auto& entry : line_entries) {
    line_listed += format(" (%d,%d,x%d at %u us)", entry.cause, entry.action, entry.repeats, entry.time_us);
    ++failed;
    const int action = failed == kAttemptsToGiveUp ? kActionCoarseOnly : kActionRetry;
    if (entry.cause != kCauseRingStopped || entry.action != action || entry.repeats != failed) {
      misses.push_back(format("line entry %d is cause %d action %d x%d, expected cause 1 action %d x%d", failed, entry.cause,
                              entry.action, entry.repeats, action, failed));
    }
    const uint64_t stamp_ps = static_cast<uint64_t>(entry.time_us) * kPsPerUs + bench().reset_release_edge() * kClockPeriodPs;
    if (transient && stamp_ps > cleared + kStampSlackPs) {
      misses.push_back(format("ring stopped logged at %u us, after the line ran again at %.3f us", entry.time_us, ps_to_us(cleared)));
    }
    if (!phase_entries.empty() && entry.seen_ps < phase_entries.front().seen_ps) {
      misses.push_back("a line entry came before the bad-pulse entry");
    }
    if (failed == kAttemptsToGiveUp) {
      gave_up = true;
      gave_up_ps = entry.seen_ps;
    }
  }
  if (!transient && !gave_up) misses.push_back("a permanent stop did not end in a give-up");
  if (line_entries.empty() && !fault.clear_at_ring) misses.push_back("no attempt failed on the stopped line");
  session_.report().check(name + " cause log", misses.empty(),
                          format("phase%s; line%s", listed.c_str(), line_listed.empty() ? " none" : line_listed.c_str()),
                          misses);

  // Background attempt: the ring starts at the fallback
  misses.clear();
  uint64_t ring_start = 0;
  for (const auto& change : ports_.ring(phase)) {
    if (change.high && edge_ps(change.edge) >= edge_ps(bad[1]->done_edge) - kClockPeriodPs) {
      ring_start = change.edge;
      break;
    }
  }
  if (ring_start == 0) {
    misses.push_back("no attempt started on the line after the fallback");
  } else if (edge_ps(ring_start) - fallback_ps > kStampSlackPs) {
    misses.push_back(format("attempt started %.3f us after the fallback", ps_to_us(edge_ps(ring_start) - fallback_ps)));
  }

  // Check the spacing of the background attempts: outside CALIBRATE a retry
  // starts at the second window start after the answer to the failure
  std::string spacing;
  uint64_t first_end = 0;
  uint64_t last_start = ring_start;
  const uint64_t software = software_start(phase, fallback_ps);
  if (ring_start != 0) {
    uint64_t end_edge = 0;
    for (const auto& change : ports_.ring(phase)) {
      if (change.edge < ring_start) continue;
      if (software != 0 && edge_ps(change.edge) >= software) break;
      if (!change.high) {
        end_edge = change.edge;
        if (first_end == 0) first_end = change.edge;
        continue;
      }
      if (end_edge == 0) continue;
      const uint64_t apart = change.edge - end_edge;
      spacing += format(" %llu", static_cast<unsigned long long>(apart));
      if (apart + kAnswerSlackEdges < kWindowEdges || apart > 2 * kWindowEdges + kAnswerSlackEdges) {
        misses.push_back(format("retry at %.3f us started %llu cycles after the attempt before it ended, expected %llu to "
                                "%llu",
                                ps_to_us(edge_ps(change.edge)), static_cast<unsigned long long>(apart),
                                static_cast<unsigned long long>(kWindowEdges - kAnswerSlackEdges),
                                static_cast<unsigned long long>(2 * kWindowEdges + kAnswerSlackEdges)));
      }
      last_start = change.edge;
      end_edge = 0;
    }
  }

  // A stop that ends before the last retry starts must not end in a give-up
  if (transient && gave_up && (cleared == kNever || edge_ps(last_start) >= cleared)) {
    misses.push_back(format("the line gave up although it ran again at %s, before its last retry at %.3f us",
                            cleared == kNever ? "its ring enable" : format("%.3f us", ps_to_us(cleared)).c_str(),
                            ps_to_us(edge_ps(last_start))));
  }
  if (gave_up && first_end != 0 && last_start - first_end + kAnswerSlackEdges < 3 * kWindowEdges) {
    misses.push_back(format("three retries within %llu cycles of the first failure, at least three windows expected",
                            static_cast<unsigned long long>(last_start - first_end)));
  }

  // Keeps switching coarse-only through the attempt and after, up to any software start
  const uint64_t limit = software ? software : end_ps;
  const uint64_t passed_ps = attempt_pass(phase, fallback_ps);
  uint64_t fine_back = 0;
  for (const auto* pulse : pulses_of(phase, fallback_ps, limit)) {
    if (pulse->launched) {
      fine_back = pulse->rise_ps;
      break;
    }
  }
  // A restart spends its soft-start with few pulses, so only gaps while power good is high count
  double gap = 0.0;
  for (const auto& span : outside_rail_stops(stops_, fallback_ps, fine_back ? fine_back : limit, 0, 0)) {
    gap = std::max(gap, widest_gap(phase, span.first, span.second));
  }
  if (gap > 2.0 * tsw) {
    misses.push_back(format("no pulse for %.3f us while coarse-only (two periods are %.3f us)", gap * 1e-6, 2.0 * tsw * 1e-6));
  }
  unscored_[phase].second = fine_back ? fine_back : end_ps;

  // Outcome: a give-up keeps coarse-only, a pass returns to fine mode
  std::string outcome;
  if (gave_up) {
    outcome = format("gave up at %.3f us, %.1f us after the fallback", ps_to_us(gave_up_ps),
                     ps_to_us(gave_up_ps - fallback_ps));
    if (fine_back != 0) misses.push_back(format("fine pulse at %.3f us after the give-up", ps_to_us(fine_back)));
    coarse_at_end_[phase] = true;
  } else if (transient) {
    if (passed_ps == 0) {
      misses.push_back("the line ran again but no attempt passed");
    } else if (fine_back == 0) {
      misses.push_back(format("passed at %.3f us but never switched in fine mode again", ps_to_us(passed_ps)));
    } else {
      outcome = format("passed by %.3f us, fine again from %.3f us", ps_to_us(passed_ps), ps_to_us(fine_back));
      fine_from_ps_[phase] = std::max(fine_from_ps_[phase], fine_back);
    }
  }
  session_.report().check(name + " background attempt", misses.empty(),
                          format("attempt from %.3f us, cycles from each failure to its retry%s, widest gap between "
                                 "pulses %.3f us, %s",
                                 ring_start ? ps_to_us(edge_ps(ring_start)) : -1.0,
                                 spacing.empty() ? " none" : spacing.c_str(), gap * 1e-6, outcome.c_str()),
                          misses);
}

// CAL_CTRL.START with the rail on: coarse-only active phases calibrate, fine
// ones are skipped. With the rail off every masked line calibrates.
void RecoveryRun::check_cal_start(const Event& event, uint64_t end_ps) {
  const uint32_t mask = session_.field_of("CAL_CTRL", "PHASES", event.word);
  std::vector<std::string> misses;
  uint32_t expected_skip = 0;
  uint32_t expected_run = 0;

  // Follow RAIL_EN through the events before this one; with the rail off every masked line is calibrated
  bool rail_off = false;
  for (const auto& other : events_) {
    if (&other == &event) break;
    if (other.reg == "CTRL") rail_off = session_.field_of("CTRL", "RAIL_EN", other.word) == 0;
  }
  for (int phase = 0; phase < session_.enabled_phases(); ++phase) {
    if (!bit(mask, phase)) continue;
    const PulseRecord* last = pulse_at(phase, event.write_edge);
    const bool fine = last != nullptr && last->launched;
    if (fine && !rail_off) {
      expected_skip |= 1u << phase;
    } else {
      expected_run |= 1u << phase;
    }
  }
  const uint32_t seen_skip = session_.field_of("CAL_STATUS", "SKIPPED", event.cal_status);
  if (seen_skip != expected_skip) {
    misses.push_back(format("CAL_STATUS.SKIPPED 0x%02x, expected 0x%02x (the fine-mode phases in the mask)", seen_skip, expected_skip));
  }
  const uint32_t busy = session_.field_of("CAL_STATUS", "BUSY", event.cal_status);
  if ((busy & expected_run) != expected_run) {
    misses.push_back(format("CAL_STATUS.BUSY 0x%03x right after the start, expected to hold 0x%02x", busy, expected_run));
  }
  std::string detail = format("mask 0x%03x, skipped 0x%02x (expected 0x%02x)%s", mask, seen_skip, expected_skip,
                              rail_off ? ", rail off" : "");
  for (int phase = 0; phase < kNumPhases; ++phase) {
    if (bit(expected_skip, phase)) {
      for (const auto& change : ports_.ring(phase)) {
        if (change.high && change.edge >= event.write_edge) {
          misses.push_back(format("skipped phase %d ran its ring from edge %llu", phase, static_cast<unsigned long long>(change.edge)));
          break;
        }
      }
    }
    if (!bit(expected_run, phase)) continue;
    uint64_t ring_start = 0;
    uint64_t ring_stop = 0;
    for (const auto& change : ports_.ring(phase)) {
      if (change.edge < event.write_edge) continue;
      if (change.high && ring_start == 0) ring_start = change.edge;
      if (!change.high && ring_start != 0) {
        ring_stop = change.edge;
        break;
      }
    }
    const uint64_t passed = attempt_pass(phase, event.done_ps);
    const uint64_t fine = [&]() -> uint64_t {
      for (const auto* pulse : pulses_of(phase, event.done_ps, end_ps)) {
        if (pulse->launched) return pulse->rise_ps;
      }
      return 0;
    }();
    if (ring_start == 0) misses.push_back(format("phase %d: no attempt started", phase));
    if (passed == 0) misses.push_back(format("phase %d: no attempt passed after the start", phase));
    if (fine == 0) misses.push_back(format("phase %d: never back in fine mode", phase));
    if (fine != 0) {
      fine_from_ps_[phase] = std::max(fine_from_ps_[phase], fine);
      coarse_at_end_[phase] = false;
    }
    detail += format("; phase %d attempt %.1f..%.1f us, fine from %.1f us", phase, ring_start ? ps_to_us(edge_ps(ring_start)) : -1.0,
                     ring_stop ? ps_to_us(edge_ps(ring_stop)) : -1.0, fine ? ps_to_us(fine) : -1.0);

    // Keeps switching while its ring runs
    const double widest = rail_off ? 0.0 : widest_gap(phase, event.done_ps, fine ? fine : end_ps);
    if (widest > 2.0 * session_.tsw_ps()) {
      misses.push_back(format("phase %d: no pulse for %.3f us during its attempt", phase, widest * 1e-6));
    }
    if (fine != 0) unscored_[phase].second = std::min(unscored_[phase].second, fine);
  }
  session_.report().check(rail_off ? "CAL_CTRL start with the rail off" : "CAL_CTRL start with the rail on", misses.empty(),
                          detail, misses);
}

// A shed committed inside the last pulse of the highest active phase and a
// boost before its pulse-done: the phase stays in rotation. Without a boost
// the phase leaves at its pulse-done and is recalibrated.
void RecoveryRun::check_shed_boost(const Event& shed, const Event* boost, uint64_t end_ps) {
  uint32_t active = 0;
  for (int phase = 0; phase < kNumPhases; ++phase) {
    if (PortLog::level_at(ports_.stage(phase), shed.write_edge)) active |= 1u << phase;
  }
  int phase = -1;
  for (int index = kNumPhases - 1; index >= 0 && phase < 0; --index) {
    if (bit(active, index)) phase = index;
  }
  const std::string name = boost ? "shed and boost add inside one pulse" : "shed inside one pulse";
  if (phase < 0) {
    session_.report().fail(name, "no phase was active at the shed");
    return;
  }

  // Boost shows as starts of several phases at one edge
  uint64_t boost_edge = 0;
  std::map<uint64_t, int> starts;
  for (const auto& pulse : session_.bench().pulses().pulses()) {
    if (boost == nullptr) break;
    if (pulse.start_edge >= boost->write_edge && ++starts[pulse.start_edge] == 2) {
      boost_edge = pulse.start_edge;
      break;
    }
  }
  const PulseRecord* flight = pulse_at(phase, shed.write_edge);
  const bool in_flight = flight != nullptr && flight->done_known && flight->done_edge > shed.write_edge;
  std::vector<std::string> misses;
  if (!in_flight) {
    misses.push_back(format("the shed at edge %llu missed phase %d's pulse, so the case did not arise",
                            static_cast<unsigned long long>(shed.write_edge), phase));
  } else if (boost == nullptr) {
    uint64_t fall = 0;
    for (const auto& change : ports_.stage(phase)) {
      if (!change.high && change.edge >= shed.write_edge) {
        fall = change.edge;
        break;
      }
    }
    uint64_t ring_on = 0;
    for (const auto& change : ports_.ring(phase)) {
      if (change.high && change.edge >= shed.write_edge) {
        ring_on = change.edge;
        break;
      }
    }
    if (fall == 0 || fall < flight->done_edge) {
      misses.push_back(format("phase %d stage enable %s", phase,
                              fall ? format("fell at edge %llu, before the pulse-done", static_cast<unsigned long long>(fall)).c_str()
                                   : "never fell"));
    }
    if (ring_on == 0 || ring_on < flight->done_edge) misses.push_back(format("phase %d was not recalibrated after its pulse-done", phase));
    const auto later = pulses_of(phase, edge_ps(flight->done_edge), fall ? edge_ps(fall) + session_.tsw_ps() : end_ps);
    if (!later.empty()) misses.push_back(format("phase %d started again at edge %llu", phase, static_cast<unsigned long long>(later.front()->start_edge)));
  } else if (boost_edge == 0 || boost_edge > flight->done_edge) {
    misses.push_back(format("boost %s, after the pulse-done at edge %llu, so the case did not arise",
                            boost_edge ? format("at edge %llu", static_cast<unsigned long long>(boost_edge)).c_str() : "never seen",
                            static_cast<unsigned long long>(flight->done_edge)));
  } else {
    for (const auto& change : ports_.stage(phase)) {
      if (!change.high && change.edge >= shed.write_edge && edge_ps(change.edge) < end_ps) {
        misses.push_back(format("phase %d stage enable fell at edge %llu", phase, static_cast<unsigned long long>(change.edge)));
        break;
      }
    }
    for (const auto& change : ports_.ring(phase)) {
      if (change.high && change.edge >= shed.write_edge) {
        misses.push_back(format("phase %d ring turned on at edge %llu, so a recalibration started", phase,
                                static_cast<unsigned long long>(change.edge)));
        break;
      }
    }
    const double gap = widest_gap(phase, edge_ps(flight->start_edge), end_ps);
    if (gap > 2.0 * session_.tsw_ps()) misses.push_back(format("phase %d had no pulse for %.3f us", phase, gap * 1e-6));
  }
  session_.report().check(name, misses.empty(),
                          format("phase %d pulse from edge %llu to its pulse-done at %llu, shed committed at %llu, boost "
                                 "starts at %llu",
                                 phase, flight ? static_cast<unsigned long long>(flight->start_edge) : 0ULL,
                                 flight ? static_cast<unsigned long long>(flight->done_edge) : 0ULL,
                                 static_cast<unsigned long long>(shed.write_edge),
                                 static_cast<unsigned long long>(boost_edge)),
                          misses);
}

// Every phase in fine mode within +/-1 fine LSB once it is back
void RecoveryRun::check_on_time(uint64_t end_ps) {
  const uint64_t pgood = bench().rail().pgood_rise_ps();
  std::vector<std::string> misses;
  std::string detail;
  double worst = 0.0;
  for (int phase = 0; phase < session_.enabled_phases(); ++phase) {
    const uint64_t from = std::max(pgood, fine_from_ps_[phase]);
    OnTimeStats stats;
    const auto& gap = unscored_[phase];
    if (gap.second > gap.first && gap.first > pgood) {
      const OnTimeStats before = score_outside_stops(phase, pgood, gap.first);
      worst = std::max({worst, std::fabs(before.min_error), std::fabs(before.max_error)});
      for (const auto& miss : before.misses) misses.push_back(miss);
      stats = score_outside_stops(phase, std::max(from, gap.second), end_ps);
    } else {
      stats = score_outside_stops(phase, from, end_ps);
    }
    worst = std::max({worst, std::fabs(stats.min_error), std::fabs(stats.max_error)});
    for (const auto& miss : stats.misses) misses.push_back(miss);
    if (coarse_at_end_[phase]) {
      detail += format(" p%d coarse-only", phase);
      continue;
    }
    if (fine_from_ps_[phase] != 0) detail += format(" p%d from %.1f us", phase, ps_to_us(fine_from_ps_[phase]));
    if (stats.count < kMinScoredPulses) {
      misses.push_back(format("phase %d has %d fine pulses from %.1f us (at least %d needed)", phase, stats.count,
                              ps_to_us(from), kMinScoredPulses));
    }
  }
  session_.report().check("on-time after recovery", misses.empty(),
                          format("worst %.3f fine LSB against +/-1;%s", worst, detail.c_str()), misses);
}

// On-time outside the rail stops, without the pulses that a stop cut
OnTimeStats RecoveryRun::score_outside_stops(int phase, uint64_t from_ps, uint64_t to_ps) {
  OnTimeStats total;
  total.min_error = 0.0;
  total.max_error = 0.0;
  bool first = true;
  const uint64_t lead = static_cast<uint64_t>(session_.tsw_ps());
  for (const auto& span : outside_rail_stops(stops_, from_ps, to_ps, lead, 0)) {
    OnTimeStats part = session_.score_on_time(phase, span.first, span.second);
    if (part.count > 0) {
      total.min_error = first ? part.min_error : std::min(total.min_error, part.min_error);
      total.max_error = first ? part.max_error : std::max(total.max_error, part.max_error);
      first = false;
    }
    total.count += part.count;
    total.coarse_pulses += part.coarse_pulses;
    total.unsteady_pulses += part.unsteady_pulses;
    for (auto& miss : part.misses) total.misses.push_back(std::move(miss));
  }
  return total;
}

void RecoveryRun::check(uint64_t end_ps) {
  stops_ = find_rail_stops(bench().rail(), first_event_ps_, end_ps);
  session_.print_log();
  std::vector<std::string> log_misses = session_.cause_log_misses();
  session_.report().check("cause log", log_misses.empty(), format("%zu entries", session_.log().size()), log_misses);

  for (const auto& fault : session_.options().faults) {
    if (fault.kind == FaultSpec::Kind::kRingStop && fault.line < kNumPhases) check_stop(fault, end_ps);
  }
  check_phase_en(end_ps);
  const Event* shed = nullptr;
  const Event* load = nullptr;
  for (const auto& event : events_) {
    if (event.reg == "CAL_CTRL") check_cal_start(event, end_ps);
    if (event.reg == "SHED_CFG" && shed == nullptr && session_.field_of("SHED_CFG", "SHED_THRESHOLD", event.word) > 0) {
      shed = &event;
    }
    if (event.reg == "BOOST_CFG" && shed != nullptr && session_.field_of("BOOST_CFG", "ON", event.word) == 0) {
      check_shed_boost(*shed, &event, end_ps);
      shed = nullptr;
    }
    if (event.reg == "LOAD" && load == nullptr) load = &event;
  }
  if (shed != nullptr) check_shed_boost(*shed, load, end_ps);

  // A line that gave up keeps its phase coarse-only until a later pass launches it again
  for (int phase = 0; phase < session_.enabled_phases(); ++phase) {
    for (const auto& entry : entries(kSourceLine, phase, 0)) {
      if (entry.action != kActionCoarseOnly) continue;
      const auto later = pulses_of(phase, entry.seen_ps, end_ps);
      if (std::none_of(later.begin(), later.end(), [](const PulseRecord* pulse) { return pulse->launched; })) {
        coarse_at_end_[phase] = true;
      }
    }
  }
  check_stages(end_ps);
  check_on_time(end_ps);
  check_rail(end_ps);
}

}  // namespace

int run_recover(const SimOptions& options) {
  Report report(std::cout);
  std::vector<Event> events;
  try {
    for (const auto& text : options.events) events.push_back(parse_event(text));
  } catch (const std::exception& error) {
    report.fail("events", error.what());
    return report.finish();
  }
  if (events.empty() && options.faults.empty()) {
    report.fail("recover", "no --event or --inject given");
    return report.finish();
  }
  for (const auto& fault : options.faults) {
    if (fault.kind != FaultSpec::Kind::kRingStop || fault.line >= kNumPhases || !fault.has_time) {
      report.fail("recover", "only a timed ring stop on a phase line is scored here: " + fault.text);
      return report.finish();
    }
  }

  Session session(options, report);
  report.out() << "mrt_sim recover: " << options.phases << " phases, " << options.vin << " V in, " << options.vout << " V out, "
               << options.fsw / 1e3 << " kHz, " << options.load.to << " A\n";
  report.out() << "design: " << dut_build_info() << "\n";
  for (const auto& fault : options.faults) report.out() << "inject " << fault.text << "\n";
  for (const auto& event : events) report.out() << "event " << event.text << "\n";
  if (!session.ready()) {
    report.fail("design", session.not_ready_reason());
    return report.finish();
  }
  report.out() << "reset for " << kResetEdges << " cycles\n";
  session.bench().reset(kResetEdges);
  session.configure(session.settings(true));
  session.enable_rail();
  session.set_check_empty_log(true);

  // Events and injections from the first one on
  uint64_t first = UINT64_MAX;
  uint64_t last = 0;
  for (const auto& fault : options.faults) {
    first = std::min(first, to_ps(fault.time_s));
    last = std::max(last, to_ps(fault.time_s));
  }
  for (const auto& event : events) {
    if (event.relative) continue;
    first = std::min(first, event.time_ps);
    last = std::max(last, event.time_ps);
  }
  const uint64_t end = options.until_given ? to_ps(options.until_s) : last + kDefaultTailPs;

  RecoveryRun run(session, std::move(events));
  run.start(first);
  run.run(end);
  run.check(end);
  session.common_checks(session.bench().rail().pgood_rise_ps());
  return report.finish();
}

}  // namespace mrt::sim
