// Calibration engine unit testbench

#include <cstdio>
#include <iostream>
#include <memory>
#include <string>

#include "Vmrt_cal_tb.h"
#include "cal_cases.h"
#include "unit_main.h"
#include "verilated.h"

namespace {

using mrt::tb::Case;

int run_case(const Case& item, uint64_t seed, int argc, char** argv) {
  std::printf("case %s, seed %llu\n", item.name.c_str(), (unsigned long long)seed);
  std::fflush(stdout);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randSeed(static_cast<int>(seed & 0x7FFFFFFF));

  // An assertion is counted and reported here rather than ending the run
  context->fatalOnError(false);

  mrt::sim::DelayLineParams params;
  params.spread = item.spread;
  params.tc = item.tc;
  mrt::tb::CalBench bench(context.get(), seed, params);
  mrt::tb::Model model(bench);
  bench.set_model(&model);
  mrt::Check expect("case expectations");
  mrt::tb::Context ctx{bench, model, expect, seed};

  item.body(ctx);
  if (bench.cycle() > item.cycle_budget) {
    expect.miss("watchdog: ran " + std::to_string(bench.cycle()) + " cycles, budget " +
                std::to_string(item.cycle_budget));
  }
  model.finish(bench);

  // Every check that was exercised, and the case's own
  int failures = 0;
  for (mrt::Check* check : model.checks()) {
    if (check->scored() == 0 && check->misses() == 0) {
      std::printf("---- %s: not exercised by this case\n", check->name().c_str());
      continue;
    }
    check->print(std::cout);
    if (!check->passed()) ++failures;
  }
  expect.print(std::cout);
  if (!expect.passed()) ++failures;
  if (context->gotError()) {
    std::printf("FAIL bound checker: an assertion failed (see the %%Error lines above)\n");
    ++failures;
  }
  std::printf("results (cycle line cause code):");
  int column = 0;
  for (const auto& result : model.results()) {
    if (column++ % 6 == 0) std::printf("\n   ");
    std::printf(" %llu:%d:%d:%d%s", (unsigned long long)result.cycle, result.line, result.cause, result.code,
                result.aborted ? "a" : (result.tracking ? "t" : ""));
  }
  std::printf("\n");
  std::printf("case %s: %llu cycles, %zu results, %zu replica steps, %d failing checks\n", item.name.c_str(),
              (unsigned long long)bench.cycle(), model.results().size(), model.steps().size(), failures);

  mrt::tb::write_coverage(context.get(), "tb_cal_" + item.name);
  return failures;
}

}  // namespace

int main(int argc, char** argv) {
  return mrt::tb::unit_main("tb_cal", mrt::tb::cases(), run_case, argc, argv);
}
