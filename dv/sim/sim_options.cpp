// Bench option parsing

#include "sim_options.h"

#include <cmath>
#include <cstdlib>
#include <sstream>
#include <stdexcept>

namespace mrt::sim {

namespace {

constexpr int kMaxPhases = 8;

double parse_number(const std::string& text, const std::string& what) {
  char* end = nullptr;
  const double value = std::strtod(text.c_str(), &end);
  if (text.empty() || end == text.c_str() || *end != '\0' || !std::isfinite(value)) {
    throw std::runtime_error("bad number for " + what + ": '" + text + "'");
  }
  return value;
}

uint64_t parse_unsigned(const std::string& text, const std::string& what) {
  char* end = nullptr;
  const unsigned long long value = std::strtoull(text.c_str(), &end, 0);
  if (text.empty() || *end != '\0') {
    throw std::runtime_error("bad integer for " + what + ": '" + text + "'");
  }
  return value;
}

Range parse_range(const std::string& text, const std::string& what) {
  Range range;
  const auto colon = text.find(':');
  if (colon == std::string::npos) {
    range.from = range.to = parse_number(text, what);
    return range;
  }
  range.from = parse_number(text.substr(0, colon), what);
  range.to = parse_number(text.substr(colon + 1), what);
  range.is_step = true;
  return range;
}

std::vector<double> parse_list(const std::string& text, const std::string& what) {
  std::vector<double> values;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) values.push_back(parse_number(item, what));
  if (values.empty() || values.size() > kMaxPhases) {
    throw std::runtime_error(what + " takes one to eight comma-separated values");
  }
  return values;
}

std::vector<std::string> split(const std::string& text, char separator) {
  std::vector<std::string> parts;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, separator)) parts.push_back(item);
  return parts;
}

FieldSetting parse_setting(const std::string& text) {
  const auto dot = text.find('.');
  const auto equals = text.find('=');
  if (dot == std::string::npos || equals == std::string::npos || equals < dot) {
    throw std::runtime_error("--set takes REG.FIELD=VALUE, not '" + text + "'");
  }
  FieldSetting setting;
  setting.reg = text.substr(0, dot);
  setting.field = text.substr(dot + 1, equals - dot - 1);
  setting.value = static_cast<uint32_t>(parse_unsigned(text.substr(equals + 1), "--set value"));
  return setting;
}

}  // namespace

TimedSetting parse_timed_setting(const std::string& text) {
  const auto colon = text.find(':');
  if (colon == std::string::npos) throw std::runtime_error("--write takes T:REG.FIELD=VALUE, not '" + text + "'");
  TimedSetting timed;
  timed.time_s = parse_time(text.substr(0, colon));
  timed.setting = parse_setting(text.substr(colon + 1));
  return timed;
}

double parse_time(const std::string& text) {
  struct Unit {
    const char* suffix;
    double scale;
  };
  static const Unit kUnits[] = {{"ps", 1e-12}, {"ns", 1e-9}, {"us", 1e-6}, {"ms", 1e-3}, {"s", 1.0}};
  for (const auto& unit : kUnits) {
    const std::string suffix = unit.suffix;
    if (text.size() > suffix.size() && text.compare(text.size() - suffix.size(), suffix.size(), suffix) == 0) {
      return parse_number(text.substr(0, text.size() - suffix.size()), "time '" + text + "'") * unit.scale;
    }
  }
  return parse_number(text, "time '" + text + "'");
}

FaultSpec parse_fault(const std::string& text) {
  FaultSpec fault;
  fault.text = text;

  // Split kind, target and time
  const auto colon = text.find(':');
  if (colon == std::string::npos) throw std::runtime_error("fault '" + text + "' has no target");
  const std::string kind = text.substr(0, colon);
  std::string rest = text.substr(colon + 1);
  const auto at = rest.find('@');
  std::string modifiers;
  if (at != std::string::npos) {
    std::string tail = rest.substr(at + 1);
    rest = rest.substr(0, at);
    const auto comma = tail.find(',');
    if (comma != std::string::npos) {
      modifiers = tail.substr(comma + 1);
      tail = tail.substr(0, comma);
    }
    fault.has_time = true;
    fault.time_s = parse_time(tail);
  }

  if (kind == "ring_stop") {
    fault.kind = FaultSpec::Kind::kRingStop;
  } else if (kind == "runaway") {
    fault.kind = FaultSpec::Kind::kRunaway;
  } else if (kind == "trim_nonmono") {
    fault.kind = FaultSpec::Kind::kTrimNonmono;
  } else if (kind == "meas_glitch") {
    fault.kind = FaultSpec::Kind::kMeasGlitch;
  } else {
    throw std::runtime_error("unknown fault kind '" + kind + "'");
  }

  // Target and modifiers
  std::vector<std::string> items = split(rest, ',');
  for (const auto& extra : split(modifiers, ',')) items.push_back(extra);
  bool has_target = false;
  for (const auto& item : items) {
    if (item.empty()) continue;
    if (item == "replica") {
      fault.line = 8;
      has_target = true;
    } else if (item.rfind("phase=", 0) == 0) {
      fault.line = static_cast<int>(parse_unsigned(item.substr(6), "phase"));
      if (fault.line >= kMaxPhases) throw std::runtime_error("fault phase out of range in '" + text + "'");
      has_target = true;
    } else if (item.rfind("line=", 0) == 0) {
      fault.line = static_cast<int>(parse_unsigned(item.substr(5), "line"));
      if (fault.line > kMaxPhases) throw std::runtime_error("fault line out of range in '" + text + "'");
      has_target = true;
    } else if (item == "high") {
      fault.stuck_high = true;
    } else if (item == "low") {
      fault.stuck_high = false;
    } else if (item.rfind("for=", 0) == 0) {
      fault.duration_s = parse_time(item.substr(4));
      if (fault.duration_s <= 0.0) throw std::runtime_error("fault duration must be positive in '" + text + "'");
    } else if (item == "persistent") {
      fault.persistent = true;
    } else if (item == "clear=ring") {
      fault.clear_at_ring = true;
    } else if (item.rfind("code=", 0) == 0) {
      fault.code = static_cast<int>(parse_unsigned(item.substr(5), "code"));
    } else {
      throw std::runtime_error("unknown fault modifier '" + item + "' in '" + text + "'");
    }
  }
  if (!has_target) throw std::runtime_error("fault '" + text + "' names no phase or replica");
  if ((fault.duration_s > 0.0 || fault.clear_at_ring) && fault.kind != FaultSpec::Kind::kRingStop) {
    throw std::runtime_error("only a ring stop takes for= or clear=ring, in '" + text + "'");
  }
  return fault;
}

LineDelayChange parse_line_delay(const std::string& text) {
  LineDelayChange delay;
  std::string rest = text;
  const auto at = rest.find('@');
  if (at != std::string::npos) {
    delay.has_time = true;
    delay.time_s = parse_time(rest.substr(at + 1));
    rest = rest.substr(0, at);
  }
  const auto equals = rest.find('=');
  if (equals == std::string::npos) throw std::runtime_error("--line-delay takes N=FACTOR[@T], not '" + text + "'");
  const std::string target = rest.substr(0, equals);
  delay.line = target == "replica" ? kMaxPhases : static_cast<int>(parse_unsigned(target, "line"));
  if (delay.line > kMaxPhases) throw std::runtime_error("--line-delay line out of range in '" + text + "'");
  delay.factor = parse_number(rest.substr(equals + 1), "--line-delay factor");
  if (delay.factor <= 0.0) throw std::runtime_error("--line-delay factor must be positive in '" + text + "'");
  return delay;
}

std::string usage_text() {
  return
      "usage: mrt_sim COMMAND [ARG] [options]\n"
      "commands: startup | step | boost | drift | fault | recover | protect CAUSE RESPONSE | regs SCRIPT | corner SCENARIO | calfault SCENARIO | selftest\n"
      "common options:\n"
      "  --phases N --vin V --vout V --fsw HZ --spread F --mismatch F --seed N\n"
      "  --load A[:B] --at T --slew A_PER_NS --temp C[:C] --ramp-at T --over T --until T\n"
      "  --phase-out N@T1:T2 (drift: PHASE_EN bit N cleared at T1, set again at T2)\n"
      "  --vcd FILE --rail-csv FILE --pulse-csv FILE --quiet --rand-init SEED --inject FAULT (repeatable)\n"
      "  --set REG.FIELD=VALUE (repeatable) --no-ins-offset --ins-offset-per-line +verilator+...\n"
      "  --write T:REG.FIELD=VALUE (repeatable) --boundary COUNT[:COUNT]\n"
      "  --line-delay N=FACTOR[@T] (repeatable, N 0 to 7 or replica) --need-retry-in-pulse\n"
      "  --event WHEN:REG.FIELD=VALUE[,...][,commit] or WHEN:LOAD=A (recover, repeatable)\n"
      "plant and samplers:\n"
      "  --inductance H --resistance OHM --rmis F --capacitance F --esr OHM\n"
      "  --adc-noise LSB --isns-gain G[,G..] --isns-offset A[,A..] --tc PER_C --temp-start T\n"
      "  --insertion PS --ins-min PS --ins-max PS\n"
      "  --ins-min PS --ins-max PS --load-knee F\n"
      "limits:\n"
      "  --share-limit PCT --latency --latency-limit CYCLES --no-regulation\n"
      "  --settle T --boost-only --boost-cut --sweep MV[,MV..] --cut-at MV[,MV..] --need-shed N (boost)\n"
      "  --persistent (protect)\n";
}

SimOptions parse_options(int argc, char** argv) {
  SimOptions options;
  int index = 1;
  if (index >= argc) throw std::runtime_error("no command given");
  options.command = argv[index++];

  auto need_value = [&](const std::string& flag) -> std::string {
    if (index >= argc) throw std::runtime_error(flag + " needs a value");
    return argv[index++];
  };

  while (index < argc) {
    const std::string flag = argv[index++];
    if (flag.rfind("+", 0) == 0) {
      options.plusargs.push_back(flag);
      continue;
    }
    if (flag.rfind("--", 0) != 0) {
      options.arguments.push_back(flag);
      continue;
    }

    if (flag == "--phases") {
      options.phases = static_cast<int>(parse_unsigned(need_value(flag), flag));
      if (options.phases < 1 || options.phases > kMaxPhases) throw std::runtime_error("--phases must be 1 to 8");
    } else if (flag == "--vin") {
      options.vin = parse_number(need_value(flag), flag);
    } else if (flag == "--vout") {
      options.vout = parse_number(need_value(flag), flag);
    } else if (flag == "--fsw") {
      options.fsw = parse_number(need_value(flag), flag);
    } else if (flag == "--spread") {
      options.spread = parse_number(need_value(flag), flag);
    } else if (flag == "--mismatch") {
      options.mismatch = parse_number(need_value(flag), flag);
    } else if (flag == "--tc") {
      options.tc = parse_number(need_value(flag), flag);
    } else if (flag == "--insertion") {
      options.insertion_ps = parse_number(need_value(flag), flag);
    } else if (flag == "--ins-min") {
      options.ins_min_ps = parse_number(need_value(flag), flag);
      options.insertion_drawn = true;
    } else if (flag == "--ins-max") {
      options.ins_max_ps = parse_number(need_value(flag), flag);
      options.insertion_drawn = true;
    } else if (flag == "--seed") {
      options.seed = parse_unsigned(need_value(flag), flag);
    } else if (flag == "--inductance") {
      options.inductance = parse_number(need_value(flag), flag);
    } else if (flag == "--resistance") {
      options.resistance = parse_number(need_value(flag), flag);
    } else if (flag == "--rmis") {
      options.rmis = parse_number(need_value(flag), flag);
    } else if (flag == "--capacitance") {
      options.capacitance = parse_number(need_value(flag), flag);
    } else if (flag == "--esr") {
      options.esr = parse_number(need_value(flag), flag);
    } else if (flag == "--load") {
      options.load = parse_range(need_value(flag), flag);
      options.load_given = true;
    } else if (flag == "--at") {
      options.step_at_s = parse_time(need_value(flag));
    } else if (flag == "--slew") {
      options.slew_a_per_s = parse_number(need_value(flag), flag) * 1e9;
    } else if (flag == "--load-knee") {
      options.load_knee = parse_number(need_value(flag), flag);
    } else if (flag == "--adc-noise") {
      options.adc_noise_lsb = parse_number(need_value(flag), flag);
    } else if (flag == "--isns-gain") {
      options.isns_gain = parse_list(need_value(flag), flag);
    } else if (flag == "--isns-offset") {
      options.isns_offset = parse_list(need_value(flag), flag);
    } else if (flag == "--temp") {
      options.temp = parse_range(need_value(flag), flag);
    } else if (flag == "--ramp-at") {
      options.ramp_at_s = parse_time(need_value(flag));
    } else if (flag == "--temp-start") {
      options.temp_start_s = parse_time(need_value(flag));
    } else if (flag == "--over") {
      options.over_s = parse_time(need_value(flag));
    } else if (flag == "--phase-out") {
      const std::string value = need_value(flag);
      const auto at = value.find('@');
      const auto colon = value.find(':', at == std::string::npos ? 0 : at);
      if (at == std::string::npos || colon == std::string::npos) {
        throw std::runtime_error("--phase-out takes N@FROM:TO, not '" + value + "'");
      }
      options.phase_out = static_cast<int>(parse_unsigned(value.substr(0, at), "phase"));
      if (options.phase_out >= kMaxPhases) throw std::runtime_error("--phase-out phase out of range");
      options.phase_out_from_s = parse_time(value.substr(at + 1, colon - at - 1));
      options.phase_out_to_s = parse_time(value.substr(colon + 1));
      if (options.phase_out_to_s <= options.phase_out_from_s) {
        throw std::runtime_error("--phase-out must end after it starts");
      }
    } else if (flag == "--until") {
      options.until_s = parse_time(need_value(flag));
      options.until_given = true;
    } else if (flag == "--vcd") {
      options.vcd_path = need_value(flag);
    } else if (flag == "--pulse-csv") {
      options.pulse_csv_path = need_value(flag);
    } else if (flag == "--rail-csv") {
      options.rail_csv_path = need_value(flag);
    } else if (flag == "--quiet") {
      options.quiet = true;
    } else if (flag == "--rand-init") {
      options.rand_init = true;
      options.rand_init_seed = parse_unsigned(need_value(flag), flag);
    } else if (flag == "--inject") {
      options.faults.push_back(parse_fault(need_value(flag)));
    } else if (flag == "--event") {
      options.events.push_back(need_value(flag));
    } else if (flag == "--set") {
      options.settings.push_back(parse_setting(need_value(flag)));
    } else if (flag == "--write") {
      options.timed_settings.push_back(parse_timed_setting(need_value(flag)));
    } else if (flag == "--boundary") {
      options.boundary = parse_range(need_value(flag), flag);
      options.boundary_given = true;
    } else if (flag == "--line-delay") {
      options.line_delays.push_back(parse_line_delay(need_value(flag)));
    } else if (flag == "--no-ins-offset") {
      options.ins_offset_auto = false;
    } else if (flag == "--ins-offset-per-line") {
      options.ins_offset_per_line = true;
    } else if (flag == "--no-regulation") {
      options.no_regulation = true;
    } else if (flag == "--need-retry-in-pulse") {
      options.need_retry_in_pulse = true;
    } else if (flag == "--latency") {
      options.check_latency = true;
    } else if (flag == "--latency-limit") {
      options.latency_limit = static_cast<int>(parse_unsigned(need_value(flag), flag));
    } else if (flag == "--settle") {
      options.settle_s = parse_time(need_value(flag));
      options.settle_given = true;
    } else if (flag == "--boost-only") {
      options.boost_only = true;
    } else if (flag == "--boost-cut") {
      options.boost_cut = true;
    } else if (flag == "--sweep" || flag == "--cut-at") {
      std::vector<double>& list = flag == "--sweep" ? options.sweep_on_mv : options.sweep_cut_mv;
      std::stringstream items(need_value(flag));
      std::string item;
      while (std::getline(items, item, ',')) list.push_back(parse_number(item, flag));
    } else if (flag == "--need-shed") {
      options.need_shed = static_cast<int>(parse_unsigned(need_value(flag), flag));
    } else if (flag == "--persistent") {
      options.persistent = true;
    } else if (flag == "--share-limit") {
      options.share_limit_pct = parse_number(need_value(flag), flag);
    } else if (flag == "--help") {
      options.command = "help";
    } else {
      throw std::runtime_error("unknown option " + flag);
    }
  }

  // Sanity of the operating point
  if (options.vin <= 0.0 || options.vout <= 0.0 || options.fsw <= 0.0) {
    throw std::runtime_error("--vin, --vout and --fsw must be positive");
  }
  if (options.spread < 0.0 || options.spread >= 1.0) throw std::runtime_error("--spread must be in [0, 1)");
  if (options.ins_min_ps > options.ins_max_ps) throw std::runtime_error("--ins-min exceeds --ins-max");
  if (options.insertion_ps < 0.0) throw std::runtime_error("--insertion must not be negative");
  if (options.ins_offset_per_line && !options.ins_offset_auto) {
    throw std::runtime_error("--ins-offset-per-line and --no-ins-offset exclude each other");
  }
  return options;
}

}  // namespace mrt::sim
