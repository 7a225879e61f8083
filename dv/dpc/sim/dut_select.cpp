// Build picked by the domain count

#include "dut.h"

#ifndef MRT_CHECKERS
#define MRT_CHECKERS 0
#endif
#ifndef VM_COVERAGE
#define VM_COVERAGE 0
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
  if (config.domains == 4) return make_dut_d4(config);
  if (config.domains == 1) return make_dut_d1(config);
  reason = "no build with " + std::to_string(config.domains) + " domains; there are builds for 4 and 1";
  return nullptr;
}

std::string dut_build_info() {
  return std::string("mrt_dpc_top verilated for NumDomains 4 and 1") + (MRT_CHECKERS ? ", checkers bound" : ", no checkers") +
         (VM_COVERAGE ? ", coverage" : "");
}

}  // namespace dpc::sim
