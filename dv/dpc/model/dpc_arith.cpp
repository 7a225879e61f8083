// Droop and power controller arithmetic

#include <algorithm>

#include "dpc_state.h"

namespace dpc {

int64_t arithmetic_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  if (shift >= 63) return value < 0 ? -1 : 0;
  // Shift right rounding toward minus infinity, whatever the compiler does with >> on negatives
  return value >= 0 ? value >> shift : -((-value + (int64_t{1} << shift) - 1) >> shift);
}

int64_t sign_extend(uint64_t value, int bits) {
  const uint64_t span = uint64_t{1} << bits;
  value &= span - 1;
  return (value & (span >> 1)) ? static_cast<int64_t>(value) - static_cast<int64_t>(span) : static_cast<int64_t>(value);
}

int64_t clip(int64_t value, int64_t low, int64_t high) { return std::min(std::max(value, low), high); }

uint32_t load_line_drop(uint32_t rll, uint32_t current) { return ((rll & 0xFFF) * (current & 0xFFF)) >> 10; }

int32_t port_base(uint32_t reference, uint32_t drop, int32_t offset) {
  const int32_t effective = std::max(static_cast<int32_t>(reference) - static_cast<int32_t>(drop), 0);
  return effective - offset;
}

uint32_t correct_telemetry(uint32_t raw, int32_t offset, uint32_t gain) {
  const int64_t sum = static_cast<int64_t>(raw) + offset;
  const int64_t product = sum * static_cast<int64_t>(gain);
  return static_cast<uint32_t>(clip(arithmetic_shift(product, 11), 0, 4095));
}

uint64_t average_step(uint64_t average, uint64_t input, uint32_t k) {
  const int64_t difference = static_cast<int64_t>(input << 20) - static_cast<int64_t>(average);
  return static_cast<uint64_t>(static_cast<int64_t>(average) + arithmetic_shift(difference, static_cast<int>(std::min(k, 20u))));
}

LoopResult pi_step(int64_t limit, int64_t average, const Gains& gains, uint32_t integrator) {
  LoopResult result;
  result.error = static_cast<int32_t>(clip(arithmetic_shift(limit - average, gains.err_shift), -32768, 32767));
  result.proportional = static_cast<int64_t>(gains.kp) * result.error;
  const int64_t increment = static_cast<int64_t>(gains.ki) * result.error;
  result.candidate = static_cast<uint32_t>(clip(static_cast<int64_t>(integrator) + increment, 0, kIntegratorMax));
  result.output_raw = static_cast<int32_t>(arithmetic_shift(result.proportional + result.candidate, 16));
  result.output = static_cast<int32_t>(clip(result.output_raw, 0, 255));
  return result;
}

uint32_t anti_windup(const LoopResult& result, uint32_t applied, uint32_t rise, uint32_t raise_step, uint32_t integrator,
                     bool held) {
  if (held) return integrator;
  const int64_t output = result.output_raw;
  const uint32_t target = result.error > 0 ? std::min<uint32_t>(255, applied + raise_step) : applied;
  auto pull_to = [&](uint32_t value) {
    return static_cast<uint32_t>(clip((static_cast<int64_t>(value) << 16) - result.proportional, 0, kIntegratorMax));
  };
  if (output < applied) return pull_to(applied);
  if (output == applied && applied < rise) return result.candidate;
  return pull_to(target);
}

uint8_t next_cap(uint8_t cap, uint32_t bound, uint32_t raise_step, uint32_t floor) {
  const uint32_t raised = std::min<uint32_t>(255, cap + raise_step);
  return static_cast<uint8_t>(std::max(floor, std::min(bound, raised)));
}

}  // namespace dpc
