// Limiter unit testbench

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vmrt_dpc_limit_tb.h"
#include "limit_model.h"
#include "port_bits.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

using mrt::dpc::tb::get_bits;
using mrt::dpc::tb::kMaxDomains;
using mrt::dpc::tb::LimitInputs;
using mrt::dpc::tb::LimitModel;
using mrt::dpc::tb::LimitOutputs;
using mrt::dpc::tb::LimitSettings;
using mrt::dpc::tb::LoopGains;
using mrt::dpc::tb::put_bits;
using mrt::dpc::tb::Random;

#ifndef MRT_NUM_DOMAINS
#define MRT_NUM_DOMAINS 4
#endif
constexpr int kDomains = MRT_NUM_DOMAINS;

// How a case drives the limiter
struct Knobs {
  int cycles = 200000;
  int done_gap_min = 30;
  int done_gap_max = 60;
  bool plant = false;
  double load_low = 0.8;
  double load_high = 1.5;
  int gain_low = 8;
  int gain_high = 14;
  int shift_low = 0;
  int shift_high = 8;
  double stale_rate = 0.0;
  double mask_rate = 0.0;
  double disable_rate = 0.0;
  double settings_rate = 2e-4;
  // Chance of an error at a clip edge, and of a zero or tiny gain
  double edge_rate = 0.0;
  double small_gain_rate = 0.0;
  // Chance that every loop sees an error of exactly +1
  double unit_error_rate = 0.0;
  // Integral gain 3 alone, and errors that drive every integrator just past its top
  bool top_edge = false;
  // Limits far under the averages, lifted halfway through the case
  bool release = false;
  int floor_high = 40;
  int period_high = 3;
  // Least counts of events that the case must reach
  uint64_t min_updates = 50;
  uint64_t min_floors = 0;
  uint64_t min_skipped = 0;
  uint64_t min_held = 0;
};

struct Case {
  std::string name;
  Knobs knobs;
};

std::vector<Case> cases() {
  std::vector<Case> list;
  {
    Case item{"random_walk", {}};
    list.push_back(item);
  }
  {
    Case item{"plant", {}};
    item.knobs.plant = true;
    item.knobs.load_low = 1.2;
    item.knobs.load_high = 1.5;
    item.knobs.floor_high = 20;
    list.push_back(item);
  }
  {
    Case item{"saturate", {}};
    item.knobs.gain_low = 13;
    item.knobs.gain_high = 16;
    item.knobs.shift_high = 2;
    list.push_back(item);
  }
  {
    Case item{"stale_floor", {}};
    item.knobs.plant = true;
    item.knobs.load_low = 1.5;
    item.knobs.load_high = 4.0;
    item.knobs.stale_rate = 2e-4;
    item.knobs.floor_high = 4;
    item.knobs.min_floors = 5;
    item.knobs.min_held = 20;
    list.push_back(item);
  }
  {
    Case item{"edges", {}};
    item.knobs.edge_rate = 0.3;
    item.knobs.small_gain_rate = 0.4;
    item.knobs.settings_rate = 1e-3;
    list.push_back(item);
  }
  {
    Case item{"integrator_top", {}};
    item.knobs.top_edge = true;
    item.knobs.cycles = 20000;
    item.knobs.min_updates = 0;
    list.push_back(item);
  }
  {
    Case item{"release", {}};
    item.knobs.release = true;
    item.knobs.cycles = 40000;
    item.knobs.settings_rate = 0.0;
    item.knobs.min_updates = 20;
    list.push_back(item);
  }
  {
    Case item{"skip", {}};
    item.knobs.done_gap_min = 3;
    item.knobs.done_gap_max = 2 * (kDomains + 2) + 12;
    item.knobs.period_high = 1;
    item.knobs.min_skipped = 20;
    list.push_back(item);
  }
  {
    Case item{"mask_enable", {}};
    item.knobs.plant = true;
    item.knobs.mask_rate = 5e-4;
    item.knobs.disable_rate = 5e-5;
    item.knobs.stale_rate = 1e-4;
    item.knobs.settings_rate = 1e-3;
    list.push_back(item);
  }
  return list;
}

class Bench {
 public:
  Bench(VerilatedContext* context) : top_(std::make_unique<Vmrt_dpc_limit_tb>(context)) {}

  void drive(const LimitInputs& in) {
    Vmrt_dpc_limit_tb& t = *top_;
    const LimitSettings& s = in.settings;
    t.enable_i = in.enable;
    t.domain_mask_i = in.mask & ((1U << kDomains) - 1);
    t.now_i = in.now;
    t.long_limit_i = s.long_limit;
    t.long_kp_i = s.long_gains.kp;
    t.long_ki_i = s.long_gains.ki;
    t.long_shift_i = s.long_gains.shift;
    t.short_limit_i = s.short_limit;
    t.short_kp_i = s.short_gains.kp;
    t.short_ki_i = s.short_gains.ki;
    t.short_shift_i = s.short_gains.shift;
    t.ctl_period_m1_i = s.period_m1;
    t.raise_step_i = s.raise_step;
    t.floor_ticks_i = s.floor_ticks;
    t.long_power_i = in.long_power;
    t.short_power_i = in.short_power;
    t.avg_done_i = in.avg_done;
    for (int d = 0; d < kDomains; ++d) {
      put_bits(t.cur_limit_i, 12 * d, 12, s.cur_limit[d]);
      put_bits(t.cur_kp_i, 16 * d, 16, s.cur_gains[d].kp);
      put_bits(t.cur_ki_i, 16 * d, 16, s.cur_gains[d].ki);
      put_bits(t.cur_shift_i, 5 * d, 5, s.cur_gains[d].shift);
      put_bits(t.sw_max_i, 8 * d, 8, s.sw_max[d]);
      put_bits(t.failsafe_cap_i, 8 * d, 8, s.failsafe_cap[d]);
      put_bits(t.cap_floor_i, 8 * d, 8, s.cap_floor[d]);
      put_bits(t.stale_i, d, 1, in.stale[d]);
      put_bits(t.cur_avg_i, 12 * d, 12, in.cur_avg[d]);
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

  Vmrt_dpc_limit_tb& top() { return *top_; }

 private:
  std::unique_ptr<Vmrt_dpc_limit_tb> top_;
};

// Random settings within the case's ranges
LoopGains random_gains(Random& random, const Knobs& knobs) {
  LoopGains gains;
  gains.kp = static_cast<uint32_t>(random.range(0, (1LL << random.range(knobs.gain_low, knobs.gain_high)) - 1));
  gains.ki = static_cast<uint32_t>(random.range(0, (1LL << random.range(knobs.gain_low - 2, knobs.gain_high)) - 1));
  if (random.chance(knobs.small_gain_rate)) gains.kp = static_cast<uint32_t>(random.range(0, 2));
  if (random.chance(knobs.small_gain_rate)) gains.ki = static_cast<uint32_t>(random.range(0, 3));
  gains.shift = static_cast<uint32_t>(random.chance(0.05) ? random.range(0, 31)
                                                           : random.range(knobs.shift_low, knobs.shift_high));
  return gains;
}

LimitSettings random_settings(Random& random, const Knobs& knobs) {
  LimitSettings s;
  s.long_limit = static_cast<uint32_t>(random.range(1 << 12, 1 << 22));
  s.short_limit = static_cast<uint32_t>(random.range(s.long_limit, std::min<int64_t>(2LL * s.long_limit, 0x3FFFFFF)));
  s.long_gains = random_gains(random, knobs);
  s.short_gains = random_gains(random, knobs);
  s.period_m1 = static_cast<uint32_t>(random.range(0, knobs.period_high));
  s.raise_step = static_cast<uint32_t>(random.chance(0.1) ? random.range(0, 255) : random.range(0, 16));
  s.floor_ticks = static_cast<uint32_t>(random.range(0, knobs.floor_high));
  for (int d = 0; d < kMaxDomains; ++d) {
    s.cur_limit[d] = static_cast<uint32_t>(random.range(200, 4000));
    s.cur_gains[d] = random_gains(random, knobs);
    s.sw_max[d] = static_cast<uint32_t>(random.chance(0.7) ? 255 : random.range(0, 255));
    s.failsafe_cap[d] = static_cast<uint32_t>(random.range(0, 255));
    s.cap_floor[d] = static_cast<uint32_t>(random.chance(0.3) ? 0 : random.range(0, 120));
  }
  if (knobs.release) {
    const LoopGains slow{1024, 1, 0};
    s.long_gains = s.short_gains = slow;
    s.cur_gains.fill(slow);
    s.raise_step = static_cast<uint32_t>(random.range(1, 8));
    s.sw_max.fill(255);
    s.cap_floor.fill(0);
  }
  if (knobs.top_edge) {
    const LoopGains top{0, 3, 0};
    s.long_gains = s.short_gains = top;
    s.cur_gains.fill(top);
    s.sw_max.fill(255);
    s.cap_floor.fill(0);
  }
  return s;
}

int run_case(const Case& item, uint64_t seed, VerilatedContext* context) {
  std::printf("case %s, seed %llu, %d domains\n", item.name.c_str(), (unsigned long long)seed, kDomains);
  std::fflush(stdout);
  const Knobs& knobs = item.knobs;
  Random random(seed * 7919 + std::hash<std::string>{}(item.name));
  Bench bench(context);
  LimitModel model(kDomains);

  // Reset: every output idle
  int failures = 0;
  bench.reset(true);
  for (int i = 0; i < 4; ++i) bench.edge();
  bench.reset(false);

  LimitInputs in;
  in.enable = false;
  in.mask = (1U << kDomains) - 1;
  LimitSettings pending = random_settings(random, knobs);
  in.settings = LimitSettings{};

  // Plant state: per-domain load at full cap, in power and current units
  std::array<double, kMaxDomains> load_power{};
  std::array<double, kMaxDomains> load_current{};
  auto new_loads = [&]() {
    const double share = in.settings.long_limit / static_cast<double>(kDomains);
    for (int d = 0; d < kDomains; ++d) {
      load_power[d] = share * (knobs.load_low + (knobs.load_high - knobs.load_low) * random.range(0, 1000) / 1000.0);
      load_current[d] = in.settings.cur_limit[d] * (0.5 + random.range(0, 1000) / 1000.0);
    }
  };
  double long_avg = 0;
  double short_avg = 0;
  std::array<double, kMaxDomains> cur_avg{};
  int64_t long_walk = 0;
  int64_t short_walk = 0;
  std::array<int64_t, kMaxDomains> cur_walk{};

  int next_done = 20;
  int misses_printed = 0;
  uint64_t scored = 0;
  uint64_t misses = 0;
  uint64_t updates = 0;
  uint64_t floors = 0;
  uint64_t applies = 0;
  uint64_t rises_checked = 0;
  uint64_t rises_short = 0;
  int release_applies = 0;
  std::array<uint32_t, kMaxDomains> pass_cap{};
  new_loads();

  for (int cycle = 0; cycle < knobs.cycles; ++cycle) {
    in.now = static_cast<uint32_t>(cycle * 3 + 17);

    // Enable after a few cycles, and drop it now and then
    if (cycle == 10) in.enable = true;
    if (in.enable && cycle > 10 && random.chance(knobs.disable_rate)) in.enable = false;
    if (!in.enable && cycle > 10 && random.chance(0.05)) in.enable = true;
    if (random.chance(knobs.mask_rate)) in.mask ^= 1U << random.range(0, kDomains - 1);
    if (random.chance(knobs.stale_rate)) {
      const int d = static_cast<int>(random.range(0, kDomains - 1));
      in.stale[d] = !in.stale[d];
    }
    if (random.chance(knobs.settings_rate)) pending = random_settings(random, knobs);
    if (random.chance(2e-4)) new_loads();

    // Averages change only with the done pulse
    in.avg_done = --next_done <= 0;
    if (in.avg_done) {
      next_done = static_cast<int>(random.range(knobs.done_gap_min, knobs.done_gap_max));
      const LimitOutputs& now_out = model.outputs();
      if (knobs.release) {
        const LimitSettings& s = in.settings;
        const bool lifted = cycle >= knobs.cycles / 2;
        long_avg = lifted ? s.long_limit / 2.0 : 2.0 * s.long_limit;
        short_avg = lifted ? s.short_limit / 2.0 : 2.0 * s.short_limit;
        for (int d = 0; d < kDomains; ++d) cur_avg[d] = lifted ? s.cur_limit[d] / 2.0 : s.cur_limit[d];
      } else if (knobs.plant) {
        double power = 0;
        for (int d = 0; d < kDomains; ++d) {
          if (!((in.mask >> d) & 1U)) continue;
          const double scale = now_out.cap[d] / 255.0;
          power += load_power[d] * scale;
          const double current = load_current[d] * scale;
          cur_avg[d] += (current - cur_avg[d]) / 16.0;
        }
        long_avg += (power - long_avg) / 64.0;
        short_avg += (power - short_avg) / 8.0;
      } else {
        const int64_t spread = 3000;
        long_walk = std::clamp<int64_t>(long_walk + random.range(-300, 300), -spread, spread);
        short_walk = std::clamp<int64_t>(short_walk + random.range(-300, 300), -spread, spread);
        // Errors just inside and just outside the 16-bit clip
        static const int64_t kEdges[] = {32767, 32768, 32769, -32767, -32768, -32769, 0, 1, -1};
        if (random.chance(knobs.edge_rate)) long_walk = -kEdges[random.range(0, 8)];
        if (random.chance(knobs.edge_rate)) short_walk = -kEdges[random.range(0, 8)];
        long_avg = static_cast<double>(in.settings.long_limit) + (long_walk << in.settings.long_gains.shift);
        short_avg = static_cast<double>(in.settings.short_limit) + (short_walk << in.settings.short_gains.shift);
        for (int d = 0; d < kDomains; ++d) {
          cur_walk[d] = std::clamp<int64_t>(cur_walk[d] + random.range(-40, 40), -800, 800);
          cur_avg[d] = static_cast<double>(in.settings.cur_limit[d]) + (cur_walk[d] << std::min(in.settings.cur_gains[d].shift, 2U));
        }
      }
      if (!knobs.plant && random.chance(knobs.unit_error_rate)) {
        const LimitSettings& s = in.settings;
        long_avg = static_cast<double>(s.long_limit) - static_cast<double>(1ULL << s.long_gains.shift);
        short_avg = static_cast<double>(s.short_limit) - static_cast<double>(1ULL << s.short_gains.shift);
        for (int d = 0; d < kDomains; ++d) {
          cur_avg[d] = static_cast<double>(s.cur_limit[d]) - static_cast<double>(1ULL << s.cur_gains[d].shift);
        }
      }
      if (knobs.top_edge) {
        const int64_t e = random.chance(0.2) ? 32767 : 1;
        const LimitSettings& s = in.settings;
        long_avg = static_cast<double>(std::max<int64_t>(0, s.long_limit - e));
        short_avg = static_cast<double>(std::max<int64_t>(0, s.short_limit - e));
        for (int d = 0; d < kDomains; ++d) cur_avg[d] = static_cast<double>(s.cur_limit[d] - std::min<int64_t>(e, 100));
      }
      in.long_power = static_cast<uint32_t>(std::clamp(long_avg, 0.0, 67108863.0));
      in.short_power = static_cast<uint32_t>(std::clamp(short_avg, 0.0, 67108863.0));
      for (int d = 0; d < kDomains; ++d) in.cur_avg[d] = static_cast<uint32_t>(std::clamp(cur_avg[d], 0.0, 4095.0));
    }

    // Compare this cycle's outputs
    bench.drive(in);
    const LimitOutputs& expect = model.outputs();
    Vmrt_dpc_limit_tb& t = bench.top();
    std::string detail;
    if (t.apply_o != expect.apply) detail += " apply " + std::to_string(t.apply_o) + "/" + std::to_string(expect.apply);
    for (int d = 0; d < kDomains; ++d) {
      const uint32_t cap = static_cast<uint32_t>(get_bits(t.cap_o, 8 * d, 8));
      const uint32_t all_cap = static_cast<uint32_t>(get_bits(t.all_cap_o, 8 * d, 8));
      const bool update = get_bits(t.update_o, d, 1);
      const bool floor = get_bits(t.floor_o, d, 1);
      const bool log = get_bits(t.log_valid_o, d, 1);
      if (cap != expect.cap[d] || all_cap != expect.cap[d]) {
        detail += " cap" + std::to_string(d) + " " + std::to_string(cap) + "/" + std::to_string(expect.cap[d]);
      }
      if (update != expect.update[d]) detail += " update" + std::to_string(d);
      if (floor != expect.floor[d]) detail += " floor" + std::to_string(d);
      if (log != expect.log[d]) detail += " log" + std::to_string(d);
      if (log) {
        const bool entry_ok = get_bits(t.log_time_o, 32 * d, 32) == in.now && get_bits(t.log_cause_o, 4 * d, 4) == 4 &&
                              get_bits(t.log_domain_o, 2 * d, 2) == static_cast<uint64_t>(d) &&
                              get_bits(t.log_rest_o, d, 1) == 0;
        if (!entry_ok) detail += " entry" + std::to_string(d);
        ++floors;
      }
      if (update) ++updates;
    }
    if (t.apply_o) ++applies;

    // Check that a released cap rises by the raise step at every pass
    if (knobs.release && t.apply_o && cycle >= knobs.cycles / 2) {
      ++release_applies;
      for (int d = 0; d < kDomains; ++d) {
        const uint32_t cap = static_cast<uint32_t>(get_bits(t.cap_o, 8 * d, 8));
        if (release_applies >= 3 && pass_cap[d] < 255) {
          const uint32_t wanted = std::min<uint32_t>(255, pass_cap[d] + in.settings.raise_step);
          ++rises_checked;
          if (cap != wanted) {
            ++rises_short;
            if (rises_short <= 5) {
              std::printf("  domain %d cap rose from %u to %u in a pass, %u wanted\n", d, pass_cap[d], cap, wanted);
            }
          }
        }
        pass_cap[d] = cap;
      }
    }
    ++scored;
    if (!detail.empty()) {
      ++misses;
      if (misses_printed++ < 10) std::printf("  miss at cycle %d:%s\n", cycle, detail.c_str());
    }

    // Limiter groups apply at the edge that ends a cycle with apply high
    const bool apply = t.apply_o;
    model.step(in);
    bench.edge();
    if (apply) {
      in.settings = pending;
      if (!knobs.plant) {
        long_walk = short_walk = 0;
        cur_walk.fill(0);
      }
    }
  }

  // Report
  std::printf("  %llu cycles scored, %llu missed\n", (unsigned long long)scored, (unsigned long long)misses);
  std::printf("  %llu passes, %llu skipped ticks, %llu applies, %llu cap updates, %llu floor requests\n",
              (unsigned long long)model.passes(), (unsigned long long)model.skipped(), (unsigned long long)applies,
              (unsigned long long)updates, (unsigned long long)floors);
  std::printf("  integrator writes: %llu integrated, %llu tracked (%llu to the cap plus the raise step, %llu of them "
              "from the cap, %llu down to the cap with an error of 0 or less), %llu held; %llu sums clipped high, "
              "%llu low\n",
              (unsigned long long)model.integrated(), (unsigned long long)model.tracked(),
              (unsigned long long)model.tracked_target(), (unsigned long long)model.tracked_at_limit(),
              (unsigned long long)model.tracked_down(),
              (unsigned long long)model.held(), (unsigned long long)model.clipped_high(),
              (unsigned long long)model.clipped_low());
  if (knobs.release) {
    std::printf("  %llu rises after the release checked, %llu short of the raise step\n",
                (unsigned long long)rises_checked, (unsigned long long)rises_short);
    if (rises_short != 0) ++failures;
  }
  if (misses != 0) ++failures;
  auto least = [&](const char* what, uint64_t seen, uint64_t wanted) {
    if (seen < wanted) {
      std::printf("  FAIL %s: %llu seen, at least %llu wanted\n", what, (unsigned long long)seen,
                  (unsigned long long)wanted);
      ++failures;
    }
  };
  least("cap updates", updates, knobs.min_updates);
  least("floor requests", floors, knobs.min_floors);
  least("skipped ticks", model.skipped(), knobs.min_skipped);
  least("held integrators", model.held(), knobs.min_held);
  least("integrated writes", model.integrated(), knobs.release ? 0 : 1);
  least("tracked writes", model.tracked(), knobs.top_edge ? 0 : 1);
  least("sums clipped at the top", model.clipped_high(), knobs.top_edge ? 20 : 0);
  least("writes to the cap plus the raise step", model.tracked_target(), knobs.top_edge ? 0 : 1);
  least("writes from a cap at its rate limit", model.tracked_at_limit(), knobs.release ? 20 : 0);
  least("writes down to the cap with an error of 0 or less", model.tracked_down(), knobs.top_edge || knobs.release ? 0 : 1);
  least("rises checked after the release", rises_checked, knobs.release ? 20 : 0);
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
    const std::string name = test ? std::string(test) : "tb_dpc_limit_" + selected + "_" + std::to_string(seed);
    const std::string path = std::string(folder) + "/" + name + ".dat";
    context->coveragep()->write(path.c_str());
  }
#endif
  std::printf(failures == 0 ? "TEST PASSED\n" : "TEST FAILED\n");
  return failures == 0 ? 0 : 1;
}
