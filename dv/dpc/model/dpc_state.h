// Droop and power controller model state
#pragma once

#include <cstdint>
#include <vector>

#include "dpc_model.h"

namespace dpc {

constexpr int kNumLevels = 3;
constexpr int kHistory = 8;
constexpr int kLogDepth = 16;
constexpr int kSourcesPerDomain = 7;
constexpr int kMaxLoops = kMaxDomains + 2;
constexpr int kRegisterWords = 0x500 / 4;
constexpr uint32_t kIntegratorMax = (1u << 24) - 1;
constexpr uint32_t kIntegratorNone = 255u << 16;

// Settings decoded from the register words

struct GlobalSettings {
  bool enable = false;
  uint8_t domain_mask = 0;
  uint16_t tick_div = 0;
  uint16_t prochot_min = 0;
};

struct DetectorSettings {
  uint16_t threshold[kNumLevels] = {};
  uint8_t filter_m1[kNumLevels] = {};
  uint8_t hysteresis[kNumLevels] = {};
  bool slope_en = false;
  uint8_t slope_span = 0;
  uint16_t slope_threshold = 0;
  int32_t slope_floor = 0;
  uint16_t blank_step = 0;
  uint16_t blank_time = 0;
  uint16_t merge_time = 0;
  bool ref_sel_reg = false;
  uint16_t ref_override = 0;
  int32_t offset = 0;
  uint16_t rll = 0;
  uint16_t stale_current = 0;
  uint16_t sense_timeout = 0;
  uint8_t stuck_count = 0;
};

struct ThrottleSettings {
  uint8_t action_level[kNumLevels] = {};
  bool action_boost[kNumLevels] = {};
  bool action_prochot[kNumLevels] = {};
  uint8_t blind_level = 0;
  uint8_t stale_level = 0;
  uint8_t pkg_trip_level = 0;
  bool pkg_trip_prochot = false;
  uint8_t cur_trip_level = 0;
  bool cur_trip_prochot = false;
  uint16_t hold_time = 0;
  uint16_t release_time = 0;
};

struct MeterSettings {
  int32_t volt_offset = 0;
  uint16_t volt_gain = 0;
  int32_t cur_offset = 0;
  uint16_t cur_gain = 0;
  uint16_t peak_current = 0;
  uint16_t telem_timeout = 0;
  uint32_t stale_power = 0;
  uint8_t cur_avg_k = 0;
};

struct PackageMeterSettings {
  uint32_t peak_power = 0;
  uint8_t long_avg_k = 0;
  uint8_t short_avg_k = 0;
};

struct Gains {
  uint16_t kp = 0;
  uint16_t ki = 0;
  uint8_t err_shift = 0;
};

struct PackageLimitSettings {
  uint32_t long_limit = 0;
  Gains long_gains;
  uint32_t short_limit = 0;
  Gains short_gains;
  uint16_t ctl_period_m1 = 0;
  uint8_t raise_step = 0;
  uint8_t floor_ticks = 0;
};

struct DomainLimitSettings {
  uint16_t cur_limit = 0;
  Gains cur_gains;
  uint8_t sw_max = 0;
  uint8_t failsafe_cap = 0;
  uint8_t cap_floor = 0;
};

struct Settings {
  GlobalSettings global;
  DetectorSettings detector[kMaxDomains];
  ThrottleSettings throttle[kMaxDomains];
  uint8_t force[kMaxDomains] = {};
  MeterSettings meter[kMaxDomains];
  PackageMeterSettings package_meter;
  PackageLimitSettings package_limit;
  DomainLimitSettings domain_limit[kMaxDomains];
};

// Shadow groups, in the bit order of COMMIT
enum Group : int { kGroupNone = -1, kGroupDetector = 0, kGroupThrottle = 1, kGroupDomainLimit = 2, kGroupPackageLimit = 3 };

// Register unit

struct LogEntry {
  uint32_t time_stamp = 0;
  uint32_t duration = 0;
  uint8_t cause = kCauseNone;
  uint8_t domain = 0;
  uint8_t level = 0;
  int16_t deficit = 0;
};

struct LogRequest {
  bool valid = false;
  LogEntry entry;
};

struct ApbState {
  uint32_t address = 0;
  bool write = false;
  bool decoded = false;
  bool ready = false;
  bool error = false;
  uint32_t read_data = 0;
};

struct RegisterState {
  uint32_t word[kRegisterWords] = {};
  uint32_t live[kRegisterWords] = {};
  uint32_t pending = 0;
  uint32_t force = 0;
  bool pop = false;
  uint32_t irq_status = 0;
  uint32_t energy_high = 0;
  uint32_t now = 0;
  uint32_t tick_count = 0;
  bool us_tick = false;
  ApbState apb;
  bool words_changed = false;
};

// Sense unit, one domain

struct Judge {
  bool valid = false;
  int32_t deficit = 0;
  uint8_t over = 0;
  uint8_t under = 0;
  bool slope_trip = false;
  bool ref_step = false;
};

struct SenseDomain {
  uint32_t drop = 0;
  bool port_valid = false;
  uint16_t port_sample = 0;
  uint16_t port_reference = 0;
  int32_t port_base = 0;
  Judge judge;
  bool lost = false;
  bool stuck = false;
  bool lost_rose = false;
  bool stuck_rose = false;
  uint16_t history[kHistory] = {};
  int history_count = 0;
  uint16_t last_reference = 0;
  uint32_t silence = 0;
  uint32_t rail_run = 0;
};

// Droop detector, one domain

enum class EventPhase : uint8_t { kIdle, kActive, kMerge };

struct DroopDomain {
  bool tripped[kNumLevels] = {};
  uint8_t count[kNumLevels] = {};
  int level = 0;
  uint32_t blank = 0;
  EventPhase phase = EventPhase::kIdle;
  uint32_t merge_left = 0;
  bool open = false;
  uint32_t start_time = 0;
  int peak = 0;
  int32_t deepest = 0;
  uint64_t first_above = 0;
  uint64_t last_above = 0;
  LogRequest request;
  uint32_t trips[kNumLevels] = {};
  uint32_t residency[kNumLevels] = {};
};

// Throttle arbiter

struct ThrottleDomain {
  int level = 0;
  uint32_t hold = 0;
  uint32_t release = 0;
  bool boost = false;
};

struct ThrottleState {
  ThrottleDomain domain[kMaxDomains];
  bool prochot = false;
  uint32_t prochot_count = 0;
};

// Power meter

struct PowerDomain {
  bool valid1 = false;
  uint16_t raw_volt = 0;
  uint16_t raw_current = 0;
  bool valid2 = false;
  int64_t volt_product = 0;
  int64_t current_product = 0;
  bool valid3 = false;
  uint16_t volt = 0;
  uint16_t current = 0;
  uint32_t power = 0;
  bool stale = false;
  bool cur_trip = false;
  uint32_t silence = 0;
  bool request_lost = false;
  bool request_returned = false;
  bool request_cur_trip = false;
  uint64_t current_average = 0;
  uint32_t current_average_copy = 0;
  uint64_t average_result = 0;
  bool average_pending = false;
};

struct PowerState {
  PowerDomain domain[kMaxDomains];
  uint32_t package_power = 0;
  bool package_trip = false;
  bool request_package_trip = false;
  uint64_t energy = 0;
  uint64_t long_average = 0;
  uint64_t short_average = 0;
  uint64_t energy_copy = 0;
  uint32_t package_power_copy = 0;
  uint32_t long_copy = 0;
  uint32_t short_copy = 0;
  bool averages_done = false;
  int update_step = 0;
  uint32_t update_power = 0;
  uint64_t update_energy = 0;
  uint64_t update_long = 0;
  uint64_t update_short = 0;
};

// Limiter

struct LoopResult {
  int32_t error = 0;
  int64_t proportional = 0;
  uint32_t candidate = 0;
  int32_t output_raw = 0;
  int32_t output = 0;
};

struct LimiterState {
  uint32_t integrator[kMaxLoops] = {};
  uint8_t cap[kMaxDomains] = {};
  uint16_t rise[kMaxDomains] = {};
  bool cap_update[kMaxDomains] = {};
  uint8_t package_cap = 255;
  uint16_t package_rise = 255;
  uint32_t tick_count = 0;
  bool apply = false;
  int pass_step = -1;
  bool stale[kMaxDomains] = {};
  bool unmasked[kMaxDomains] = {};
  bool any_stale = false;
  LoopResult loop[kMaxLoops];
  uint32_t floor_count[kMaxDomains] = {};
  bool floor[kMaxDomains] = {};
  int floor_loop[kMaxDomains] = {};
  bool floor_rose[kMaxDomains] = {};
};

// Event log

struct LogState {
  LogEntry entry[kLogDepth];
  int count = 0;
  uint32_t drops = 0;
  bool pushed = false;
  bool dropped = false;
};

// Every flop of the block, and the settings decoded from the register words
struct ModelState {
  bool sync1 = false;
  bool sync2 = false;
  bool core_out_of_reset = false;
  uint64_t cycle = 0;
  RegisterState registers;
  Settings settings;
  SenseDomain sense[kMaxDomains];
  DroopDomain droop[kMaxDomains];
  ThrottleState throttle;
  PowerState power;
  LimiterState limiter;
  LogState log;
};

// Signals that cross units within one cycle
struct CycleView {
  int num_domains = kMaxDomains;
  bool active[kMaxDomains] = {};
  bool close[kMaxDomains] = {};
  uint32_t now = 0;
  bool us_tick = false;
  uint64_t cycle = 0;
};

// Arithmetic shared by the units and the self-test
int64_t arithmetic_shift(int64_t value, int shift);
int64_t sign_extend(uint64_t value, int bits);
int64_t clip(int64_t value, int64_t low, int64_t high);
uint32_t load_line_drop(uint32_t rll, uint32_t current);
int32_t port_base(uint32_t reference, uint32_t drop, int32_t offset);
uint32_t correct_telemetry(uint32_t raw, int32_t offset, uint32_t gain);
uint64_t average_step(uint64_t average, uint64_t input, uint32_t k);
LoopResult pi_step(int64_t limit, int64_t average, const Gains& gains, uint32_t integrator);
uint32_t anti_windup(const LoopResult& result, uint32_t applied, uint32_t rise, uint32_t raise_step, uint32_t integrator,
                     bool held);
uint8_t next_cap(uint8_t cap, uint32_t bound, uint32_t raise_step, uint32_t floor);

// Register words
void reset_registers(RegisterState& registers, int num_domains);
void decode_settings(const RegisterState& registers, int num_domains, Settings& settings);
bool register_exists(uint32_t address, int num_domains);
bool register_writable(uint32_t address);
uint32_t read_register(const ModelState& state, int num_domains, uint32_t address);

// One edge per unit: each reads the state visible in the cycle (current) and
// writes the flops that the edge loads (next)
void registers_edge(const ModelState& current, const Pins& pins, const CycleView& view, ModelState& next);
void sense_edge(const ModelState& current, const Pins& pins, const CycleView& view, ModelState& next);
void droop_edge(const ModelState& current, const CycleView& view, ModelState& next);
void throttle_edge(const ModelState& current, const CycleView& view, ModelState& next);
void power_edge(const ModelState& current, const Pins& pins, const CycleView& view, ModelState& next);
void limiter_edge(const ModelState& current, const CycleView& view, ModelState& next);
void log_edge(const ModelState& current, const CycleView& view, ModelState& next, std::vector<LogRecord>& written);

// Reset values of the units' flops
void reset_sense(SenseDomain& domain, bool keep_drop);
void reset_droop(DroopDomain& domain);
void reset_throttle_domain(ThrottleDomain& domain);
void reset_power_domain(PowerDomain& domain);
void reset_power(PowerState& power);
void reset_limiter(LimiterState& limiter);

}  // namespace dpc
