// Bench options
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace dpc::sim {

// One injected fault (--inject KIND[:domain=N][@T])
struct FaultSpec {
  enum class Kind { kSenseLost, kSenseStuckHigh, kSenseStuckLow, kTelemLost, kLogFull, kApbUnmapped };
  Kind kind = Kind::kSenseLost;
  int domain = 0;
  double time_s = 0.0;
  bool has_time = false;
  double duration_s = 0.0;
  std::string text;
};

// A value or an A:B pair
struct Range {
  double from = 0.0;
  double to = 0.0;
  bool is_step = false;
};

// A register field given on the command line (--set REG.FIELD=VALUE)
struct FieldSetting {
  std::string reg;
  std::string field;
  uint32_t value = 0;
};

struct Options {
  std::string command;
  std::vector<std::string> arguments;

  // Run control
  uint64_t seed = 1;
  int domains = 4;
  bool rand_init = false;
  uint64_t rand_init_seed = 0;
  uint64_t watchdog_cycles = 0;
  double until_s = 0.0;
  std::string vcd_path;

  // Processor load, amperes of demand per domain, and where the step lands
  Range load{};
  bool load_given = false;
  double step_at_s = 0.0;
  bool step_at_given = false;
  double ramp_s = 20e-9;
  int domain = 0;

  // Plant
  double vid = 0.85;
  double r_ll = 1.0e-3;
  double adc_noise_lsb = 0.7;
  int adc_latency = 2;
  int tel_period = 16;
  int tel_window = 16;
  double tel_gain = 1.0;
  double tel_offset_a = 0.0;

  // Command settings
  double ratio = 1.2;
  std::string scenario;
  std::vector<FaultSpec> faults;
  std::vector<FieldSetting> settings;
  int random_transfers = 3000;
};

Options parse_options(int argc, char** argv);
std::string usage_text();

// Times take ps, ns, us, ms or s; a bare number is in seconds
double parse_time(const std::string& text);

}  // namespace dpc::sim
