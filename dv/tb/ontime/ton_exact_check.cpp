// Base on-time arithmetic against exact rounding

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <thread>
#include <vector>

#include "ontime_ton_exact.h"

namespace {

using mrt::tb::exact_rounded_ton;

// Widths and constants of the arithmetic as built
constexpr int kRecipBits = 32;
constexpr int kRecipExp = 41;
constexpr int kTonShift = 45;
constexpr int kSplit = 16;
constexpr int kRemBits = 12;
constexpr int kUpperBits = 29;
constexpr uint32_t kRefMax = 4095;
constexpr uint32_t kTswMax = 65535;
constexpr uint32_t kVinMax = 4095;

// Rated range
constexpr uint32_t kRatedRefLow = 1000;
constexpr uint32_t kRatedRefHigh = 3040;
constexpr uint32_t kRatedTswLow = 8533;
constexpr uint32_t kRatedTswHigh = 42667;

uint64_t mask(int bits) { return (uint64_t{1} << bits) - 1; }

// Shift-subtract reciprocal, two quotient bits in each step
uint64_t built_reciprocal(uint32_t vin_avg) {
  const uint32_t divisor = std::max(vin_avg, mrt::kVinFloor);
  uint32_t remainder = uint32_t{1} << (kRecipExp - kRecipBits);
  uint64_t quotient = 0;
  for (int step = 0; step < kRecipBits / 2; ++step) {
    for (int half = 0; half < 2; ++half) {
      const uint32_t trial = remainder << 1;
      const bool fits = trial >= divisor;
      remainder = static_cast<uint32_t>((fits ? trial - divisor : trial) & mask(kRemBits));
      quotient = ((quotient << 1) | (fits ? 1 : 0)) & mask(kRecipBits);
    }
  }
  return quotient;
}

// Partial products, sums and rounding stage by stage
uint64_t built_pipeline(uint32_t ref_code, uint32_t tsw, uint64_t reciprocal) {
  const uint64_t raised = (reciprocal + 1) & mask(kRecipBits);
  const uint64_t rt = uint64_t{ref_code} * tsw;
  const uint64_t rt_low = rt & mask(kSplit);
  const uint64_t rt_high = rt >> kSplit;
  const uint64_t recip_low = raised & mask(kSplit);
  const uint64_t recip_high = raised >> kSplit;
  const uint64_t ll_high = (rt_low * recip_low) >> kSplit;
  const uint64_t cross = rt_low * recip_high + rt_high * recip_low;
  const uint64_t hh = rt_high * recip_high + (uint64_t{1} << (kTonShift - 2 * kSplit - 1));
  const uint64_t carry = (ll_high + (cross & mask(kSplit))) >> kSplit;
  const uint64_t upper = (hh + (cross >> kSplit)) & mask(kUpperBits);
  return ((upper + carry) & mask(kUpperBits)) >> (kTonShift - 2 * kSplit);
}

// The formula as the specification gives it
uint64_t built_formula(uint32_t ref_code, uint32_t tsw, uint32_t vin_avg) {
  const uint64_t raised = (uint64_t{1} << kRecipExp) / std::max(vin_avg, mrt::kVinFloor) + 1;
  return (uint64_t{ref_code} * tsw * raised + (uint64_t{1} << (kTonShift - 1))) >> kTonShift;
}

struct Tally {
  uint64_t compared = 0;
  uint64_t failures = 0;
  std::string first;

  void score(bool good, uint32_t ref_code, uint32_t tsw, uint32_t vin_avg, uint64_t built, uint64_t exact) {
    ++compared;
    if (good) return;
    if (failures++ == 0) {
      char text[160];
      std::snprintf(text, sizeof(text), "R=%u TSW=%u V=%u: built %llu, exact %llu", ref_code, tsw, vin_avg,
                    (unsigned long long)built, (unsigned long long)exact);
      first = text;
    }
  }
  void add(const Tally& other) {
    compared += other.compared;
    if (failures == 0 && other.failures != 0) first = other.first;
    failures += other.failures;
  }
};

bool report(const char* name, const Tally& tally) {
  const bool pass = tally.failures == 0 && tally.compared != 0;
  std::printf("%s %s: %llu compared, %llu wrong%s%s\n", pass ? "PASS" : "FAIL", name,
              (unsigned long long)tally.compared, (unsigned long long)tally.failures,
              tally.failures ? ", first " : "", tally.first.c_str());
  std::fflush(stdout);
  return pass;
}

void compare_pipeline(Tally& tally, uint32_t ref_code, uint32_t tsw, uint32_t vin_avg,
                      const std::vector<uint64_t>& reciprocals) {
  const uint64_t built = built_pipeline(ref_code, tsw, reciprocals[vin_avg]);
  const uint64_t exact = exact_rounded_ton(ref_code, tsw, vin_avg);
  tally.score(built == exact, ref_code, tsw, vin_avg, built, exact);
}

// Every quotient the reciprocal can give, against integer division
bool check_reciprocal(const std::vector<uint64_t>& reciprocals) {
  Tally tally;
  for (uint32_t vin = 0; vin <= kVinMax; ++vin) {
    const uint64_t exact = (uint64_t{1} << kRecipExp) / std::max(vin, mrt::kVinFloor);
    const bool fits = exact + 1 <= mask(kRecipBits);
    tally.score(reciprocals[vin] == exact && fits, 0, 0, vin, reciprocals[vin], exact);
  }
  return report("reciprocal, VIN_AVG 0 to 4095", tally);
}

// The failing inputs of the old arithmetic, an exact half and the register extremes
bool check_named(const std::vector<uint64_t>& reciprocals) {
  struct Named {
    uint32_t ref_code, tsw, vin_avg;
  };
  const Named named[] = {{3026, 39347, 3000}, {3082, 64766, 2666}, {1500, 16016, 3000}, {kRefMax, kTswMax, kVinMax},
                         {kRefMax, kTswMax, 1024}, {kRefMax, kTswMax, 0},    {1, 1, kVinMax},   {0, kTswMax, 1024},
                         {kRatedRefLow, kRatedTswLow, kVinMax}, {kRatedRefHigh, kRatedTswHigh, 1024}};
  Tally tally;
  for (const auto& item : named) {
    const uint64_t built = built_pipeline(item.ref_code, item.tsw, reciprocals[item.vin_avg]);
    const uint64_t formula = built_formula(item.ref_code, item.tsw, item.vin_avg);
    const uint64_t exact = exact_rounded_ton(item.ref_code, item.tsw, item.vin_avg);
    std::printf("  R=%u TSW=%u VIN_AVG=%u: exact %llu, built %llu, formula %llu\n", item.ref_code, item.tsw,
                item.vin_avg, (unsigned long long)exact, (unsigned long long)built, (unsigned long long)formula);
    tally.score(built == exact && formula == exact, item.ref_code, item.tsw, item.vin_avg, built, exact);
  }
  return report("named inputs", tally);
}

// Every R and TSW of the rated range at the given averages, the formula
// stepped along TSW with integers only
Tally sweep_rated(const std::vector<uint32_t>& averages) {
  Tally tally;
  for (const uint32_t vin : averages) {
    const uint64_t divisor = uint64_t{16} * std::max(vin, mrt::kVinFloor);
    const uint64_t raised = (uint64_t{1} << kRecipExp) / std::max(vin, mrt::kVinFloor) + 1;
    for (uint32_t ref_code = kRatedRefLow; ref_code <= kRatedRefHigh; ++ref_code) {
      const uint64_t product = uint64_t{ref_code} * kRatedTswLow;
      uint64_t quotient = (2 * product + divisor) / (2 * divisor);
      uint64_t remainder = (2 * product + divisor) % (2 * divisor);
      uint64_t scaled = product * raised + (uint64_t{1} << (kTonShift - 1));
      const uint64_t scaled_step = uint64_t{ref_code} * raised;
      uint64_t wrong = 0;
      for (uint32_t tsw = kRatedTswLow; tsw <= kRatedTswHigh; ++tsw) {
        wrong += (scaled >> kTonShift) != quotient;
        scaled += scaled_step;
        remainder += 2 * ref_code;
        if (remainder >= 2 * divisor) {
          remainder -= 2 * divisor;
          ++quotient;
        }
      }
      tally.compared += kRatedTswHigh - kRatedTswLow + 1;
      if (wrong == 0) continue;

      // Name the first wrong TSW in the message
      tally.compared -= wrong;
      for (uint32_t tsw = kRatedTswLow; tsw <= kRatedTswHigh && wrong != 0; ++tsw) {
        const uint64_t built = built_formula(ref_code, tsw, vin);
        const uint64_t exact = exact_rounded_ton(ref_code, tsw, vin);
        if (built == exact) continue;
        tally.score(false, ref_code, tsw, vin, built, exact);
        --wrong;
      }
    }
  }
  return tally;
}

// Averages from the floor to 4095 in steps, with the ends and those of the
// failing inputs of the old arithmetic, swept in parallel
bool check_rated(int threads, uint32_t vin_step) {
  std::vector<uint32_t> averages = {2666, 3000, kVinMax};
  for (uint32_t vin = mrt::kVinFloor; vin <= kVinMax; vin += vin_step) averages.push_back(vin);
  std::sort(averages.begin(), averages.end());
  averages.erase(std::unique(averages.begin(), averages.end()), averages.end());

  std::vector<std::vector<uint32_t>> shares(static_cast<size_t>(threads));
  for (size_t index = 0; index < averages.size(); ++index) shares[index % shares.size()].push_back(averages[index]);
  std::vector<Tally> tallies(shares.size());
  std::vector<std::thread> workers;
  for (size_t index = 0; index < shares.size(); ++index) {
    workers.emplace_back([&, index]() { tallies[index] = sweep_rated(shares[index]); });
  }
  for (auto& worker : workers) worker.join();
  Tally total;
  for (const auto& tally : tallies) total.add(tally);
  char name[160];
  std::snprintf(name, sizeof(name), "rated range, R %u to %u, TSW %u to %u, %zu averages from 1024 to 4095 (step %u)",
                kRatedRefLow, kRatedRefHigh, kRatedTswLow, kRatedTswHigh, averages.size(), vin_step);
  return report(name, total);
}

uint64_t inverse(uint64_t value, uint64_t modulus) {
  int64_t old_r = static_cast<int64_t>(value), r = static_cast<int64_t>(modulus);
  int64_t old_s = 1, s = 0;
  while (r != 0) {
    const int64_t q = old_r / r;
    std::swap(old_r, r);
    r -= q * old_r;
    std::swap(old_s, s);
    s -= q * old_s;
  }
  return static_cast<uint64_t>((old_s % static_cast<int64_t>(modulus) + static_cast<int64_t>(modulus)) %
                               static_cast<int64_t>(modulus));
}

uint64_t gcd(uint64_t a, uint64_t b) {
  while (b != 0) {
    a %= b;
    std::swap(a, b);
  }
  return a;
}

// Every R, TSW and V of the registers whose R x TSW lies one below an exact
// half or on one, the inputs nearest the rounding point
bool check_halves(const std::vector<uint64_t>& reciprocals) {
  Tally below, on;
  for (uint32_t vin = mrt::kVinFloor; vin <= kVinMax; ++vin) {
    const uint64_t modulus = uint64_t{16} * vin;
    for (uint32_t ref_code = 1; ref_code <= kRefMax; ++ref_code) {
      const uint64_t common = gcd(ref_code, modulus);
      const uint64_t reduced = modulus / common;
      const uint64_t step_inverse = reduced == 1 ? 0 : inverse((ref_code / common) % reduced, reduced);
      for (const uint64_t residue : {8 * uint64_t{vin} - 1, 8 * uint64_t{vin}}) {
        if (residue % common != 0) continue;
        const uint64_t first = (residue / common) % reduced * step_inverse % reduced;
        Tally& tally = residue == 8 * uint64_t{vin} ? on : below;
        for (uint64_t tsw = first == 0 ? reduced : first; tsw <= kTswMax; tsw += reduced) {
          compare_pipeline(tally, ref_code, static_cast<uint32_t>(tsw), vin, reciprocals);
        }
      }
    }
  }
  const bool pass_below = report("registers, R x TSW one below an exact half", below);
  const bool pass_on = report("registers, R x TSW on an exact half", on);
  return pass_below && pass_on;
}

// Random inputs over the whole registers, stage by stage
bool check_random(const std::vector<uint64_t>& reciprocals, uint64_t samples) {
  std::mt19937_64 engine(1);
  Tally tally;
  for (uint64_t index = 0; index < samples; ++index) {
    const uint64_t word = engine();
    const auto ref_code = static_cast<uint32_t>(word & kRefMax);
    const auto tsw = static_cast<uint32_t>((word >> 12) & kTswMax);
    const auto vin = static_cast<uint32_t>((word >> 28) & kVinMax);
    compare_pipeline(tally, ref_code, tsw, vin, reciprocals);
  }
  return report("registers, random R, TSW and VIN_AVG", tally);
}

}  // namespace

int main(int argc, char** argv) {
  int threads = 1;
  uint32_t vin_step = 37;
  uint64_t samples = 100000000;
  for (int index = 1; index < argc; ++index) {
    const std::string arg = argv[index];
    if (arg == "--threads" && index + 1 < argc) {
      threads = std::max(1, std::atoi(argv[++index]));
    } else if (arg == "--vin-step" && index + 1 < argc) {
      vin_step = static_cast<uint32_t>(std::max(1, std::atoi(argv[++index])));
    } else if (arg == "--samples" && index + 1 < argc) {
      samples = std::strtoull(argv[++index], nullptr, 10);
    } else {
      std::fprintf(stderr, "usage: %s [--threads N] [--vin-step N] [--samples N]\n", argv[0]);
      return 2;
    }
  }

  std::vector<uint64_t> reciprocals(kVinMax + 1);
  for (uint32_t vin = 0; vin <= kVinMax; ++vin) reciprocals[vin] = built_reciprocal(vin);

  bool pass = check_reciprocal(reciprocals);
  pass = check_named(reciprocals) && pass;
  pass = check_halves(reciprocals) && pass;
  pass = check_random(reciprocals, samples) && pass;
  pass = check_rated(threads, vin_step) && pass;
  std::printf("%s\n", pass ? "TEST PASSED" : "TEST FAILED");
  return pass ? 0 : 1;
}
