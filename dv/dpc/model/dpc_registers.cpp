// Droop and power controller registers

#include <algorithm>

#include "dpc_state.h"

namespace dpc {

namespace {

enum class Access : uint8_t { kRw, kRo, kW1, kW1c };

struct RegisterInfo {
  uint32_t offset;
  Access access;
  uint32_t mask;
  uint32_t reset;
  int group;
};

// Global words, offsets from the block base
constexpr uint32_t kId = 0x000;
constexpr uint32_t kCtrl = 0x004;
constexpr uint32_t kCommit = 0x008;
constexpr uint32_t kForceCommit = 0x00C;
constexpr uint32_t kPending = 0x010;
constexpr uint32_t kStatus = 0x014;
constexpr uint32_t kIrqStatus = 0x018;
constexpr uint32_t kIrqEnable = 0x01C;
constexpr uint32_t kTick = 0x020;
constexpr uint32_t kProchotMin = 0x024;
constexpr uint32_t kNow = 0x028;
constexpr uint32_t kLogStatus = 0x040;
constexpr uint32_t kLogTime = 0x044;
constexpr uint32_t kLogInfo = 0x048;
constexpr uint32_t kLogDuration = 0x04C;
constexpr uint32_t kLogPop = 0x050;
constexpr uint32_t kPkgPeakPower = 0x080;
constexpr uint32_t kPkgAvgK = 0x084;
constexpr uint32_t kPkgPower = 0x090;
constexpr uint32_t kPkgLongAvg = 0x094;
constexpr uint32_t kPkgShortAvg = 0x098;
constexpr uint32_t kEnergyLo = 0x0A0;
constexpr uint32_t kEnergyHi = 0x0A4;
constexpr uint32_t kLimLongLimit = 0x0C0;
constexpr uint32_t kLimLongGains = 0x0C4;
constexpr uint32_t kLimShortLimit = 0x0C8;
constexpr uint32_t kLimShortGains = 0x0CC;
constexpr uint32_t kLimErrShift = 0x0D0;
constexpr uint32_t kLimCtl = 0x0D4;

// Domain words, offsets within a domain block
constexpr uint32_t kDetLevel1 = 0x00;
constexpr uint32_t kDetSlope = 0x0C;
constexpr uint32_t kDetBlank = 0x10;
constexpr uint32_t kDetTiming = 0x14;
constexpr uint32_t kDetRef = 0x18;
constexpr uint32_t kDetLoadLine = 0x1C;
constexpr uint32_t kDetStale = 0x20;
constexpr uint32_t kThrAction = 0x40;
constexpr uint32_t kThrFault = 0x44;
constexpr uint32_t kThrTiming = 0x48;
constexpr uint32_t kThrForce = 0x4C;
constexpr uint32_t kPwrVoltCorr = 0x60;
constexpr uint32_t kPwrCurCorr = 0x64;
constexpr uint32_t kPwrPeak = 0x68;
constexpr uint32_t kPwrCtrl = 0x6C;
constexpr uint32_t kPwrStale = 0x70;
constexpr uint32_t kLimCurLimit = 0x80;
constexpr uint32_t kLimCurGains = 0x84;
constexpr uint32_t kLimCaps = 0x88;
constexpr uint32_t kDomStatus = 0xC0;
constexpr uint32_t kDomJudge = 0xC4;
constexpr uint32_t kDomMeter = 0xC8;
constexpr uint32_t kDomPower = 0xCC;
constexpr uint32_t kDomCurAvg = 0xD0;
constexpr uint32_t kDomTrips1 = 0xE0;
constexpr uint32_t kDomResid1 = 0xF0;

constexpr uint32_t kIdValue = 0x44500101;
constexpr uint32_t kDomainBase = 0x100;
constexpr uint32_t kDomainSize = 0x100;

const RegisterInfo kGlobalRegisters[] = {
    {kId, Access::kRo, 0, kIdValue, kGroupNone},
    {kCtrl, Access::kRw, 0x00000F01, 0x00000F00, kGroupNone},
    {kCommit, Access::kW1, 0x010F0F0F, 0, kGroupNone},
    {kForceCommit, Access::kW1, 0x00000F0F, 0, kGroupNone},
    {kPending, Access::kRo, 0, 0, kGroupNone},
    {kStatus, Access::kRo, 0, 0, kGroupNone},
    {kIrqStatus, Access::kW1c, 0x3, 0, kGroupNone},
    {kIrqEnable, Access::kRw, 0x3, 0, kGroupNone},
    {kTick, Access::kRw, 0xFFFF, 399, kGroupNone},
    {kProchotMin, Access::kRw, 0xFFFF, 400, kGroupNone},
    {kNow, Access::kRo, 0, 0, kGroupNone},
    {kLogStatus, Access::kRo, 0, 0, kGroupNone},
    {kLogTime, Access::kRo, 0, 0, kGroupNone},
    {kLogInfo, Access::kRo, 0, 0, kGroupNone},
    {kLogDuration, Access::kRo, 0, 0, kGroupNone},
    {kLogPop, Access::kW1, 0x1, 0, kGroupNone},
    {kPkgPeakPower, Access::kRw, 0x03FFFFFF, 0x03FFFFFF, kGroupNone},
    {kPkgAvgK, Access::kRw, 0x00001F1F, 0x00000A0E, kGroupNone},
    {kPkgPower, Access::kRo, 0, 0, kGroupNone},
    {kPkgLongAvg, Access::kRo, 0, 0, kGroupNone},
    {kPkgShortAvg, Access::kRo, 0, 0, kGroupNone},
    {kEnergyLo, Access::kRo, 0, 0, kGroupNone},
    {kEnergyHi, Access::kRo, 0, 0, kGroupNone},
    {kLimLongLimit, Access::kRw, 0x03FFFFFF, 0x03FFFFFF, kGroupPackageLimit},
    {kLimLongGains, Access::kRw, 0xFFFFFFFF, 0x00100100, kGroupPackageLimit},
    {kLimShortLimit, Access::kRw, 0x03FFFFFF, 0x03FFFFFF, kGroupPackageLimit},
    {kLimShortGains, Access::kRw, 0xFFFFFFFF, 0x00100100, kGroupPackageLimit},
    {kLimErrShift, Access::kRw, 0x00001F1F, 0x00000808, kGroupPackageLimit},
    {kLimCtl, Access::kRw, 0xFFFF03FF, 0x10040009, kGroupPackageLimit},
};

const RegisterInfo kDomainRegisters[] = {
    {0x00, Access::kRw, 0xFF0F0FFF, 0x0A000028, kGroupDetector},
    {0x04, Access::kRw, 0xFF0F0FFF, 0x0A000050, kGroupDetector},
    {0x08, Access::kRw, 0xFF0F0FFF, 0x0A000078, kGroupDetector},
    {kDetSlope, Access::kRw, 0x3FFFBFFF, 0x00142028, kGroupDetector},
    {kDetBlank, Access::kRw, 0xFFFF0FFF, 0x01900014, kGroupDetector},
    {kDetTiming, Access::kRw, 0xFFFFFFFF, 0x01900190, kGroupDetector},
    {kDetRef, Access::kRw, 0x00010FFF, 0x00000640, kGroupDetector},
    {kDetLoadLine, Access::kRw, 0x0FFF03FF, 0x00000000, kGroupDetector},
    {kDetStale, Access::kRw, 0x00FF0FFF, 0x00400000, kGroupDetector},
    {kThrAction, Access::kRw, 0x000F0F0F, 0x000F0601, kGroupThrottle},
    {kThrFault, Access::kRw, 0x00007733, 0x00006612, kGroupThrottle},
    {kThrTiming, Access::kRw, 0xFFFFFFFF, 0x00C80190, kGroupThrottle},
    {kThrForce, Access::kRw, 0x3, 0, kGroupNone},
    {kPwrVoltCorr, Access::kRw, 0x0FFF03FF, 0x08000000, kGroupNone},
    {kPwrCurCorr, Access::kRw, 0x0FFF03FF, 0x08000000, kGroupNone},
    {kPwrPeak, Access::kRw, 0x00000FFF, 0x00000FFF, kGroupNone},
    {kPwrCtrl, Access::kRw, 0x001FFFFF, 0x000A0190, kGroupNone},
    {kPwrStale, Access::kRw, 0x00FFFFFF, 0, kGroupNone},
    {kLimCurLimit, Access::kRw, 0x001F0FFF, 0x00000FFF, kGroupDomainLimit},
    {kLimCurGains, Access::kRw, 0xFFFFFFFF, 0x00100100, kGroupDomainLimit},
    {kLimCaps, Access::kRw, 0x00FFFFFF, 0x001080FF, kGroupDomainLimit},
    {kDomStatus, Access::kRo, 0, 0x00FF0000, kGroupNone},
    {kDomJudge, Access::kRo, 0, 0, kGroupNone},
    {kDomMeter, Access::kRo, 0, 0, kGroupNone},
    {kDomPower, Access::kRo, 0, 0, kGroupNone},
    {kDomCurAvg, Access::kRo, 0, 0, kGroupNone},
    {0xE0, Access::kRo, 0, 0, kGroupNone},
    {0xE4, Access::kRo, 0, 0, kGroupNone},
    {0xE8, Access::kRo, 0, 0, kGroupNone},
    {0xF0, Access::kRo, 0, 0, kGroupNone},
    {0xF4, Access::kRo, 0, 0, kGroupNone},
    {0xF8, Access::kRo, 0, 0, kGroupNone},
};

struct Located {
  const RegisterInfo* info = nullptr;
  int domain = -1;
  uint32_t offset = 0;
};

Located locate(uint32_t address, int num_domains) {
  Located found;
  if (address & 0x3) return found;
  if (address < kDomainBase) {
    for (const RegisterInfo& info : kGlobalRegisters) {
      if (info.offset == address) found.info = &info;
    }
    found.offset = address;
    return found;
  }
  const int domain = static_cast<int>((address - kDomainBase) / kDomainSize);
  if (domain >= num_domains) return found;
  const uint32_t offset = (address - kDomainBase) % kDomainSize;
  for (const RegisterInfo& info : kDomainRegisters) {
    if (info.offset == offset) found.info = &info;
  }
  found.domain = domain;
  found.offset = offset;
  return found;
}

uint32_t domain_bits(int num_domains) { return (1u << num_domains) - 1; }

// Bits of COMMIT, FORCE_COMMIT and PENDING that exist in this build
uint32_t group_bits(int num_domains) {
  const uint32_t domains = domain_bits(num_domains);
  return domains | (domains << 8) | (domains << 16) | (1u << 24);
}

uint32_t word_index(uint32_t address) { return address >> 2; }

uint32_t domain_address(int domain, uint32_t offset) { return kDomainBase + kDomainSize * static_cast<uint32_t>(domain) + offset; }

uint32_t field(uint32_t word, int low, int width) { return (word >> low) & ((width >= 32) ? 0xFFFFFFFFu : ((1u << width) - 1)); }

Gains decode_gains(uint32_t gains_word, uint32_t shift) {
  Gains gains;
  gains.kp = static_cast<uint16_t>(field(gains_word, 0, 16));
  gains.ki = static_cast<uint16_t>(field(gains_word, 16, 16));
  gains.err_shift = static_cast<uint8_t>(shift);
  return gains;
}

bool group_safe(const ModelState& current, int group, int domain) {
  switch (group) {
    case kGroupDetector:
      return !current.droop[domain].open;
    case kGroupThrottle:
      return current.throttle.domain[domain].level == 0;
    default:
      return current.limiter.apply || !current.settings.global.enable;
  }
}

void apply_group(RegisterState& next, const RegisterState& current, int group, int domain) {
  if (group == kGroupPackageLimit) {
    for (const RegisterInfo& info : kGlobalRegisters) {
      if (info.group == group) next.live[word_index(info.offset)] = current.word[word_index(info.offset)];
    }
    return;
  }
  for (const RegisterInfo& info : kDomainRegisters) {
    if (info.group != group) continue;
    const uint32_t index = word_index(domain_address(domain, info.offset));
    next.live[index] = current.word[index];
  }
}

uint32_t lane_mask(uint8_t strobe) {
  uint32_t mask = 0;
  for (int lane = 0; lane < 4; ++lane) {
    if (strobe & (1u << lane)) mask |= 0xFFu << (8 * lane);
  }
  return mask;
}

}  // namespace

void reset_registers(RegisterState& registers, int num_domains) {
  registers = RegisterState();
  for (const RegisterInfo& info : kGlobalRegisters) registers.word[word_index(info.offset)] = info.reset;
  registers.word[word_index(kCtrl)] &= 0x1u | (domain_bits(num_domains) << 8);
  for (int domain = 0; domain < kMaxDomains; ++domain) {
    for (const RegisterInfo& info : kDomainRegisters) registers.word[word_index(domain_address(domain, info.offset))] = info.reset;
  }
  for (int index = 0; index < kRegisterWords; ++index) registers.live[index] = registers.word[index];
}

bool register_exists(uint32_t address, int num_domains) { return locate(address, num_domains).info != nullptr; }

bool register_writable(uint32_t address) {
  const Located found = locate(address, kMaxDomains);
  return found.info && found.info->access != Access::kRo;
}

void decode_settings(const RegisterState& registers, int num_domains, Settings& settings) {
  const uint32_t* word = registers.word;
  const uint32_t* live = registers.live;

  // Global and package settings
  const uint32_t ctrl = word[word_index(kCtrl)];
  settings.global.enable = ctrl & 1;
  settings.global.domain_mask = static_cast<uint8_t>(field(ctrl, 8, 4) & domain_bits(num_domains));
  settings.global.tick_div = static_cast<uint16_t>(field(word[word_index(kTick)], 0, 16));
  settings.global.prochot_min = static_cast<uint16_t>(field(word[word_index(kProchotMin)], 0, 16));
  settings.package_meter.peak_power = field(word[word_index(kPkgPeakPower)], 0, 26);
  settings.package_meter.long_avg_k = static_cast<uint8_t>(field(word[word_index(kPkgAvgK)], 0, 5));
  settings.package_meter.short_avg_k = static_cast<uint8_t>(field(word[word_index(kPkgAvgK)], 8, 5));

  // Package limiter group, live copy
  PackageLimitSettings& package = settings.package_limit;
  const uint32_t shifts = live[word_index(kLimErrShift)];
  package.long_limit = field(live[word_index(kLimLongLimit)], 0, 26);
  package.long_gains = decode_gains(live[word_index(kLimLongGains)], field(shifts, 0, 5));
  package.short_limit = field(live[word_index(kLimShortLimit)], 0, 26);
  package.short_gains = decode_gains(live[word_index(kLimShortGains)], field(shifts, 8, 5));
  const uint32_t control = live[word_index(kLimCtl)];
  package.ctl_period_m1 = static_cast<uint16_t>(field(control, 0, 10));
  package.raise_step = static_cast<uint8_t>(field(control, 16, 8));
  package.floor_ticks = static_cast<uint8_t>(field(control, 24, 8));

  for (int domain = 0; domain < kMaxDomains; ++domain) {
    auto live_word = [&](uint32_t offset) { return live[word_index(domain_address(domain, offset))]; };
    auto direct_word = [&](uint32_t offset) { return word[word_index(domain_address(domain, offset))]; };

    // Detector group
    DetectorSettings& detector = settings.detector[domain];
    for (int level = 0; level < kNumLevels; ++level) {
      const uint32_t level_word = live_word(kDetLevel1 + 4 * static_cast<uint32_t>(level));
      detector.threshold[level] = static_cast<uint16_t>(field(level_word, 0, 12));
      detector.filter_m1[level] = static_cast<uint8_t>(field(level_word, 16, 4));
      detector.hysteresis[level] = static_cast<uint8_t>(field(level_word, 24, 8));
    }
    const uint32_t slope = live_word(kDetSlope);
    detector.slope_threshold = static_cast<uint16_t>(field(slope, 0, 12));
    detector.slope_span = static_cast<uint8_t>(field(slope, 12, 2));
    detector.slope_en = field(slope, 15, 1);
    detector.slope_floor = static_cast<int32_t>(sign_extend(field(slope, 16, 14), 14));
    const uint32_t blank = live_word(kDetBlank);
    detector.blank_step = static_cast<uint16_t>(field(blank, 0, 12));
    detector.blank_time = static_cast<uint16_t>(field(blank, 16, 16));
    const uint32_t timing = live_word(kDetTiming);
    detector.merge_time = static_cast<uint16_t>(field(timing, 0, 16));
    detector.sense_timeout = static_cast<uint16_t>(field(timing, 16, 16));
    const uint32_t reference = live_word(kDetRef);
    detector.ref_override = static_cast<uint16_t>(field(reference, 0, 12));
    detector.ref_sel_reg = field(reference, 16, 1);
    const uint32_t load_line = live_word(kDetLoadLine);
    detector.offset = static_cast<int32_t>(sign_extend(field(load_line, 0, 10), 10));
    detector.rll = static_cast<uint16_t>(field(load_line, 16, 12));
    const uint32_t stale = live_word(kDetStale);
    detector.stale_current = static_cast<uint16_t>(field(stale, 0, 12));
    detector.stuck_count = static_cast<uint8_t>(field(stale, 16, 8));

    // Throttle group
    ThrottleSettings& throttle = settings.throttle[domain];
    const uint32_t action = live_word(kThrAction);
    for (int level = 0; level < kNumLevels; ++level) {
      throttle.action_level[level] = static_cast<uint8_t>(field(action, 8 * level, 2));
      throttle.action_boost[level] = field(action, 8 * level + 2, 1);
      throttle.action_prochot[level] = field(action, 8 * level + 3, 1);
    }
    const uint32_t fault = live_word(kThrFault);
    throttle.blind_level = static_cast<uint8_t>(field(fault, 0, 2));
    throttle.stale_level = static_cast<uint8_t>(field(fault, 4, 2));
    throttle.pkg_trip_level = static_cast<uint8_t>(field(fault, 8, 2));
    throttle.pkg_trip_prochot = field(fault, 10, 1);
    throttle.cur_trip_level = static_cast<uint8_t>(field(fault, 12, 2));
    throttle.cur_trip_prochot = field(fault, 14, 1);
    const uint32_t throttle_timing = live_word(kThrTiming);
    throttle.hold_time = static_cast<uint16_t>(field(throttle_timing, 0, 16));
    throttle.release_time = static_cast<uint16_t>(field(throttle_timing, 16, 16));
    settings.force[domain] = static_cast<uint8_t>(field(direct_word(kThrForce), 0, 2));

    // Meter settings, direct
    MeterSettings& meter = settings.meter[domain];
    meter.volt_offset = static_cast<int32_t>(sign_extend(field(direct_word(kPwrVoltCorr), 0, 10), 10));
    meter.volt_gain = static_cast<uint16_t>(field(direct_word(kPwrVoltCorr), 16, 12));
    meter.cur_offset = static_cast<int32_t>(sign_extend(field(direct_word(kPwrCurCorr), 0, 10), 10));
    meter.cur_gain = static_cast<uint16_t>(field(direct_word(kPwrCurCorr), 16, 12));
    meter.peak_current = static_cast<uint16_t>(field(direct_word(kPwrPeak), 0, 12));
    meter.telem_timeout = static_cast<uint16_t>(field(direct_word(kPwrCtrl), 0, 16));
    meter.cur_avg_k = static_cast<uint8_t>(field(direct_word(kPwrCtrl), 16, 5));
    meter.stale_power = field(direct_word(kPwrStale), 0, 24);

    // Domain limiter group
    DomainLimitSettings& limit = settings.domain_limit[domain];
    const uint32_t cur_limit = live_word(kLimCurLimit);
    limit.cur_limit = static_cast<uint16_t>(field(cur_limit, 0, 12));
    limit.cur_gains = decode_gains(live_word(kLimCurGains), field(cur_limit, 16, 5));
    const uint32_t caps = live_word(kLimCaps);
    limit.sw_max = static_cast<uint8_t>(field(caps, 0, 8));
    limit.failsafe_cap = static_cast<uint8_t>(field(caps, 8, 8));
    limit.cap_floor = static_cast<uint8_t>(field(caps, 16, 8));
  }
}

uint32_t read_register(const ModelState& state, int num_domains, uint32_t address) {
  const Located found = locate(address, num_domains);
  if (!found.info) return 0;
  const RegisterInfo& info = *found.info;
  if (info.access == Access::kW1) return 0;
  const RegisterState& registers = state.registers;
  if (info.access == Access::kW1c) return registers.irq_status;
  if (info.access == Access::kRw) return registers.word[word_index(address)] & info.mask;

  // Global status words
  const LogState& log = state.log;
  const LogEntry& head = log.entry[0];
  const PowerState& power = state.power;
  if (found.domain < 0) {
    switch (found.offset) {
      case kId:
        return kIdValue;
      case kPending:
        return registers.pending & group_bits(num_domains);
      case kStatus:
        return (state.throttle.prochot ? 1u : 0u) | (power.package_trip ? 2u : 0u);
      case kNow:
        return registers.now;
      case kLogStatus:
        return static_cast<uint32_t>(log.count) | (log.drops << 16);
      case kLogTime:
        return log.count ? head.time_stamp : 0;
      case kLogInfo:
        if (!log.count) return 0;
        return (head.cause & 0xFu) | ((head.domain & 0x3u) << 4) | ((head.level & 0x3u) << 8) |
               ((static_cast<uint32_t>(head.deficit) & 0x3FFFu) << 16) | (1u << 31);
      case kLogDuration:
        return log.count ? (head.duration & 0xFFFFFFu) : 0;
      case kPkgPower:
        return power.package_power_copy;
      case kPkgLongAvg:
        return power.long_copy;
      case kPkgShortAvg:
        return power.short_copy;
      case kEnergyLo:
        return static_cast<uint32_t>(power.energy_copy);
      case kEnergyHi:
        return registers.energy_high;
      default:
        return 0;
    }
  }

  // Domain status words
  const int domain = found.domain;
  const SenseDomain& sense = state.sense[domain];
  const DroopDomain& droop = state.droop[domain];
  const PowerDomain& meter = power.domain[domain];
  switch (found.offset) {
    case kDomStatus:
      return static_cast<uint32_t>(droop.level) | (static_cast<uint32_t>(state.throttle.domain[domain].level) << 4) |
             (droop.open ? 1u << 8 : 0) | (sense.lost ? 1u << 9 : 0) | (sense.stuck ? 1u << 10 : 0) |
             (meter.stale ? 1u << 11 : 0) | (meter.cur_trip ? 1u << 12 : 0) |
             (state.limiter.floor[domain] ? 1u << 13 : 0) | (static_cast<uint32_t>(state.limiter.cap[domain]) << 16);
    case kDomJudge: {
      const Judge& judge = sense.judge;
      return (static_cast<uint32_t>(judge.deficit) & 0x3FFFu) | (static_cast<uint32_t>(judge.over) << 16) |
             (static_cast<uint32_t>(judge.under) << 20) | (judge.slope_trip ? 1u << 24 : 0) |
             (judge.ref_step ? 1u << 25 : 0) | (judge.valid ? 1u << 31 : 0);
    }
    case kDomMeter:
      return meter.volt | (static_cast<uint32_t>(meter.current) << 16);
    case kDomPower:
      return meter.power;
    case kDomCurAvg:
      return meter.current_average_copy;
    default:
      break;
  }
  if (found.offset >= kDomTrips1 && found.offset < kDomTrips1 + 12) return droop.trips[(found.offset - kDomTrips1) / 4];
  if (found.offset >= kDomResid1 && found.offset < kDomResid1 + 12) return droop.residency[(found.offset - kDomResid1) / 4];
  return 0;
}

void registers_edge(const ModelState& current, const Pins& pins, const CycleView& view, ModelState& next) {
  const RegisterState& now = current.registers;
  RegisterState& after = next.registers;
  const int num_domains = view.num_domains;

  // Count the time base
  after.now = now.now + 1;
  if (now.tick_count >= current.settings.global.tick_div) {
    after.tick_count = 0;
    after.us_tick = true;
  } else {
    after.tick_count = now.tick_count + 1;
    after.us_tick = false;
  }

  // Apply the shadow groups whose safe point holds
  uint32_t applied = 0;
  for (int domain = 0; domain < num_domains; ++domain) {
    for (int group = kGroupDetector; group <= kGroupDomainLimit; ++group) {
      const uint32_t bit = 1u << (8 * group + domain);
      const bool forced = now.force & bit;
      if (forced || ((now.pending & bit) && group_safe(current, group, domain))) {
        apply_group(after, now, group, domain);
        applied |= bit;
      }
    }
  }
  const uint32_t package_bit = 1u << 24;
  if ((now.pending & package_bit) && group_safe(current, kGroupPackageLimit, 0)) {
    apply_group(after, now, kGroupPackageLimit, 0);
    applied |= package_bit;
  }
  after.pending = now.pending & ~applied;
  after.words_changed = applied != 0;
  after.force = 0;
  after.pop = false;

  // Set the interrupt status from the log strobes
  uint32_t status_set = (current.log.pushed ? 1u : 0u) | (current.log.dropped ? 2u : 0u);

  // Run the APB slave
  const ApbState& apb = now.apb;
  ApbState& apb_next = after.apb;
  const bool setup = pins.psel && !pins.penable;
  const bool first_access = pins.psel && pins.penable && !apb.ready;
  const bool second_access = pins.psel && pins.penable && apb.ready;
  if (setup) {
    apb_next.address = pins.paddr & 0xFFF;
    apb_next.write = pins.pwrite;
    apb_next.decoded = true;
  }
  apb_next.ready = first_access;
  apb_next.error = false;
  apb_next.read_data = 0;
  if (first_access) {
    const bool exists = register_exists(apb.address, num_domains);
    // A first access out of reset with no setup cycle seen is refused
    const bool error = !apb.decoded || !exists || (apb.write && !register_writable(apb.address));
    apb_next.error = error;
    if (!error && !apb.write) {
      apb_next.read_data = read_register(current, num_domains, apb.address);
      if (apb.address == kEnergyLo) after.energy_high = static_cast<uint32_t>(current.power.energy_copy >> 32);
    }
  }
  uint32_t status_clear = 0;
  if (second_access && apb.write && !apb.error) {
    const Located found = locate(apb.address, num_domains);
    const uint32_t lanes = lane_mask(pins.pstrb);
    const uint32_t data = pins.pwdata & lanes;
    const uint32_t index = word_index(apb.address);
    switch (found.info->access) {
      case Access::kRw: {
        uint32_t mask = found.info->mask & lanes;
        if (apb.address == kCtrl) mask &= 0x1u | (domain_bits(num_domains) << 8);
        after.word[index] = (now.word[index] & ~mask) | (pins.pwdata & mask);
        after.words_changed = true;
        break;
      }
      case Access::kW1c:
        status_clear = data & found.info->mask;
        break;
      case Access::kW1:
        if (apb.address == kCommit) {
          after.pending |= data & group_bits(num_domains);
        } else if (apb.address == kForceCommit) {
          after.force = data & 0x00000F0F & group_bits(num_domains);
        } else if (apb.address == kLogPop) {
          after.pop = data & 1;
        }
        break;
      case Access::kRo:
        break;
    }
  }
  after.irq_status = ((now.irq_status & ~status_clear) | status_set) & 0x3;
}

}  // namespace dpc
