// Bench options

#include "options.h"

#include <cstdlib>
#include <sstream>
#include <stdexcept>

namespace dpc::sim {

namespace {

double parse_double(const std::string& text, const std::string& what) {
  char* end = nullptr;
  const double value = std::strtod(text.c_str(), &end);
  if (text.empty() || *end != '\0') throw std::runtime_error("bad number for " + what + ": '" + text + "'");
  return value;
}

uint64_t parse_unsigned(const std::string& text, const std::string& what) {
  char* end = nullptr;
  const unsigned long long value = std::strtoull(text.c_str(), &end, 0);
  if (text.empty() || *end != '\0' || text[0] == '-') {
    throw std::runtime_error("bad count for " + what + ": '" + text + "'");
  }
  return value;
}

Range parse_range(const std::string& text, const std::string& what) {
  Range range;
  const auto colon = text.find(':');
  if (colon == std::string::npos) {
    range.from = range.to = parse_double(text, what);
    return range;
  }
  range.from = parse_double(text.substr(0, colon), what);
  range.to = parse_double(text.substr(colon + 1), what);
  range.is_step = true;
  return range;
}

// KIND[:domain=N][,for=T][@T]
FaultSpec parse_fault(const std::string& text) {
  FaultSpec fault;
  fault.text = text;
  std::string body = text;
  const auto at = body.find('@');
  if (at != std::string::npos) {
    fault.time_s = parse_time(body.substr(at + 1));
    fault.has_time = true;
    body = body.substr(0, at);
  }
  const auto colon = body.find(':');
  const std::string kind = body.substr(0, colon);
  if (kind == "sense_lost") {
    fault.kind = FaultSpec::Kind::kSenseLost;
  } else if (kind == "sense_stuck_high") {
    fault.kind = FaultSpec::Kind::kSenseStuckHigh;
  } else if (kind == "sense_stuck_low") {
    fault.kind = FaultSpec::Kind::kSenseStuckLow;
  } else if (kind == "telem_lost") {
    fault.kind = FaultSpec::Kind::kTelemLost;
  } else if (kind == "log_full") {
    fault.kind = FaultSpec::Kind::kLogFull;
  } else if (kind == "apb_unmapped") {
    fault.kind = FaultSpec::Kind::kApbUnmapped;
  } else {
    throw std::runtime_error("unknown fault '" + kind + "'");
  }
  if (colon == std::string::npos) return fault;

  std::stringstream fields(body.substr(colon + 1));
  std::string field;
  while (std::getline(fields, field, ',')) {
    const auto equals = field.find('=');
    if (equals == std::string::npos) throw std::runtime_error("bad fault field '" + field + "' in " + text);
    const std::string name = field.substr(0, equals);
    const std::string value = field.substr(equals + 1);
    if (name == "domain") {
      fault.domain = static_cast<int>(parse_unsigned(value, "domain"));
    } else if (name == "for") {
      fault.duration_s = parse_time(value);
    } else {
      throw std::runtime_error("unknown fault field '" + name + "' in " + text);
    }
  }
  return fault;
}

// REG.FIELD=VALUE or REG=VALUE
FieldSetting parse_setting(const std::string& text) {
  const auto equals = text.find('=');
  if (equals == std::string::npos) throw std::runtime_error("--set needs REG.FIELD=VALUE, got '" + text + "'");
  FieldSetting setting;
  const std::string name = text.substr(0, equals);
  const auto dot = name.rfind('.');
  setting.reg = dot == std::string::npos ? name : name.substr(0, dot);
  setting.field = dot == std::string::npos ? "" : name.substr(dot + 1);
  setting.value = static_cast<uint32_t>(parse_unsigned(text.substr(equals + 1), name));
  return setting;
}

}  // namespace

double parse_time(const std::string& text) {
  static const struct {
    const char* suffix;
    double scale;
  } kUnits[] = {{"ps", 1e-12}, {"ns", 1e-9}, {"us", 1e-6}, {"ms", 1e-3}, {"s", 1.0}};
  for (const auto& unit : kUnits) {
    const std::string suffix = unit.suffix;
    if (text.size() > suffix.size() && text.compare(text.size() - suffix.size(), suffix.size(), suffix) == 0) {
      return parse_double(text.substr(0, text.size() - suffix.size()), "time") * unit.scale;
    }
  }
  return parse_double(text, "time");
}

Options parse_options(int argc, char** argv) {
  Options options;
  if (argc < 2) throw std::runtime_error("no command given");
  options.command = argv[1];

  for (int index = 2; index < argc; ++index) {
    const std::string word = argv[index];
    auto value = [&]() -> std::string {
      if (index + 1 >= argc) throw std::runtime_error(word + " needs a value");
      return argv[++index];
    };
    if (word == "--seed") {
      options.seed = parse_unsigned(value(), word);
    } else if (word == "--domains") {
      options.domains = static_cast<int>(parse_unsigned(value(), word));
      if (options.domains != 1 && options.domains != 4) throw std::runtime_error("--domains takes 1 or 4");
    } else if (word == "--rand-init") {
      options.rand_init = true;
      options.rand_init_seed = parse_unsigned(value(), word);
    } else if (word == "--watchdog") {
      options.watchdog_cycles = parse_unsigned(value(), word);
    } else if (word == "--until") {
      options.until_s = parse_time(value());
    } else if (word == "--vcd") {
      options.vcd_path = value();
    } else if (word == "--load") {
      options.load = parse_range(value(), word);
      options.load_given = true;
    } else if (word == "--at") {
      options.step_at_s = parse_time(value());
      options.step_at_given = true;
    } else if (word == "--ramp") {
      options.ramp_s = parse_time(value());
    } else if (word == "--domain") {
      options.domain = static_cast<int>(parse_unsigned(value(), word));
    } else if (word == "--vid") {
      options.vid = parse_double(value(), word);
    } else if (word == "--rll") {
      options.r_ll = parse_double(value(), word) * 1e-3;
    } else if (word == "--noise") {
      options.adc_noise_lsb = parse_double(value(), word);
    } else if (word == "--adc-latency") {
      options.adc_latency = static_cast<int>(parse_unsigned(value(), word));
    } else if (word == "--tel-period") {
      options.tel_period = static_cast<int>(parse_unsigned(value(), word));
    } else if (word == "--tel-window") {
      options.tel_window = static_cast<int>(parse_unsigned(value(), word));
    } else if (word == "--tel-gain") {
      options.tel_gain = parse_double(value(), word);
    } else if (word == "--tel-offset") {
      options.tel_offset_a = parse_double(value(), word);
    } else if (word == "--ratio") {
      options.ratio = parse_double(value(), word);
    } else if (word == "--case") {
      options.scenario = value();
    } else if (word == "--inject") {
      options.faults.push_back(parse_fault(value()));
    } else if (word == "--set") {
      options.settings.push_back(parse_setting(value()));
    } else if (word == "--transfers") {
      options.random_transfers = static_cast<int>(parse_unsigned(value(), word));
    } else if (!word.empty() && word[0] == '-') {
      throw std::runtime_error("unknown option " + word);
    } else {
      options.arguments.push_back(word);
    }
  }
  if (options.domain >= options.domains) throw std::runtime_error("--domain is past the domain count");
  for (const auto& fault : options.faults) {
    if (fault.domain >= options.domains) throw std::runtime_error("fault domain past the domain count: " + fault.text);
  }
  if (options.tel_period < 16) throw std::runtime_error("--tel-period must be at least 16 cycles");
  if (options.tel_window < 1) throw std::runtime_error("--tel-window must be at least 1 cycle");
  return options;
}

std::string usage_text() {
  return "usage: mrt_dpc_sim COMMAND [options]\n"
         "commands: droop, cap, fault, regs FILE.apb, random, selftest, help\n"
         "options: --seed N  --domains 1|4  --rand-init SEED  --watchdog CYCLES  --until T  --vcd FILE\n"
         "         --load A[:B]  --at T  --ramp T  --domain N  --vid V  --rll MOHM  --noise LSB\n"
         "         --adc-latency N  --tel-period N  --tel-window N  --tel-gain G  --tel-offset A\n"
         "         --ratio R  --case NAME  --inject SPEC  --set REG[.FIELD]=VALUE  --transfers N\n";
}

}  // namespace dpc::sim
