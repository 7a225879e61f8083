// Add and shed decisions

#include "mrt_shed.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

#include "mrt_registers.h"

namespace mrt {

namespace {

constexpr uint32_t kShedCfg = 0x098;
constexpr uint32_t kShedDwell = 0x09C;
constexpr int kTotalBits = 16;

int popcount(uint32_t word) { return __builtin_popcount(word); }

int highest(uint32_t word) { return word == 0 ? -1 : 31 - __builtin_clz(word); }

int lowest(uint32_t word) { return word == 0 ? -1 : __builtin_ctz(word); }

int as_signed(int value, int bits) {
  const int sign = 1 << (bits - 1);
  return ((value & ((1 << bits) - 1)) ^ sign) - sign;
}

std::string format(const char* pattern, ...) {
  char buffer[256];
  va_list arguments;
  va_start(arguments, pattern);
  std::vsnprintf(buffer, sizeof(buffer), pattern, arguments);
  va_end(arguments);
  return buffer;
}

}  // namespace

ShedConfig shed_config(const RegisterFile& registers) {
  ShedConfig config;
  const uint32_t thresholds = registers.live(kShedCfg);
  const uint32_t dwell = registers.live(kShedDwell);
  config.shed_threshold = static_cast<int>(thresholds & 0xFFFF);
  config.add_threshold = static_cast<int>(thresholds >> 16);
  config.dwell_us = dwell & 0xFFFF;
  config.min_phases = static_cast<int>((dwell >> 16) & 0xF);
  config.enable = ((dwell >> 24) & 1u) != 0;
  config.phase_en = registers.live(reg::kPhaseEn) & 0xFF;
  return config;
}

void ShedWatch::reset() { *this = ShedWatch(); }

void ShedWatch::step(const ShedCycle& now, const ShedConfig& config, Check& decisions) {
  // A phase that PHASE_EN brings in joins by its own rules, so it is left out
  if (config.phase_en != phase_en_before_) phase_en_change_ = now.cycle;
  phase_en_joining_ = (phase_en_joining_ | (config.phase_en & ~phase_en_before_)) & config.phase_en & ~now.active;
  phase_en_before_ = config.phase_en;
  const uint32_t out = config.phase_en & ~now.active & ~phase_en_joining_;
  const int n = popcount(now.active);
  const int total = as_signed(now.total, kTotalBits);
  const bool running = now.active != 0 && now.active_next != 0;
  const bool phase_en_quiet = now.cycle > phase_en_change_ + kAddWindowCycles;

  // Dwell in microsecond ticks, counted only once the tick phase is known
  const bool shed_condition = config.enable && running && total < config.shed_threshold * (n - 1);
  if (!shed_condition || !now.tick_known) {
    dwell_ = 0;
    dwell_known_ = now.tick_known && !shed_condition;
  } else if (now.tick) {
    ++dwell_;
  }
  const uint32_t drain_us = static_cast<uint32_t>(kDrainWindowCycles / 400 + 1);
  const bool shed_due = dwell_known_ && dwell_ + drain_us >= config.dwell_us && n > config.min_phases && !now.boost;
  if (shed_due) {
    shed_due_ = now.cycle;
    shed_due_until_ = now.cycle + kDrainWindowCycles;
    shed_due_seen_ = true;
  }

  // A cancel restarts the dwell and brings back every phase that shedding took out
  if (now.cancel && running) {
    dwell_ = 0;
    shed_due_until_ = std::min(shed_due_until_, now.cycle + kCancelSlack);
    returning_ = out;
    cancel_cycle_ = now.cycle;
  }
  returning_ = running ? returning_ & out & config.phase_en : 0;
  const bool add_condition = running && out != 0 && (total > config.add_threshold * n || now.boost || !config.enable);
  if (add_condition) {
    add_due_ = now.cycle;
    add_due_seen_ = true;
    if (!add_waiting_) add_since_ = now.cycle;
    add_waiting_ = true;
  } else {
    add_waiting_ = false;
  }

  // Every change of the stage enables while the rail runs
  if (!running || !phase_en_quiet) return;
  const uint32_t fell = now.active & ~now.active_next & config.phase_en;
  const uint32_t rose = now.active_next & ~now.active & config.phase_en & ~phase_en_joining_;
  for (uint32_t mask = fell; mask != 0; mask &= mask - 1) {
    const int phase = lowest(mask);
    const bool due = shed_due_seen_ && now.cycle <= shed_due_until_;
    const bool order = phase == highest(now.active);

    // A dwell that began before the tick phase was known cannot be judged
    if (dwell_known_) {
      decisions.score(config.enable && due && order,
                      format("cycle %llu: phase %d shed (stages %02x -> %02x), total %d, dwell %u us",
                             static_cast<unsigned long long>(now.cycle), phase, now.active, now.active_next, total,
                             dwell_));
    }
    dwell_ = 0;
    shed_due_seen_ = false;
  }
  for (uint32_t mask = rose; mask != 0; mask &= mask - 1) {
    const int phase = lowest(mask);
    const bool returning = ((returning_ >> phase) & 1u) != 0;
    const bool due = returning || (add_due_seen_ && now.cycle <= add_due_ + kAddWindowCycles);
    const bool order = returning || now.boost || !config.enable || phase == lowest(out);
    decisions.score(due && order, format("cycle %llu: phase %d added (stages %02x -> %02x), total %d",
                                         static_cast<unsigned long long>(now.cycle), phase, now.active,
                                         now.active_next, total));
    returning_ &= ~(1u << phase);
    add_waiting_ = false;
  }

  // Every phase out at a cancel must return
  if (returning_ != 0 && now.cycle > cancel_cycle_ + kMissedAddCycles) {
    decisions.miss(format("cycle %llu: phases %02x still out since the cancel in cycle %llu, stages %02x",
                          static_cast<unsigned long long>(now.cycle), returning_,
                          static_cast<unsigned long long>(cancel_cycle_), now.active));
    returning_ = 0;
  }

  // An add that stays due must happen
  if (add_waiting_ && now.cycle > add_since_ + kMissedAddCycles) {
    decisions.miss(format("cycle %llu: add due since cycle %llu with phases %02x out, stages %02x, total %d",
                          static_cast<unsigned long long>(now.cycle), static_cast<unsigned long long>(add_since_), out,
                          now.active, total));
    add_waiting_ = false;
  }
}

}  // namespace mrt
