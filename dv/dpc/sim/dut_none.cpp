// Harness without RTL

#include "dut.h"

namespace dpc::sim {

std::unique_ptr<Dut> make_dut(const DutConfig&, std::string& reason) {
  reason = "this binary has no RTL linked (built with 'nortl')";
  return nullptr;
}

std::string dut_build_info() { return "no RTL"; }

std::unique_ptr<Dut> make_dut_d4(const DutConfig&) { return nullptr; }
std::unique_ptr<Dut> make_dut_d1(const DutConfig&) { return nullptr; }

}  // namespace dpc::sim
