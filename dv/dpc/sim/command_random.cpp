// Random traffic, samples, telemetry and resets, scored by the model

#include <algorithm>
#include <array>
#include <iostream>
#include <string>
#include <vector>

#include "commands.h"
#include "random.h"
#include "scenario.h"

namespace dpc::sim {

using mrt::bench::Random;


namespace {

constexpr uint64_t kStimulusSalt = 0x72616E64ULL;
constexpr uint64_t kTrafficSalt = 0x74726166ULL;
constexpr int kResetOdds = 250;
constexpr uint32_t kBaseReference = 1700;

// Random fast samples, references and telemetry for every domain
class RandomPorts {
 public:
  RandomPorts(Bench& bench, uint64_t seed) : random_(seed) {
    for (auto& domain : domains_) domain.reference = kBaseReference;
    bench.set_input_hook([this](uint64_t, DutInputs& inputs) { drive(inputs); });
    domains_count_ = bench.domains();
  }

 private:
  struct Domain {
    uint32_t reference = kBaseReference;
    int dip_left = 0;
    uint32_t dip_depth = 0;
    int gap_left = 0;
    int rail_left = 0;
    uint32_t rail_code = 0;
    int tel_count = 0;
    int tel_period = 16;
    int tel_silence = 0;
    uint32_t tel_volt = 1600;
    uint32_t tel_cur = 400;
  };

  Random random_;
  std::array<Domain, kMaxDomains> domains_{};
  int domains_count_ = 4;

  int pick(int low, int high) { return low + static_cast<int>(random_.next() % static_cast<uint64_t>(high - low + 1)); }
  bool odds(int one_in) { return random_.next() % static_cast<uint64_t>(one_in) == 0; }

  void drive(DutInputs& inputs) {
    for (int index = 0; index < domains_count_; ++index) {
      Domain& domain = domains_[index];

      // Reference: a slow walk with an occasional step
      if (odds(64)) domain.reference = static_cast<uint32_t>(std::clamp<int>(static_cast<int>(domain.reference) + pick(-1, 1), 1200, 2200));
      if (odds(4000)) domain.reference = static_cast<uint32_t>(std::clamp<int>(static_cast<int>(domain.reference) + pick(-40, 40), 1200, 2200));
      inputs.vr_ref[index] = domain.reference;

      // Fast samples: noise, dips, gaps and rail codes
      if (domain.dip_left == 0 && odds(300)) {
        domain.dip_left = pick(1, 24);
        domain.dip_depth = static_cast<uint32_t>(pick(20, 220));
      }
      if (domain.gap_left == 0 && odds(3000)) domain.gap_left = pick(1, 700);
      if (domain.rail_left == 0 && odds(5000)) {
        domain.rail_left = pick(1, 120);
        domain.rail_code = odds(2) ? kVoltMax : 0u;
      }
      int code = static_cast<int>(domain.reference) - pick(0, 12);
      if (domain.dip_left > 0) {
        --domain.dip_left;
        code -= static_cast<int>(domain.dip_depth);
      }
      inputs.sns_volt[index] = static_cast<uint32_t>(std::clamp(code, 0, static_cast<int>(kVoltMax)));
      inputs.sns_valid[index] = !odds(20);
      if (domain.rail_left > 0) {
        --domain.rail_left;
        inputs.sns_volt[index] = domain.rail_code;
      }
      if (domain.gap_left > 0) {
        --domain.gap_left;
        inputs.sns_valid[index] = false;
      }

      // Telemetry at least 16 cycles apart, sometimes silent
      inputs.tel_valid[index] = false;
      if (domain.tel_silence == 0 && odds(6000)) domain.tel_silence = pick(100, 1200);
      if (domain.tel_silence > 0) {
        --domain.tel_silence;
        continue;
      }
      if (++domain.tel_count >= domain.tel_period) {
        domain.tel_count = 0;
        domain.tel_period = pick(16, 40);
        domain.tel_volt = static_cast<uint32_t>(std::clamp<int>(static_cast<int>(domain.tel_volt) + pick(-8, 8), 1200, 2200));
        domain.tel_cur = static_cast<uint32_t>(std::clamp<int>(static_cast<int>(domain.tel_cur) + pick(-60, 60), 0, 4095));
        inputs.tel_valid[index] = true;
      }
      inputs.tel_volt[index] = domain.tel_volt;
      inputs.tel_cur[index] = domain.tel_cur;
    }
  }
};

struct Activity {
  uint64_t level_changes = 0;
  uint64_t cap_updates = 0;
  uint64_t prochot_edges = 0;
  uint64_t irq_edges = 0;
  uint64_t boosts = 0;
};

}  // namespace

int run_random(const Options& options) {
  Report report(std::cout);
  Scenario scenario(options, report);
  if (!scenario.ready()) return report.finish();
  Bench& bench = scenario.bench();
  RandomPorts ports(bench, Random::mix(options.seed ^ kStimulusSalt));
  Random random(Random::mix(options.seed ^ kTrafficSalt));
  auto pick = [&](uint64_t count) { return static_cast<uint32_t>(random.next() % count); };

  Activity activity;
  DutOutputs last = bench.outputs();
  bench.add_monitor([&](const EdgeView& view) {
    for (int domain = 0; domain < bench.domains(); ++domain) {
      activity.level_changes += view.outputs->thr_level[domain] != last.thr_level[domain] ? 1 : 0;
      activity.cap_updates += view.outputs->cap_update[domain] ? 1 : 0;
      activity.boosts += view.outputs->vr_boost[domain] && !last.vr_boost[domain] ? 1 : 0;
    }
    activity.prochot_edges += !view.outputs->prochot_n && last.prochot_n ? 1 : 0;
    activity.irq_edges += view.outputs->irq && !last.irq ? 1 : 0;
    last = *view.outputs;
  });

  scenario.start();
  scenario.configure_defaults();
  scenario.set("LIM_CTL", 0, "PERIOD_M1", 0);
  scenario.set("LIM_LONG_LIMIT", 0, "POWER", 1200000);
  scenario.set("LIM_LONG_GAINS", 0, "KP", 400);
  scenario.set("LIM_LONG_GAINS", 0, "KI", 100);
  scenario.set("IRQ_ENABLE", 0, "LOG_PUSH", 1);
  scenario.set("IRQ_ENABLE", 0, "LOG_DROP", 1);
  scenario.set("TICK", 0, "DIV", 39);
  scenario.flush();
  scenario.commit_all();
  scenario.enable(true);

  // Registers that random writes may change; ID and the read-only words are read only
  const RegisterMap& map = RegisterMap::instance();
  std::vector<RegisterRef> targets;
  for (const auto& reg : map.registers()) {
    for (int index = 0; index < reg.count && (reg.count == 1 || index < bench.domains()); ++index) {
      RegisterRef ref;
      ref.info = &reg;
      ref.index = index;
      ref.address = reg.address(index);
      targets.push_back(ref);
    }
  }

  uint64_t resets = 0;
  uint64_t commits = 0;
  uint64_t forced = 0;
  for (int count = 0; count < options.random_transfers; ++count) {
    ApbTransfer request;
    const uint32_t choice = pick(100);
    const RegisterRef& target = targets[pick(targets.size())];
    request.address = target.address;
    if (choice < 40) {
      request.write = false;
    } else if (choice < 70) {
      request.write = true;
      request.data = static_cast<uint32_t>(random.next());
      if (target.info->name == "CTRL") request.data = (request.data & 0xF00u) | (pick(10) != 0 ? 1u : 0u);
      if (target.info->name == "TICK" && (request.data & 0xFFFFu) < 8) request.data |= 8u;
      if (pick(4) == 0) request.strobe = pick(16);
    } else if (choice < 78) {
      request.write = true;
      request.address = map.address("COMMIT");
      request.data = static_cast<uint32_t>(random.next()) & 0x010F0F0Fu;
      ++commits;
    } else if (choice < 83) {
      request.write = true;
      request.address = map.address("FORCE_COMMIT");
      request.data = static_cast<uint32_t>(random.next()) & 0x0F0Fu;
      ++forced;
    } else if (choice < 90) {
      request.write = true;
      request.address = map.address("LOG_POP");
      request.data = 1;
    } else if (choice < 95) {
      request.address = map.address("LOG_INFO");
    } else {
      request.write = pick(2) == 0;
      request.address = pick(0x1000);
      request.data = static_cast<uint32_t>(random.next());
    }

    // Reset in mid-transfer now and then, with an access in cycle 0 after it
    if (pick(kResetOdds) == 0) {
      bench.apb_start(request);
      bench.run_edges(pick(4));
      bench.assert_reset();
      bench.run_edges(1 + pick(20));
      ApbTransfer first;
      first.address = targets[pick(targets.size())].address;
      first.write = pick(2) == 0 && first.address != map.address("CTRL");
      first.data = static_cast<uint32_t>(random.next());
      bench.release_reset(&first, kFirstCycleDrives);
      bench.run_until([&]() { return !bench.first_access_pending() && bench.apb_idle(); }, kApbTimeoutEdges + 8);
      ++resets;
      scenario.configure_defaults();
      scenario.commit_all();
      scenario.enable(true);
      continue;
    }
    if (request.write) {
      bench.apb_write(request.address, request.data, request.strobe);
    } else {
      bench.apb_read(request.address);
    }
    bench.run_edges(pick(4) == 0 ? pick(200) : pick(6));
  }

  report.note(format("activity: %d transfers, %llu commits, %llu forced commits, %llu resets, %llu throttle changes, "
                     "%llu cap updates, %llu boost rises, %llu PROCHOT rises, %llu interrupt rises",
                     options.random_transfers, static_cast<unsigned long long>(commits),
                     static_cast<unsigned long long>(forced), static_cast<unsigned long long>(resets),
                     static_cast<unsigned long long>(activity.level_changes),
                     static_cast<unsigned long long>(activity.cap_updates), static_cast<unsigned long long>(activity.boosts),
                     static_cast<unsigned long long>(activity.prochot_edges),
                     static_cast<unsigned long long>(activity.irq_edges)));
  report.check("random stimulus reached the outputs", activity.level_changes > 0 && activity.prochot_edges > 0,
               format("%llu throttle changes, %llu PROCHOT rises", static_cast<unsigned long long>(activity.level_changes),
                      static_cast<unsigned long long>(activity.prochot_edges)));
  bench.report_port_rules();
  bench.report_model();
  return report.finish();
}

}  // namespace dpc::sim
