// Build picked by the domain count

#include "dut.h"

#ifndef MRT_CHECKERS
#define MRT_CHECKERS 0
#endif
#ifndef VM_COVERAGE
#define VM_COVERAGE 0
#endif
#ifndef DPC_BUILD_D4
#define DPC_BUILD_D4 1
#endif
#ifndef DPC_BUILD_D1
#define DPC_BUILD_D1 1
#endif

namespace dpc::sim {

std::unique_ptr<Dut> make_dut(const DutConfig& config, std::string& reason) {
  reason.clear();
#if !VM_TRACE
  if (!config.vcd_path.empty()) {
    reason = "--vcd needs a build with tracing (TRACE=1)";
    return nullptr;
  }
#endif
#if DPC_BUILD_D4
  if (config.domains == 4) return make_dut_d4(config);
#endif
#if DPC_BUILD_D1
  if (config.domains == 1) return make_dut_d1(config);
#endif
  reason = "no build with " + std::to_string(config.domains) + " domains in this binary; its builds are " + dut_builds();
  return nullptr;
}

std::string dut_builds() {
  if (DPC_BUILD_D4 && DPC_BUILD_D1) return "4 and 1";
  return DPC_BUILD_D4 ? "4" : "1";
}

std::string dut_build_info() {
  return "mrt_dpc_top verilated for NumDomains " + dut_builds() + (MRT_CHECKERS ? ", checkers bound" : ", no checkers") +
         (VM_COVERAGE ? ", coverage" : "");
}

}  // namespace dpc::sim
