// On-time generator unit testbench

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <iostream>
#include <memory>
#include <string>

#include "Vmrt_ontime_tb.h"
#include "ontime_cases.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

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

#if VM_COVERAGE
  if (const char* folder = std::getenv("MRT_COVERAGE_DIR")) {
    const char* name = std::getenv("MRT_TEST_NAME");
    const std::string path = std::string(folder) + "/" + (name ? name : ("tb_ontime_" + item.name)) + ".dat";
    context->coveragep()->write(path.c_str());
  }
#endif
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
      std::printf("usage: tb_ontime [--case NAME|all] [--seed N] [+verilator+rand+reset+2]\n");
      std::printf("TEST FAILED\n");
      return 2;
    }
  }

  int failures = 0;
  int ran = 0;
  for (const auto& item : mrt::tb::cases()) {
    if (selected != "all" && selected != item.name) continue;
    failures += run_case(item, seed, argc, argv);
    ++ran;
  }
  if (ran == 0) {
    std::printf("no case named %s\n", selected.c_str());
    failures = 1;
  }
  std::printf(failures == 0 ? "TEST PASSED\n" : "TEST FAILED\n");
  return failures == 0 ? 0 : 1;
}
