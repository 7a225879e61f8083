// Protection conditions, responses and the fault states

#include "mrt_protect.h"

#include <algorithm>

#include "mrt_registers.h"

namespace mrt {

namespace {

constexpr uint32_t kOvCfg = 0x080;
constexpr uint32_t kUvCfg = 0x084;
constexpr uint32_t kOcTotalCfg = 0x08C;
constexpr uint32_t kOtCfg = 0x090;
constexpr uint32_t kHiccupCfg = 0x094;
constexpr int kCountCap = 15;

Response response_field(uint32_t word) { return static_cast<Response>((word >> 24) & 3u); }

int count_field(uint32_t word) { return static_cast<int>((word >> 16) & 0xFu); }

int needed(int count) { return std::max(count, 1); }

int advance(int count, bool over) { return over ? std::min(count + 1, kCountCap) : 0; }

int action_of(Response response) {
  switch (response) {
    case Response::kLatch:
      return kActionLatch;
    case Response::kShutdown:
      return kActionShutdown;
    case Response::kHiccup:
      return kActionHiccup;
    case Response::kLog:
      return kActionLogged;
  }
  return kActionLogged;
}

bool restarts_rail(Response response) { return response == Response::kShutdown || response == Response::kHiccup; }

}  // namespace

Response ProtectConfig::response(int condition) const {
  switch (condition) {
    case kOvervoltage:
      return ov_response;
    case kUndervoltage:
      return uv_response;
    case kPhaseOvercurrent:
      return oc_phase_response;
    case kTotalOvercurrent:
      return oc_total_response;
    default:
      return ot_response;
  }
}

ProtectConfig protect_config(const RegisterFile& registers) {
  ProtectConfig config;
  const uint32_t ov = registers.live(kOvCfg);
  config.ov_threshold = static_cast<int>(ov & 0x1FF);
  config.ov_count = count_field(ov);
  config.ov_response = response_field(ov);
  const uint32_t uv = registers.live(kUvCfg);
  config.uv_threshold = static_cast<int>(uv & 0x1FF);
  config.uv_count = count_field(uv);
  config.uv_response = response_field(uv);
  const uint32_t phase = registers.live(reg::kOcPhaseCfg);
  config.oc_phase_limit = static_cast<int>(phase & 0xFFF);
  config.oc_phase_count = count_field(phase);
  config.oc_phase_response = response_field(phase);
  const uint32_t total = registers.live(kOcTotalCfg);
  config.oc_total_limit = static_cast<int>(total & 0xFFFF);
  config.oc_total_count = count_field(total);
  config.oc_total_response = response_field(total);
  const uint32_t temperature = registers.live(kOtCfg);
  config.ot_limit = static_cast<int>(temperature & 0xFFF);
  config.ot_hysteresis = static_cast<int>((temperature >> 12) & 0xFFF);
  config.ot_response = response_field(temperature);
  const uint32_t hiccup = registers.live(kHiccupCfg);
  config.wait_us = hiccup & 0xFFFF;
  config.restart_max = static_cast<int>((hiccup >> 16) & 0xF);
  return config;
}

void ProtectionModel::reset() {
  ov_count_ = uv_count_ = total_count_ = 0;
  phase_count_.fill(0);
  over_temperature_ = false;
  for (auto& history : flag_history_) {
    history.clear();
    history.record(0, 0);
  }
  for (int phase = 0; phase < kNumPhases; ++phase) {
    phase_flag_history_[phase].clear();
    phase_flag_history_[phase].record(0, 0);
    phase_reached_history_[phase].clear();
    phase_reached_history_[phase].record(0, 0);
  }
  pending_sets_.clear();
  counting_before_ = 0;
  state_ = FaultState::kNone;
  wait_ticks_ = 0;
  wait_known_ = false;
  must_clear_ = seen_clear_ = 0;
  restarts_ = 0;
  regulate_ticks_ = 0;
  restart_cleared_at_ = 0;
  restart_history_.clear();
  restart_history_.record(0, 0);
}

void ProtectionModel::error_sample(uint64_t edge, int error, const ProtectConfig& config) {
  ov_count_ = advance(ov_count_, error < -config.ov_threshold);
  uv_count_ = advance(uv_count_, error > config.uv_threshold);
  flag_history_[kOvervoltage].record(edge, ov_count_ >= needed(config.ov_count) ? 1u : 0u);
  flag_history_[kUndervoltage].record(edge, uv_count_ >= needed(config.uv_count) ? 1u : 0u);
}

void ProtectionModel::temperature_sample(uint64_t edge, int temperature, const ProtectConfig& config) {
  if (temperature > config.ot_limit) {
    over_temperature_ = true;
  } else if (temperature < config.ot_limit - config.ot_hysteresis) {
    over_temperature_ = false;
  }
  flag_history_[kOverTemperature].record(edge, over_temperature_ ? 1u : 0u);
}

void ProtectionModel::sense_set(uint64_t cycle, const std::array<int, kNumPhases>& current) {
  PendingSet set;
  set.cycle = cycle;
  set.current = current;
  pending_sets_.push_back(set);
}

void ProtectionModel::settle(uint64_t edge, const ProtectConfig& config) {
  while (!pending_sets_.empty()) {
    PendingSet& set = pending_sets_.front();

    // Phase p at v+4+p
    while (set.next_phase < kNumPhases && set.cycle + 4 + static_cast<uint64_t>(set.next_phase) <= edge) {
      const int phase = set.next_phase++;
      const bool over = set.current[phase] > config.oc_phase_limit;
      phase_count_[phase] = advance(phase_count_[phase], over);
      const uint64_t flag_edge = set.cycle + 4 + static_cast<uint64_t>(phase);
      phase_flag_history_[phase].record(flag_edge, over ? 1u : 0u);
      phase_reached_history_[phase].record(flag_edge,
                                           phase_count_[phase] >= needed(config.oc_phase_count) ? 1u : 0u);
    }

    // The sum of all eight at v+12
    if (set.cycle + 12 > edge) return;
    int sum = 0;
    for (int amps : set.current) sum += amps;
    total_count_ = advance(total_count_, sum > config.oc_total_limit);
    flag_history_[kTotalOvercurrent].record(set.cycle + 12,
                                            total_count_ >= needed(config.oc_total_count) ? 1u : 0u);
    pending_sets_.pop_front();
  }
}

uint32_t ProtectionModel::phase_flags(uint64_t cycle) const {
  uint32_t mask = 0;
  for (int phase = 0; phase < kNumPhases; ++phase) {
    if (phase_flag_history_[phase].at(cycle) != 0) mask |= 1u << phase;
  }
  return mask;
}

uint32_t ProtectionModel::flags(uint64_t cycle) const {
  uint32_t mask = 0;
  for (int condition = 0; condition < kConditionCount; ++condition) {
    if (flag_history_[condition].at(cycle) != 0) mask |= 1u << condition;
  }
  for (int phase = 0; phase < kNumPhases; ++phase) {
    if (phase_reached_history_[phase].at(cycle) != 0) mask |= 1u << kPhaseOvercurrent;
  }
  return mask;
}

void ProtectionModel::set_restarts(uint64_t edge, int value) {
  restarts_ = value;
  restart_history_.record(edge, static_cast<uint32_t>(value));
}

void ProtectionModel::leave_fault_states() {
  state_ = FaultState::kNone;
  wait_ticks_ = 0;
  counting_before_ = 0;
}

void ProtectionModel::clear_restarts(uint64_t edge) {
  if (restarts_ != 0) set_restarts(edge, 0);
}

ProtectEvent ProtectionModel::step(const ProtectCycle& now, const ProtectConfig& config) {
  ProtectEvent event;
  const uint64_t next_edge = now.cycle + 1;
  const uint32_t flags_now = flags(now.cycle);

  // Wait in FAULT_OFF or HICCUP_WAIT, ticks counting from the edge after them
  if (state_ == FaultState::kFaultOff || state_ == FaultState::kHiccupWait) {
    counting_before_ = 0;
    wait_known_ = wait_known_ && now.tick_known;
    seen_clear_ |= must_clear_ & ~flags_now;
    const bool cleared = state_ == FaultState::kHiccupWait || (must_clear_ & ~seen_clear_) == 0;
    if (wait_ticks_ >= config.wait_us && cleared) {
      state_ = FaultState::kNone;
      event.kind = ProtectEvent::kRestart;
      return event;
    }
    if (now.tick) ++wait_ticks_;
    return event;
  }
  if (state_ == FaultState::kLatched) {
    counting_before_ = 0;
    return event;
  }

  // Restart counter cleared after WAIT_US ticks in REGULATE
  if (now.regulate) {
    if (regulate_ticks_ >= config.wait_us && restarts_ != 0) {
      set_restarts(next_edge, 0);
      restart_cleared_at_ = next_edge;
    }
    if (now.tick) ++regulate_ticks_;
  } else {
    regulate_ticks_ = 0;
  }

  // Conditions that count in this cycle, and those that rise
  uint32_t counting = 0;
  for (int condition = 0; condition < kConditionCount; ++condition) {
    if (((flags_now >> condition) & 1u) == 0) continue;
    bool counts = now.softstart || now.regulate;
    if (condition == kUndervoltage) counts = now.regulate;
    if (condition == kOvervoltage && now.hold) counts = false;
    if (counts) counting |= 1u << condition;
  }
  const uint32_t rising = counting & ~counting_before_;
  counting_before_ = counting;
  if (rising == 0) return event;
  if (now.untimed) {
    for (int condition = 0; condition < kConditionCount; ++condition) {
      if (((rising >> condition) & 1u) == 0) continue;
      RailLogEntry entry;
      entry.cause = kFirstProtectCause + condition;
      entry.index = condition == kPhaseOvercurrent ? -1 : 0;
      entry.action = action_of(config.response(condition));
      event.entries.push_back(entry);
    }
    event.kind = ProtectEvent::kResponse;
    return event;
  }

  // The strongest response of the rising conditions is taken, latch first
  Response taken = Response::kLog;
  for (int condition = 0; condition < kConditionCount; ++condition) {
    if ((rising >> condition) & 1u) taken = std::min(taken, config.response(condition));
  }
  const bool at_bound = restarts_rail(taken) && restarts_ >= config.restart_max;
  const Response applied = at_bound ? Response::kLatch : taken;
  const uint32_t phases = phase_flags(now.cycle);
  for (int condition = 0; condition < kConditionCount; ++condition) {
    if (((rising >> condition) & 1u) == 0) continue;
    RailLogEntry entry;
    entry.raised = now.cycle;
    entry.cause = kFirstProtectCause + condition;
    entry.index = condition == kPhaseOvercurrent && phases != 0 ? __builtin_ctz(phases) : 0;
    entry.action = config.response(condition) == Response::kLog ? kActionLogged : action_of(applied);
    event.entries.push_back(entry);
    if (config.response(condition) == taken && event.condition < 0) event.condition = condition;
  }
  if (at_bound) {
    RailLogEntry limit;
    limit.raised = now.cycle;
    limit.cause = kRestartLimitCause;
    limit.action = kActionLatch;
    event.entries.push_back(limit);
  }
  event.kind = ProtectEvent::kResponse;
  event.at_bound = at_bound;
  if (applied == Response::kLog) return event;

  // Enter the fault state at the next edge
  counting_before_ = 0;
  wait_ticks_ = 0;
  wait_known_ = now.tick_known;
  seen_clear_ = 0;
  must_clear_ = 0;
  if (applied == Response::kLatch) {
    state_ = FaultState::kLatched;
  } else if (applied == Response::kShutdown) {
    state_ = FaultState::kFaultOff;
    for (int condition = 0; condition < kConditionCount; ++condition) {
      if (((rising >> condition) & 1u) != 0 && config.response(condition) == Response::kShutdown) {
        must_clear_ |= 1u << condition;
      }
    }
  } else {
    state_ = FaultState::kHiccupWait;
  }
  if (restarts_rail(applied)) set_restarts(next_edge, std::min(restarts_ + 1, kCountSaturation));
  event.state = state_;
  return event;
}

}  // namespace mrt
