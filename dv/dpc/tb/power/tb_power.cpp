// Power meter unit testbench

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vmrt_dpc_power_tb.h"
#include "port_bits.h"
#include "power_model.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

using mrt::dpc::tb::get_bits;
using mrt::dpc::tb::kMaxDomains;
using mrt::dpc::tb::MeterSettings;
using mrt::dpc::tb::PowerInputs;
using mrt::dpc::tb::PowerModel;
using mrt::dpc::tb::PowerOutputs;
using mrt::dpc::tb::put_bits;
using mrt::dpc::tb::Random;

#ifndef MRT_NUM_DOMAINS
#define MRT_NUM_DOMAINS 4
#endif
constexpr int kDomains = MRT_NUM_DOMAINS;
constexpr int kRequests = 3 * kDomains + 1;

// How a case drives the meter
struct Knobs {
  int cycles = 200000;
  double sample_rate = 0.06;
  double silence_rate = 2e-4;
  int silence_max = 400;
  int tick_div_low = 20;
  int tick_div_high = 80;
  double mask_rate = 0.0;
  // Chance of masking one domain for one to four cycles
  double mask_pulse_rate = 0.0;
  double disable_rate = 0.0;
  double settings_rate = 1e-4;
  double wild_rate = 0.05;
  // Least counts of events that the case must reach
  uint64_t min_updates = 100;
  uint64_t min_ignored = 0;
  uint64_t min_lost = 0;
  uint64_t min_trips = 1;
  uint64_t min_high_energy = 1;
  uint64_t min_cancelled = 0;
};

struct Case {
  std::string name;
  Knobs knobs;
};

std::vector<Case> cases() {
  std::vector<Case> list;
  list.push_back(Case{"random", {}});
  {
    Case item{"telemetry_lost", {}};
    item.knobs.silence_rate = 3e-3;
    item.knobs.min_lost = 20;
    list.push_back(item);
  }
  {
    Case item{"fast_ticks", {}};
    item.knobs.tick_div_low = 0;
    item.knobs.tick_div_high = kDomains + 10;
    item.knobs.min_ignored = 100;
    list.push_back(item);
  }
  {
    Case item{"mask_enable", {}};
    item.knobs.mask_rate = 1e-3;
    item.knobs.disable_rate = 2e-5;
    item.knobs.silence_rate = 1e-3;
    item.knobs.settings_rate = 1e-3;
    item.knobs.min_high_energy = 0;
    list.push_back(item);
  }
  {
    Case item{"mask_pulse", {}};
    item.knobs.mask_pulse_rate = 0.02;
    item.knobs.tick_div_low = kDomains + 7;
    item.knobs.tick_div_high = 30;
    item.knobs.min_cancelled = 200;
    item.knobs.min_high_energy = 0;
    list.push_back(item);
  }
  {
    Case item{"extremes", {}};
    item.knobs.wild_rate = 0.6;
    item.knobs.settings_rate = 2e-3;
    item.knobs.sample_rate = 0.3;
    list.push_back(item);
  }
  return list;
}

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top_(std::make_unique<Vmrt_dpc_power_tb>(context)) {}

  void drive(const PowerInputs& in) {
    Vmrt_dpc_power_tb& t = *top_;
    t.enable_i = in.enable;
    t.domain_mask_i = in.mask & ((1U << kDomains) - 1);
    t.now_i = in.now;
    t.us_tick_i = in.us_tick;
    t.peak_power_i = in.peak_power;
    t.long_avg_k_i = in.long_avg_k;
    t.short_avg_k_i = in.short_avg_k;
    for (int d = 0; d < kDomains; ++d) {
      const MeterSettings& s = in.settings[d];
      put_bits(t.tel_valid_i, d, 1, in.tel_valid[d]);
      put_bits(t.tel_volt_i, 12 * d, 12, in.tel_volt[d]);
      put_bits(t.tel_cur_i, 12 * d, 12, in.tel_cur[d]);
      put_bits(t.volt_offset_i, 10 * d, 10, static_cast<uint32_t>(s.volt_offset));
      put_bits(t.volt_gain_i, 12 * d, 12, s.volt_gain);
      put_bits(t.cur_offset_i, 10 * d, 10, static_cast<uint32_t>(s.cur_offset));
      put_bits(t.cur_gain_i, 12 * d, 12, s.cur_gain);
      put_bits(t.peak_current_i, 12 * d, 12, s.peak_current);
      put_bits(t.telem_timeout_i, 16 * d, 16, s.telem_timeout);
      put_bits(t.stale_power_i, 24 * d, 24, s.stale_power);
      put_bits(t.cur_avg_k_i, 5 * d, 5, s.cur_avg_k);
    }
    t.eval();
  }

  void reset(bool asserted) {
    top_->rst_ni = !asserted;
    top_->eval();
  }

  void edge() {
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
  }

  Vmrt_dpc_power_tb& top() { return *top_; }

 private:
  std::unique_ptr<Vmrt_dpc_power_tb> top_;
};

MeterSettings random_settings(Random& random, const Knobs& knobs) {
  MeterSettings s;
  const bool wild = random.chance(knobs.wild_rate);
  s.volt_offset = static_cast<int32_t>(wild ? random.range(-512, 511) : random.range(-20, 20));
  s.volt_gain = static_cast<uint32_t>(wild ? random.range(0, 4095) : random.range(1900, 2200));
  s.cur_offset = static_cast<int32_t>(wild ? random.range(-512, 511) : random.range(-20, 20));
  s.cur_gain = static_cast<uint32_t>(wild ? random.range(0, 4095) : random.range(1900, 2200));
  s.peak_current = static_cast<uint32_t>(random.chance(0.2) ? 4095 : random.range(1500, 4095));
  s.telem_timeout = static_cast<uint32_t>(random.chance(0.15) ? 0 : random.range(1, 300));
  s.stale_power = static_cast<uint32_t>(random.range(0, (1 << 24) - 1));
  s.cur_avg_k = static_cast<uint32_t>(random.chance(0.1) ? random.range(0, 31) : random.range(0, 8));
  return s;
}

int run_case(const Case& item, uint64_t seed, VerilatedContext* context) {
  std::printf("case %s, seed %llu, %d domains\n", item.name.c_str(), (unsigned long long)seed, kDomains);
  std::fflush(stdout);
  const Knobs& knobs = item.knobs;
  Random random(seed * 104729 + std::hash<std::string>{}(item.name));
  Bench bench(context);
  PowerModel model(kDomains);

  bench.reset(true);
  for (int i = 0; i < 4; ++i) bench.edge();
  bench.reset(false);

  PowerInputs in;
  in.mask = (1U << kDomains) - 1;
  for (int d = 0; d < kDomains; ++d) in.settings[d] = random_settings(random, knobs);
  in.peak_power = static_cast<uint32_t>(random.range(10000000, 40000000));
  in.long_avg_k = 6;
  in.short_avg_k = 2;

  int tick_div = static_cast<int>(random.range(knobs.tick_div_low, knobs.tick_div_high));
  int tick_count = 0;
  std::array<int, kMaxDomains> silent{};
  std::array<uint32_t, kMaxDomains> level_volt{};
  std::array<uint32_t, kMaxDomains> level_cur{};
  for (int d = 0; d < kDomains; ++d) {
    level_volt[d] = static_cast<uint32_t>(random.range(1000, 3000));
    level_cur[d] = static_cast<uint32_t>(random.range(500, 3500));
  }

  int failures = 0;
  int misses_printed = 0;
  uint64_t scored = 0;
  uint64_t misses = 0;
  uint64_t lost = 0;
  uint64_t trips = 0;
  uint64_t high_energy = 0;
  uint64_t copies_seen = 0;
  std::array<int, kMaxDomains> pulse_left{};

  for (int cycle = 0; cycle < knobs.cycles; ++cycle) {
    in.now = static_cast<uint32_t>(cycle * 5 + 3);

    // Enable, mask and settings
    if (cycle == 8) in.enable = true;
    if (in.enable && cycle > 8 && random.chance(knobs.disable_rate)) in.enable = false;
    if (!in.enable && cycle > 8 && random.chance(0.05)) in.enable = true;
    if (random.chance(knobs.mask_rate)) in.mask ^= 1U << random.range(0, kDomains - 1);
    for (int d = 0; d < kDomains; ++d) {
      if (pulse_left[d] > 0 && --pulse_left[d] == 0) in.mask |= 1U << d;
    }
    if (random.chance(knobs.mask_pulse_rate)) {
      const int d = static_cast<int>(random.range(0, kDomains - 1));
      if (pulse_left[d] == 0 && ((in.mask >> d) & 1U)) {
        in.mask &= ~(1U << d);
        pulse_left[d] = static_cast<int>(random.range(1, 4));
      }
    }
    if (random.chance(knobs.settings_rate)) {
      in.settings[random.range(0, kDomains - 1)] = random_settings(random, knobs);
    }
    if (random.chance(knobs.settings_rate)) {
      in.peak_power = static_cast<uint32_t>(random.chance(0.2) ? 0x3FFFFFF : random.range(5000000, 40000000));
      in.long_avg_k = static_cast<uint32_t>(random.range(0, 31));
      in.short_avg_k = static_cast<uint32_t>(random.range(0, 12));
    }

    // Microsecond tick, from a divider that changes now and then
    in.us_tick = ++tick_count > tick_div;
    if (in.us_tick) {
      tick_count = 0;
      if (random.chance(0.01)) tick_div = static_cast<int>(random.range(knobs.tick_div_low, knobs.tick_div_high));
    }

    // Telemetry, with silences that outlast the timeout
    for (int d = 0; d < kDomains; ++d) {
      if (silent[d] > 0) {
        --silent[d];
        in.tel_valid[d] = false;
        continue;
      }
      if (random.chance(knobs.silence_rate)) silent[d] = static_cast<int>(random.range(1, knobs.silence_max));
      in.tel_valid[d] = random.chance(knobs.sample_rate);
      if (random.chance(0.002)) {
        level_volt[d] = static_cast<uint32_t>(random.range(0, 4095));
        level_cur[d] = static_cast<uint32_t>(random.range(0, 4095));
      }
      const bool wild = random.chance(knobs.wild_rate);
      in.tel_volt[d] = static_cast<uint32_t>(
          wild ? random.range(0, 4095) : std::clamp<int64_t>(level_volt[d] + random.range(-30, 30), 0, 4095));
      in.tel_cur[d] = static_cast<uint32_t>(
          wild ? random.range(0, 4095) : std::clamp<int64_t>(level_cur[d] + random.range(-200, 200), 0, 4095));
    }

    // Compare this cycle's outputs
    bench.drive(in);
    const PowerOutputs& expect = model.outputs();
    Vmrt_dpc_power_tb& t = bench.top();
    std::string detail;
    auto compare = [&](const char* what, uint64_t got, uint64_t want) {
      if (got != want) {
        detail += std::string(" ") + what + " " + std::to_string(got) + "/" + std::to_string(want);
      }
    };
    for (int d = 0; d < kDomains; ++d) {
      compare("volt", get_bits(t.volt_o, 12 * d, 12), expect.volt[d]);
      compare("current", get_bits(t.current_o, 12 * d, 12), expect.current[d]);
      compare("power", get_bits(t.power_o, 24 * d, 24), expect.power[d]);
      compare("stale", get_bits(t.stale_o, d, 1), expect.stale[d]);
      compare("cur_trip", get_bits(t.cur_trip_o, d, 1), expect.cur_trip[d]);
      compare("cur_avg", get_bits(t.cur_avg_o, 12 * d, 12), expect.cur_avg_copy[d]);
    }
    compare("pkg_trip", t.pkg_trip_o, expect.pkg_trip);
    compare("pkg_power", t.pkg_power_o, expect.pkg_power_copy);
    compare("energy", t.energy_o, expect.energy_copy);
    compare("long", t.long_power_o, expect.long_copy);
    compare("short", t.short_power_o, expect.short_copy);
    compare("done", t.avg_done_o, expect.avg_done);
    for (int r = 0; r < kRequests; ++r) {
      const bool valid = get_bits(t.log_valid_o, r, 1);
      compare(("log" + std::to_string(r)).c_str(), valid, expect.log[r]);
      if (!valid) continue;
      const bool package = r == kRequests - 1;
      const uint64_t cause = package ? 2 : (r % 3 == 0 ? 7 : (r % 3 == 1 ? 8 : 3));
      const uint64_t domain = package ? 0 : static_cast<uint64_t>(r / 3);
      compare("log_time", get_bits(t.log_time_o, 32 * r, 32), in.now);
      compare("log_cause", get_bits(t.log_cause_o, 4 * r, 4), cause);
      compare("log_domain", get_bits(t.log_domain_o, 2 * r, 2), domain);
      compare("log_rest", get_bits(t.log_rest_o, r, 1), 0);
      if (!package && r % 3 == 0) ++lost;
      if (package || r % 3 == 2) ++trips;
    }
    if (expect.avg_done) ++copies_seen;
    if (expect.energy_copy >> 32) ++high_energy;
    ++scored;
    if (!detail.empty()) {
      ++misses;
      if (misses_printed++ < 10) std::printf("  miss at cycle %d:%s\n", cycle, detail.c_str());
    }

    model.step(in);
    bench.edge();
  }

  std::printf("  %llu cycles scored, %llu missed\n", (unsigned long long)scored, (unsigned long long)misses);
  std::printf("  %llu updates, %llu ignored ticks, %llu telemetry lost, %llu trips, %llu cycles with energy >= 2^32\n",
              (unsigned long long)copies_seen, (unsigned long long)model.ignored_ticks(), (unsigned long long)lost,
              (unsigned long long)trips, (unsigned long long)high_energy);
  std::printf("  %llu current average jobs cancelled by the mask\n", (unsigned long long)model.cancelled_jobs());
  if (misses != 0) ++failures;
  auto least = [&](const char* what, uint64_t seen, uint64_t wanted) {
    if (seen < wanted) {
      std::printf("  FAIL %s: %llu seen, at least %llu wanted\n", what, (unsigned long long)seen,
                  (unsigned long long)wanted);
      ++failures;
    }
  };
  least("updates", copies_seen, knobs.min_updates);
  least("ignored ticks", model.ignored_ticks(), knobs.min_ignored);
  least("telemetry lost", lost, knobs.min_lost);
  least("trips", trips, knobs.min_trips);
  least("cycles with energy at or above 2^32", high_energy, knobs.min_high_energy);
  least("cancelled jobs", model.cancelled_jobs(), knobs.min_cancelled);
  if (context->gotError()) {
    std::printf("  FAIL bound checker: an assertion failed\n");
    ++failures;
  }
  std::printf("case %s: %s\n", item.name.c_str(), failures == 0 ? "PASS" : "FAIL");
  return failures;
}

}  // namespace

int main(int argc, char** argv) {
  std::string selected = "all";
  uint64_t seed = 1;
  for (int index = 1; index < argc; ++index) {
    if (std::strcmp(argv[index], "--case") == 0 && index + 1 < argc) {
      selected = argv[++index];
    } else if (std::strcmp(argv[index], "--seed") == 0 && index + 1 < argc) {
      seed = std::strtoull(argv[++index], nullptr, 0);
    } else if (argv[index][0] != '+') {
      std::printf("usage: %s [--case NAME|all] [--seed N]\nTEST FAILED\n", argv[0]);
      return 2;
    }
  }
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  int failures = 0;
  int ran = 0;
  for (const Case& item : cases()) {
    if (selected != "all" && selected != item.name) continue;
    failures += run_case(item, seed, context.get());
    ++ran;
  }
  if (ran == 0) {
    std::printf("no case named %s\n", selected.c_str());
    failures = 1;
  }
#if VM_COVERAGE
  if (const char* folder = std::getenv("MRT_COVERAGE_DIR")) {
    // Name the data by the test, so the runs of one binary keep their own
    const char* test = std::getenv("MRT_TEST_NAME");
    const std::string name = test ? std::string(test) : "tb_dpc_power_" + selected + "_" + std::to_string(seed);
    const std::string path = std::string(folder) + "/" + name + ".dat";
    context->coveragep()->write(path.c_str());
  }
#endif
  std::printf(failures == 0 ? "TEST PASSED\n" : "TEST FAILED\n");
  return failures == 0 ? 0 : 1;
}
