// Stand-in when no RTL is linked

#include "dut.h"

namespace mrt::sim {

std::unique_ptr<Dut> make_dut(const DutConfig&, std::string& reason) {
  reason = "this binary has no RTL linked (the nortl build)";
  return nullptr;
}

std::string dut_build_info() { return "no RTL"; }
bool dut_tracking_enabled() { return false; }
bool dut_shedding_enabled() { return false; }

}  // namespace mrt::sim
