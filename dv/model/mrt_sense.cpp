// Current-sense model

#include "mrt_sense.h"

#include <algorithm>

#include "mrt_registers.h"

namespace mrt {

namespace {

constexpr int kCorrectShift = 11;
constexpr int kAverageShift = 15;
constexpr std::array<int64_t, kNumPhases + 1> kReciprocal = {0, 32768, 16384, 10923, 8192, 6554, 5461, 4681, 4096};

int64_t wrap(int64_t value, int bits) {
  const int64_t span = int64_t{1} << bits;
  int64_t result = value & (span - 1);
  if (result & (span >> 1)) result -= span;
  return result;
}

uint32_t as_word(int64_t value) { return static_cast<uint32_t>(static_cast<int32_t>(value)); }

int as_int(uint32_t word) { return static_cast<int32_t>(word); }

}  // namespace

SenseConfig sense_config(const RegisterFile& registers) {
  SenseConfig config;
  for (int phase = 0; phase < kNumPhases; ++phase) {
    const uint32_t word = registers.live(reg::kIsnsCal0 + 4 * static_cast<uint32_t>(phase));
    config.offset[phase] = word & 0x3FF;
    config.gain[phase] = (word >> 16) & 0xFFF;
  }
  const uint32_t share = registers.live(reg::kShareCfg);
  config.share_gain = share & 0xFF;
  config.share_clamp = static_cast<int>((share >> 8) & 0x1F);
  config.filter = static_cast<int>((share >> 16) & 0xF);
  config.oc_phase_limit = static_cast<int>(registers.live(reg::kOcPhaseCfg) & 0xFFF);
  const uint32_t valley = registers.live(reg::kIlimCfg);
  config.valley_limit = static_cast<int>(valley & 0xFFF);
  config.valley_enable = ((valley >> 31) & 1u) != 0;
  return config;
}

void SenseModel::reset() {
  accepted_ = false;
  last_cycle_ = 0;
  filter_.fill(0);
  share_.fill(0);
  total_ = 0;
  for (int phase = 0; phase < kNumPhases; ++phase) {
    balance_history_[phase].clear();
    limit_history_[phase].clear();
    valley_history_[phase].clear();
    filtered_history_[phase].clear();
    balance_history_[phase].record(0, 0);
    limit_history_[phase].record(0, 0);
    valley_history_[phase].record(0, 0);
    filtered_history_[phase].record(0, 0);
  }
  total_history_.clear();
  total_history_.record(0, 0);
  flags_next_ = kNumPhases;
}

bool SenseModel::in_flight(uint64_t cycle) const {
  return accepted_ && cycle >= last_cycle_ && cycle < last_cycle_ + kBalanceEdge + kNumPhases;
}

bool SenseModel::offer(uint64_t cycle, const std::array<uint32_t, kNumPhases>& samples, uint32_t active,
                       const SenseConfig& config) {
  if (accepted_ && cycle < last_cycle_ + kIgnoreCycles) return false;
  accepted_ = true;
  last_cycle_ = cycle;
  ++sets_;

  // Correct each sample; settle() checks it against the phase and valley limits
  std::array<int64_t, kNumPhases> current{};
  for (int phase = 0; phase < kNumPhases; ++phase) {
    const int64_t difference = static_cast<int64_t>(samples[phase] & 0x3FF) - config.offset[phase];
    current[phase] = wrap((difference * config.gain[phase]) >> kCorrectShift, kCurrentBits);
    corrected_[phase] = static_cast<int>(current[phase]);
  }
  flags_cycle_ = cycle;
  flags_next_ = 0;

  // Filter every phase and average over the active ones
  int64_t total = 0;
  const int count = __builtin_popcount(active & ((1u << kNumPhases) - 1u));
  for (int phase = 0; phase < kNumPhases; ++phase) {
    filter_[phase] += ((current[phase] << kFilterFraction) - filter_[phase]) >> config.filter;
    filtered_history_[phase].record(cycle + kTotalEdge, as_word(filtered(phase)));
    if ((active >> phase) & 1u) total += filtered(phase);
  }
  total_ = static_cast<int>(wrap(total, 16));
  total_history_.record(cycle + kTotalEdge, as_word(total_));
  const int64_t average = (static_cast<int64_t>(total_) * kReciprocal[count]) >> kAverageShift;

  // Step the sharing integrators and latch each balance correction
  const int64_t limit = int64_t{config.share_clamp} << kShareFraction;
  for (int phase = 0; phase < kNumPhases; ++phase) {
    if ((active >> phase) & 1u) {
      const int64_t step = int64_t{config.share_gain} * (average - filtered(phase));
      share_[phase] = std::clamp(share_[phase] + step, -limit, limit);
    } else {
      share_[phase] = 0;
    }
    const int64_t balance = std::clamp<int64_t>(share_[phase] >> kShareFraction, -config.share_clamp,
                                                config.share_clamp);
    balance_history_[phase].record(cycle + kBalanceEdge + static_cast<uint64_t>(phase), as_word(balance));
  }
  return true;
}

void SenseModel::settle(uint64_t edge, const SenseConfig& config) {
  while (flags_next_ < kNumPhases && flags_cycle_ + kLimitEdge + static_cast<uint64_t>(flags_next_) <= edge) {
    const int phase = flags_next_++;
    const uint64_t flag_edge = flags_cycle_ + kLimitEdge + static_cast<uint64_t>(phase);
    const bool over = corrected_[phase] > config.oc_phase_limit;
    const bool valley = config.valley_enable && corrected_[phase] > config.valley_limit;
    limit_history_[phase].record(flag_edge, over ? 1u : 0u);
    valley_history_[phase].record(flag_edge, valley ? 1u : 0u);
  }
}

int SenseModel::balance_at(int phase, uint64_t cycle) const { return as_int(balance_history_[phase].at(cycle)); }

uint32_t SenseModel::over_limit_before(uint64_t cycle) const {
  if (cycle == 0) return 0;
  uint32_t mask = 0;
  for (int phase = 0; phase < kNumPhases; ++phase) {
    if (limit_history_[phase].at(cycle - 1) != 0) mask |= 1u << phase;
  }
  return mask;
}

uint32_t SenseModel::valley_before(uint64_t cycle) const {
  if (cycle == 0) return 0;
  uint32_t mask = 0;
  for (int phase = 0; phase < kNumPhases; ++phase) {
    if (valley_history_[phase].at(cycle - 1) != 0) mask |= 1u << phase;
  }
  return mask;
}

}  // namespace mrt
