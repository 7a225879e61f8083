// mrt_dpc_sim entry point

#include <iostream>
#include <stdexcept>

#include "bench.h"
#include "commands.h"
#include "dut.h"
#include "options.h"

namespace {

// Edges a command may run before its watchdog stops it, unless --watchdog is given
uint64_t default_watchdog(const std::string& command) {
  if (command == "cap") return 6000000;
  if (command == "random") return 3000000;
  return 2000000;
}

}  // namespace

int main(int argc, char** argv) {
  dpc::sim::Options options;
  try {
    options = dpc::sim::parse_options(argc, argv);
  } catch (const std::exception& error) {
    std::cout << "mrt_dpc_sim: " << error.what() << "\n" << dpc::sim::usage_text() << "TEST FAILED" << std::endl;
    return 2;
  }
  if (options.watchdog_cycles == 0) options.watchdog_cycles = default_watchdog(options.command);

  try {
    if (options.command == "droop") return dpc::sim::run_droop(options);
    if (options.command == "cap") return dpc::sim::run_cap(options);
    if (options.command == "fault") return dpc::sim::run_fault(options);
    if (options.command == "regs") return dpc::sim::run_regs(options);
    if (options.command == "random") return dpc::sim::run_random(options);
    if (options.command == "selftest") return dpc::sim::run_selftest(options);
    if (options.command == "help") {
      std::cout << dpc::sim::usage_text();
      return 0;
    }
    std::cout << "mrt_dpc_sim: unknown command '" << options.command << "'\n" << dpc::sim::usage_text();
  } catch (const dpc::sim::DesignStopped& error) {
    std::cout << "FAIL design assertions: " << error.what() << "\n";
  } catch (const dpc::sim::WatchdogExpired& error) {
    std::cout << "FAIL cycle watchdog: " << error.what() << "\n";
  } catch (const std::exception& error) {
    std::cout << "mrt_dpc_sim: run stopped: " << error.what() << "\n";
  }
  std::cout << "TEST FAILED" << std::endl;
  return 1;
}
