// Unit testbench entry

#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace mrt::tb {

// Write the case's coverage data where the runner asks for it
inline void write_coverage(VerilatedContext* context, const std::string& default_name) {
#if VM_COVERAGE
  if (const char* folder = std::getenv("MRT_COVERAGE_DIR")) {
    const char* name = std::getenv("MRT_TEST_NAME");
    const std::string path = std::string(folder) + "/" + (name ? std::string(name) : default_name) + ".dat";
    context->coveragep()->write(path.c_str());
  }
#else
  (void)context;
  (void)default_name;
#endif
}

// Parse the options and run the selected cases of a unit testbench
template <typename CaseList, typename RunCase>
int unit_main(const char* bench_name, const CaseList& cases, RunCase run_case, int argc, char** argv) {
  std::string selected = "all";
  uint64_t seed = 1;
  for (int index = 1; index < argc; ++index) {
    if (std::strcmp(argv[index], "--case") == 0 && index + 1 < argc) {
      selected = argv[++index];
    } else if (std::strcmp(argv[index], "--seed") == 0 && index + 1 < argc) {
      seed = std::strtoull(argv[++index], nullptr, 0);
    } else if (argv[index][0] != '+') {
      std::printf("usage: %s [--case NAME|all] [--seed N] [+verilator+rand+reset+2]\n", bench_name);
      std::printf("TEST FAILED\n");
      return 2;
    }
  }

  int failures = 0;
  int ran = 0;
  for (const auto& item : cases) {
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

}  // namespace mrt::tb
