// On-time generator unit testbench

#include <algorithm>
#include <cstdio>
#include <iostream>
#include <memory>
#include <string>

#include "Vmrt_ontime_tb.h"
#include "ontime_cases.h"
#include "unit_main.h"
#include "verilated.h"

namespace {

using mrt::tb::Case;

int run_case(const Case& item, uint64_t seed, int argc, char** argv) {
  std::printf("case %s, seed %llu\n", item.name.c_str(), (unsigned long long)seed);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randSeed(static_cast<int>(seed & 0x7FFFFFFF));
  mrt::tb::OntimeBench bench(context.get());
  mrt::tb::OntimeChecker checker(bench);
  mrt::tb::Driver driver(bench, checker, item.cycle_budget);

  bool watchdog = false;
  try {
    item.body(driver, seed);
  } catch (const mrt::tb::WatchdogExpired& error) {
    std::printf("FAIL watchdog: %s (budget %llu cycles)\n", error.what(), (unsigned long long)item.cycle_budget);
    watchdog = true;
  }

  checker.finish();

  // Every check, and the ones this case must exercise
  int failures = watchdog ? 1 : 0;
  auto& checks = checker.checks();
  for (mrt::Check* check : checks.all()) {
    const bool required = std::find(item.required.begin(), item.required.end(), check->name()) != item.required.end();
    if (check->scored() == 0 && check->misses() == 0 && !required) {
      std::printf("---- %s: not exercised by this case\n", check->name().c_str());
      continue;
    }
    check->print(std::cout);
    if (!check->passed()) ++failures;
  }
  std::printf("case %s: %llu cycles, %llu pulses scored, %d failing checks\n", item.name.c_str(),
              (unsigned long long)bench.edge(), (unsigned long long)checker.pulses_scored(), failures);

  mrt::tb::write_coverage(context.get(), "tb_ontime_" + item.name);
  return failures;
}

}  // namespace

int main(int argc, char** argv) {
  return mrt::tb::unit_main("tb_ontime", mrt::tb::cases(), run_case, argc, argv);
}
