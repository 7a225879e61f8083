// Bit fields of packed Verilator ports

#pragma once

#include <cstdint>
#include <type_traits>

#include "verilated.h"

namespace mrt::dpc::tb {

// Write a field of up to 64 bits into a port of up to 64 bits
template <typename T>
inline std::enable_if_t<std::is_integral_v<T>> put_bits(T& port, unsigned lsb, unsigned width, uint64_t value) {
  const uint64_t mask = width >= 64 ? ~0ULL : ((1ULL << width) - 1);
  uint64_t word = static_cast<uint64_t>(port);
  word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
  port = static_cast<T>(word);
}

template <typename T>
inline std::enable_if_t<std::is_integral_v<T>, uint64_t> get_bits(const T& port, unsigned lsb, unsigned width) {
  const uint64_t mask = width >= 64 ? ~0ULL : ((1ULL << width) - 1);
  return (static_cast<uint64_t>(port) >> lsb) & mask;
}

// The same for wide ports, one bit at a time
template <std::size_t Words>
inline void put_bits(VlWide<Words>& port, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; ++bit) {
    const unsigned at = lsb + bit;
    const uint32_t one = 1U << (at % 32);
    if ((value >> bit) & 1U) {
      port[at / 32] |= one;
    } else {
      port[at / 32] &= ~one;
    }
  }
}

template <std::size_t Words>
inline uint64_t get_bits(const VlWide<Words>& port, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; ++bit) {
    const unsigned at = lsb + bit;
    value |= static_cast<uint64_t>((port[at / 32] >> (at % 32)) & 1U) << bit;
  }
  return value;
}

// Small deterministic generator, so that a seed gives the same run everywhere
class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed * 0x9E3779B97F4A7C15ULL + 1) {}

  uint64_t next() {
    state_ ^= state_ >> 12;
    state_ ^= state_ << 25;
    state_ ^= state_ >> 27;
    return state_ * 0x2545F4914F6CDD1DULL;
  }

  // Uniform in [low, high]
  int64_t range(int64_t low, int64_t high) {
    return low + static_cast<int64_t>(next() % static_cast<uint64_t>(high - low + 1));
  }

  bool chance(double probability) { return (next() >> 11) * (1.0 / 9007199254740992.0) < probability; }

 private:
  uint64_t state_;
};

}  // namespace mrt::dpc::tb
