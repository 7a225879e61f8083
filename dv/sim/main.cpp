// mrt_sim entry point

#include <iostream>
#include <stdexcept>

#include "commands.h"
#include "dut.h"
#include "sim_options.h"

namespace {

constexpr double kStepDefaultFromA = 20.0;
constexpr double kStepDefaultToA = 140.0;
constexpr double kFaultDefaultLoadA = 60.0;

// Loads that each command assumes unless --load is given
void apply_command_defaults(mrt::sim::SimOptions& options) {
  if (options.load_given) return;
  if (options.command == "step" || options.command == "boost") {
    options.load.from = kStepDefaultFromA;
    options.load.to = kStepDefaultToA;
    options.load.is_step = true;
  } else if (options.command == "fault" || options.command == "recover") {
    options.load.from = options.load.to = kFaultDefaultLoadA;
  }
}

}  // namespace

int main(int argc, char** argv) {
  mrt::sim::SimOptions options;
  try {
    options = mrt::sim::parse_options(argc, argv);
  } catch (const std::exception& error) {
    std::cout << "mrt_sim: " << error.what() << "\n" << mrt::sim::usage_text() << "TEST FAILED" << std::endl;
    return 2;
  }
  apply_command_defaults(options);

  try {
    if (options.command == "startup") return mrt::sim::run_startup(options);
    if (options.command == "step") return mrt::sim::run_step(options);
    if (options.command == "drift") return mrt::sim::run_drift(options);
    if (options.command == "fault") return mrt::sim::run_fault(options);
    if (options.command == "regs") return mrt::sim::run_regs(options);
    if (options.command == "recover") return mrt::sim::run_recover(options);
    if (options.command == "selftest") return mrt::sim::run_selftest(options);
    if (options.command == "corner") return mrt::sim::run_corner(options);
    if (options.command == "boost") return mrt::sim::run_boost(options);
    if (options.command == "protect") return mrt::sim::run_protect(options);
    if (options.command == "calfault") return mrt::sim::run_calfault(options);
    if (options.command == "help") {
      std::cout << mrt::sim::usage_text();
      return 0;
    }
    std::cout << "mrt_sim: unknown command '" << options.command << "'\n" << mrt::sim::usage_text();
  } catch (const mrt::sim::DesignStopped& error) {
    std::cout << "FAIL design assertions: " << error.what() << "\n";
  } catch (const std::exception& error) {
    std::cout << "mrt_sim: run stopped: " << error.what() << "\n";
  }
  std::cout << "TEST FAILED" << std::endl;
  return 1;
}
