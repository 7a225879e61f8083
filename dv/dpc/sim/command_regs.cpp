// Register script replay

#include <algorithm>
#include <array>
#include <bitset>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>
#include <vector>

#include "commands.h"
#include "scenario.h"
#include "stimulus.h"

namespace dpc::sim {

namespace {

constexpr uint64_t kPollDefaultEdges = 400000;
constexpr uint64_t kPollGapEdges = 8;
constexpr uint64_t kScriptResetEdges = 16;

struct ScriptLine {
  int number = 0;
  std::string text;
  std::string verb;
  std::vector<std::string> words;
};

bool parse_value(const std::string& text, int64_t& value) {
  if (text.empty()) return false;
  char* end = nullptr;
  value = std::strtoll(text.c_str(), &end, 0);
  return *end == '\0';
}

const char* const kVerbs[] = {"wr",    "wrerr", "rd",   "rderr", "poll",  "expect", "wait",   "reset", "setup",
                              "commit", "load", "vref", "sense", "tel",   "cover",  "never",  "mark",   "inject", "walk", "reset_during"};
const char* const kRegisterVerbs[] = {"wr", "wrerr", "rd", "rderr", "poll", "expect"};
const char* const kSignals[] = {"thr_level", "vr_boost", "cap_value", "cap_update", "prochot", "irq"};

bool is_one_of(const std::string& word, const char* const* list, size_t count) {
  for (size_t index = 0; index < count; ++index) {
    if (word == list[index]) return true;
  }
  return false;
}

// Expand "repeat NAME FROM TO" ... "end" blocks, with ${NAME} replaced by
// each value in turn; blocks do not nest
std::vector<std::pair<int, std::string>> expand(std::ifstream& file, std::vector<std::string>& errors) {
  std::vector<std::pair<int, std::string>> lines;
  std::vector<std::pair<int, std::string>> block;
  std::string name;
  int64_t from = 0;
  int64_t to = -1;
  bool inside = false;
  std::string text;
  int number = 0;
  while (std::getline(file, text)) {
    ++number;
    std::istringstream stream(text);
    std::string verb;
    stream >> verb;
    if (verb == "repeat") {
      std::string first;
      std::string last;
      stream >> name >> first >> last;
      if (inside || name.empty() || !parse_value(first, from) || !parse_value(last, to)) {
        errors.push_back(format("line %d: repeat needs NAME FROM TO and cannot nest", number));
      }
      inside = true;
      block.clear();
      continue;
    }
    if (verb == "end" && inside) {
      inside = false;
      for (int64_t value = from; value <= to; ++value) {
        for (const auto& line : block) {
          std::string body = line.second;
          const std::string key = "${" + name + "}";
          for (auto at = body.find(key); at != std::string::npos; at = body.find(key)) {
            body.replace(at, key.size(), std::to_string(value));
          }
          lines.emplace_back(line.first, body);
        }
      }
      continue;
    }
    (inside ? block : lines).emplace_back(number, text);
  }
  if (inside) errors.push_back("repeat without end");
  return lines;
}

std::vector<ScriptLine> load_script(const std::string& path, std::vector<std::string>& errors) {
  std::vector<ScriptLine> lines;
  std::ifstream file(path);
  if (!file) {
    errors.push_back("cannot open script " + path);
    return lines;
  }
  for (const auto& source : expand(file, errors)) {
    const int number = source.first;
    const std::string& text = source.second;
    const auto hash = text.find('#');
    std::istringstream stream(hash == std::string::npos ? text : text.substr(0, hash));
    ScriptLine line;
    line.number = number;
    line.text = text;
    if (!(stream >> line.verb)) continue;
    std::string word;
    while (stream >> word) line.words.push_back(word);
    if (!is_one_of(line.verb, kVerbs, sizeof kVerbs / sizeof kVerbs[0])) {
      errors.push_back(format("line %d: unknown command '%s'", number, line.verb.c_str()));
      continue;
    }
    if (is_one_of(line.verb, kRegisterVerbs, sizeof kRegisterVerbs / sizeof kRegisterVerbs[0])) {
      RegisterRef ref;
      if (line.words.empty() || !RegisterMap::instance().resolve(line.words[0], ref)) {
        errors.push_back(format("line %d: unknown register '%s'", number,
                                line.words.empty() ? "" : line.words[0].c_str()));
        continue;
      }
    }
    lines.push_back(line);
  }
  return lines;
}

// Every value that each output took since the last mark
class Seen {
 public:
  void mark() {
    for (auto& row : values_) {
      for (auto& set : row) set.reset();
    }
  }

  void record(const DutOutputs& outputs, int domains) {
    for (int domain = 0; domain < domains; ++domain) {
      values_[0][domain].set(outputs.thr_level[domain]);
      values_[1][domain].set(outputs.vr_boost[domain] ? 1 : 0);
      values_[2][domain].set(outputs.cap_value[domain] & 0xFFu);
      values_[3][domain].set(outputs.cap_update[domain] ? 1 : 0);
    }
    values_[4][0].set(outputs.prochot_n ? 0 : 1);
    values_[5][0].set(outputs.irq ? 1 : 0);
  }

  bool seen(int signal, int domain, uint32_t value) const { return value < 256 && values_[signal][domain].test(value); }

 private:
  std::array<std::array<std::bitset<256>, kMaxDomains>, 6> values_{};
};

class ScriptRunner {
 public:
  ScriptRunner(Scenario& scenario, Stimulus& stimulus)
      : scenario_(scenario), bench_(scenario.bench()), stimulus_(stimulus) {
    bench_.add_monitor([this](const EdgeView& view) { seen_.record(*view.outputs, bench_.domains()); });
  }

  void run(const ScriptLine& line) {
    std::ostream& out = scenario_.report().out();
    out << format("[%9.3f us] %s\n", bench_.now_s() * 1e6, line.text.c_str());
    line_ = &line;
    const std::string& verb = line.verb;
    if (first_after_reset_ && !is_one_of(verb, kRegisterVerbs, sizeof kRegisterVerbs / sizeof kRegisterVerbs[0])) {
      first_after_reset_ = false;
      bench_.release_reset();
    }
    if (verb == "wr" || verb == "wrerr") {
      write(line, verb == "wrerr");
    } else if (verb == "rd" || verb == "rderr") {
      read(line, verb == "rderr");
    } else if (verb == "poll") {
      poll(line);
    } else if (verb == "expect") {
      expect(line);
    } else if (verb == "wait") {
      need(line, 1);
      bench_.run_edges(parse_cycles(line.words[0]));
    } else if (verb == "reset") {
      reset(line);
    } else if (verb == "reset_during") {
      reset_during(line);
    } else if (verb == "walk") {
      walk();
    } else if (verb == "setup") {
      scenario_.configure_defaults();
      scenario_.commit_all();
      scenario_.enable(true);
    } else if (verb == "commit") {
      scenario_.commit_all();
    } else if (verb == "load") {
      need(line, 2);
      const double ramp = line.words.size() > 2 ? parse_time(line.words[2]) : bench_.options().ramp_s;
      bench_.plant(domain(line, 0)).set_demand(number(line, 1), ramp);
    } else if (verb == "vref") {
      need(line, 2);
      bench_.set_reference(domain(line, 0), static_cast<uint32_t>(number(line, 1)),
                           line.words.size() > 2 ? static_cast<uint64_t>(number(line, 2)) : 1);
    } else if (verb == "sense") {
      sense(line);
    } else if (verb == "tel") {
      tel(line);
    } else if (verb == "cover" || verb == "never") {
      cover(line, verb == "never");
    } else if (verb == "mark") {
      seen_.mark();
    } else if (verb == "inject") {
      need(line, 1);
      Options parsed = parse_options_for_inject(line.words[0]);
      for (auto& fault : parsed.faults) {
        fault.time_s += bench_.now_s();
        fault.has_time = true;
      }
      stimulus_.schedule(parsed.faults);
    }
    out.flush();
  }

  std::vector<std::string>& misses() { return misses_; }
  int checks() const { return checks_; }

 private:
  Scenario& scenario_;
  Bench& bench_;
  Stimulus& stimulus_;
  Seen seen_;
  std::vector<std::string> misses_;
  int checks_ = 0;
  bool first_after_reset_ = false;
  int first_drives_ = kFirstCycleDrives;
  const ScriptLine* line_ = nullptr;

  std::string where() const { return format("line %d (%s)", line_->number, line_->text.c_str()); }

  void miss(const std::string& text) {
    misses_.push_back(where() + ": " + text);
    scenario_.report().out() << "    miss: " << text << '\n';
  }

  void need(const ScriptLine& line, size_t count) {
    if (line.words.size() < count) throw std::runtime_error(where() + ": needs " + std::to_string(count) + " arguments");
  }

  int64_t number(const ScriptLine& line, size_t index) {
    int64_t value = 0;
    if (index >= line.words.size() || !parse_value(line.words[index], value)) {
      throw std::runtime_error(where() + ": bad number");
    }
    return value;
  }

  int domain(const ScriptLine& line, size_t index) {
    const int64_t value = number(line, index);
    if (value < 0 || value >= bench_.domains()) throw std::runtime_error(where() + ": domain past the build's count");
    return static_cast<int>(value);
  }

  static Options parse_options_for_inject(const std::string& spec) {
    const std::string command = "fault";
    const std::string flag = "--inject";
    std::vector<char*> arguments = {const_cast<char*>("mrt_dpc_sim"), const_cast<char*>(command.c_str()),
                                    const_cast<char*>(flag.c_str()), const_cast<char*>(spec.c_str())};
    return parse_options(static_cast<int>(arguments.size()), arguments.data());
  }

  // Run one transfer; the first after a script reset has its setup in cycle 0
  ApbTransfer transfer(bool write, uint32_t address, uint32_t data, uint32_t strobe) {
    if (!first_after_reset_) return write ? bench_.apb_write(address, data, strobe) : bench_.apb_read(address);
    first_after_reset_ = false;
    ApbTransfer request;
    request.write = write;
    request.address = address;
    request.data = data;
    request.strobe = strobe;
    bench_.release_reset(&request, first_drives_);
    first_drives_ = kFirstCycleDrives;
    bench_.run_until([&]() { return !bench_.first_access_pending() && bench_.apb_idle(); }, kApbTimeoutEdges + 8);
    scenario_.report().out() << format("    first access after reset: setup edge %llu, done at edge %llu\n",
                                       static_cast<unsigned long long>(bench_.apb_result().start_edge),
                                       static_cast<unsigned long long>(bench_.apb_result().end_edge));
    return bench_.apb_result();
  }

  void judge(const ApbTransfer& result, bool expect_error) {
    ++checks_;
    if (result.timed_out) {
      miss("transfer timed out");
    } else if (result.slverr != expect_error) {
      miss(expect_error ? "expected PSLVERR, the transfer completed without it" : "unexpected PSLVERR");
    }
  }

  void write(const ScriptLine& line, bool expect_error) {
    need(line, 2);
    RegisterRef ref;
    RegisterMap::instance().resolve(line.words[0], ref);
    uint32_t strobe = 0xF;
    int64_t value = 0;
    std::vector<std::pair<const FieldInfo*, uint32_t>> fields;
    for (size_t index = 1; index < line.words.size(); ++index) {
      const std::string& word = line.words[index];
      const auto equals = word.find('=');
      if (equals == std::string::npos) {
        if (!parse_value(word, value)) throw std::runtime_error(where() + ": bad value " + word);
        continue;
      }
      const std::string name = word.substr(0, equals);
      int64_t field_value = 0;
      if (!parse_value(word.substr(equals + 1), field_value)) throw std::runtime_error(where() + ": bad value " + word);
      if (name == "strobe") {
        strobe = static_cast<uint32_t>(field_value);
        continue;
      }
      const FieldInfo* field = ref.info != nullptr ? ref.info->field(name) : nullptr;
      if (field == nullptr) throw std::runtime_error(where() + ": no field " + name);
      fields.emplace_back(field, static_cast<uint32_t>(field_value));
    }
    uint32_t word = static_cast<uint32_t>(value);
    if (!fields.empty()) {
      const ApbTransfer before = transfer(false, ref.address, 0, 0);
      judge(before, false);
      word = before.read_data;
      for (const auto& change : fields) word = change.first->put(word, change.second);
    }
    judge(transfer(true, ref.address, word, strobe), expect_error);
  }

  void read(const ScriptLine& line, bool expect_error) {
    RegisterRef ref;
    RegisterMap::instance().resolve(line.words[0], ref);
    const ApbTransfer result = transfer(false, ref.address, 0, 0);
    judge(result, expect_error);
    scenario_.report().out() << format("    read %s\n", hex(result.read_data).c_str());
  }

  uint32_t field_of(const RegisterRef& ref, const std::string& name, uint32_t word) {
    if (ref.info == nullptr) throw std::runtime_error(where() + ": raw address has no fields");
    const FieldInfo* field = ref.info->field(name);
    if (field == nullptr) throw std::runtime_error(where() + ": no field " + name);
    return field->get(word);
  }

  void poll(const ScriptLine& line) {
    need(line, 3);
    RegisterRef ref;
    RegisterMap::instance().resolve(line.words[0], ref);
    const uint32_t wanted = static_cast<uint32_t>(number(line, 2));
    const uint64_t limit = line.words.size() > 3 ? parse_cycles(line.words[3]) : kPollDefaultEdges;
    const uint64_t end = bench_.edge() + limit;
    ++checks_;
    while (bench_.edge() < end) {
      const ApbTransfer result = transfer(false, ref.address, 0, 0);
      if (result.timed_out || result.slverr) {
        miss("poll read failed");
        return;
      }
      if (field_of(ref, line.words[1], result.read_data) == wanted) {
        scenario_.report().out() << format("    %s.%s = %u at %.3f us\n", line.words[0].c_str(), line.words[1].c_str(),
                                           wanted, bench_.now_s() * 1e6);
        return;
      }
      bench_.run_edges(kPollGapEdges);
    }
    miss(format("%s.%s never read %u", line.words[0].c_str(), line.words[1].c_str(), wanted));
  }

  // The read is scored against the model like every other; a value given
  // here is a number that the specification states
  void expect(const ScriptLine& line) {
    RegisterRef ref;
    RegisterMap::instance().resolve(line.words[0], ref);
    const ApbTransfer result = transfer(false, ref.address, 0, 0);
    judge(result, false);
    scenario_.report().out() << format("    read %s\n", hex(result.read_data).c_str());
    if (line.words.size() < 3) return;
    const uint32_t seen = field_of(ref, line.words[1], result.read_data);
    const uint32_t wanted = static_cast<uint32_t>(number(line, 2));
    ++checks_;
    if (seen != wanted) miss(format("%s.%s read %u, the specification gives %u", line.words[0].c_str(),
                                    line.words[1].c_str(), seen, wanted));
  }

  // reset [CYCLES [DRIVES]]: the next access has its setup DRIVES falling
  // edges after the release, 2 for cycle 0
  void reset(const ScriptLine& line) {
    const uint64_t edges = line.words.empty() ? kScriptResetEdges : parse_cycles(line.words[0]);
    first_drives_ = line.words.size() > 1 ? static_cast<int>(number(line, 1)) : kFirstCycleDrives;
    bench_.assert_reset();
    bench_.run_edges(edges);
    first_after_reset_ = true;
  }

  // sense D CODE|ref-N|ref+N|off|plant [CYCLES] [at=N]
  // reset_during REG VALUE EDGES [RESET]: rst_ni falls EDGES edges into a write
  void reset_during(const ScriptLine& line) {
    need(line, 3);
    RegisterRef ref;
    if (!RegisterMap::instance().resolve(line.words[0], ref)) throw std::runtime_error(where() + ": unknown register");
    ApbTransfer request;
    request.write = true;
    request.address = ref.address;
    request.data = static_cast<uint32_t>(number(line, 1));
    bench_.apb_start(request);
    bench_.run_edges(static_cast<uint64_t>(number(line, 2)));
    bench_.assert_reset();
    bench_.run_edges(line.words.size() > 3 ? parse_cycles(line.words[3]) : kScriptResetEdges);
    first_after_reset_ = true;
  }

  // Read every register of the build, then write patterns to every writable one
  // and read it back; the model scores every answer
  void walk() {
    const RegisterMap& map = RegisterMap::instance();
    static const uint32_t kPatterns[] = {0xFFFFFFFFu, 0x5A5A5A5Au, 0xA5A5A5A5u, 0x00000000u};
    static const uint32_t kStrobes[] = {0xFu, 0x5u, 0xAu, 0xFu};
    for (const auto& reg : map.registers()) {
      for (int index = 0; index < reg.count && (reg.count == 1 || index < bench_.domains()); ++index) {
        judge(transfer(false, reg.address(index), 0, 0), false);
      }
    }
    for (const auto& reg : map.registers()) {
      if (reg.read_only() || reg.name == "CTRL" || reg.name == "COMMIT" || reg.name == "FORCE_COMMIT") continue;
      for (int index = 0; index < reg.count && (reg.count == 1 || index < bench_.domains()); ++index) {
        for (size_t pattern = 0; pattern < sizeof kPatterns / sizeof kPatterns[0]; ++pattern) {
          judge(transfer(true, reg.address(index), kPatterns[pattern], kStrobes[pattern]), false);
          judge(transfer(false, reg.address(index), 0, 0), false);
        }
      }
    }
  }

  void sense(const ScriptLine& line) {
    need(line, 2);
    const int target = domain(line, 0);
    const std::string& what = line.words[1];
    uint64_t cycles = kForever;
    uint64_t delay = 0;
    bool planned = false;
    for (size_t index = 2; index < line.words.size(); ++index) {
      const std::string& word = line.words[index];
      if (word.rfind("at=", 0) == 0) {
        delay = parse_cycles(word.substr(3));
        planned = true;
      } else {
        cycles = parse_cycles(word);
      }
    }
    if (what == "plant") {
      stimulus_.sense_plant(target);
      return;
    }
    bool off = what == "off";
    uint32_t code = 0;
    if (!off) {
      int64_t value = 0;
      if (what.rfind("ref-", 0) == 0 || what.rfind("ref+", 0) == 0) {
        if (!parse_value(what.substr(4), value)) throw std::runtime_error(where() + ": bad offset " + what);
        const int64_t reference = bench_.plant(target).reference_code();
        value = what[3] == '-' ? reference - value : reference + value;
      } else if (!parse_value(what, value)) {
        throw std::runtime_error(where() + ": bad code " + what);
      }
      code = static_cast<uint32_t>(std::max<int64_t>(0, std::min<int64_t>(value, kVoltMax)));
    }
    if (planned) {
      stimulus_.schedule_sense(target, bench_.edge() + 1 + delay, off, code, cycles);
      return;
    }
    if (off) {
      stimulus_.sense_off(target, cycles);
    } else {
      stimulus_.sense_code(target, code, cycles);
    }
    if (cycles != kForever) bench_.run_edges(cycles);
  }

  void tel(const ScriptLine& line) {
    need(line, 2);
    const int target = domain(line, 0);
    if (line.words[1] == "plant") {
      stimulus_.tel_plant(target);
      return;
    }
    if (line.words[1] == "off") {
      const uint64_t cycles = line.words.size() > 2 ? parse_cycles(line.words[2]) : kForever;
      stimulus_.tel_off(target, cycles);
      if (cycles != kForever) bench_.run_edges(cycles);
      return;
    }
    need(line, 3);
    const uint64_t cycles = line.words.size() > 3 ? parse_cycles(line.words[3]) : kForever;
    stimulus_.tel_codes(target, static_cast<uint32_t>(number(line, 1)), static_cast<uint32_t>(number(line, 2)), cycles);
    if (cycles != kForever) bench_.run_edges(cycles);
  }

  // cover SIGNAL D VALUE: the stimulus since the last mark drove the output
  // there; never: it did not
  void cover(const ScriptLine& line, bool never) {
    need(line, 3);
    int signal = -1;
    for (int index = 0; index < 6; ++index) {
      if (line.words[0] == kSignals[index]) signal = index;
    }
    if (signal < 0) throw std::runtime_error(where() + ": unknown signal " + line.words[0]);
    const int target = domain(line, 1);
    const uint32_t value = static_cast<uint32_t>(number(line, 2));
    ++checks_;
    if (!never && !seen_.seen(signal, target, value)) {
      miss(format("%s of domain %d never took %u since the last mark", line.words[0].c_str(), target, value));
    } else if (never && seen_.seen(signal, target, value)) {
      miss(format("%s of domain %d took %u since the last mark", line.words[0].c_str(), target, value));
    }
  }
};

}  // namespace

int run_regs(const Options& options) {
  Report report(std::cout);
  if (options.arguments.empty()) {
    report.fail("script", "regs needs a script file");
    return report.finish();
  }
  std::vector<std::string> errors;
  const std::vector<ScriptLine> lines = load_script(options.arguments[0], errors);
  report.check("script parsed", errors.empty(), format("%zu lines from %s", lines.size(), options.arguments[0].c_str()),
               errors);
  if (!errors.empty()) return report.finish();

  Scenario scenario(options, report);
  if (!scenario.ready()) return report.finish();
  Stimulus stimulus(scenario.bench());
  stimulus.schedule(options.faults);
  scenario.start();
  scenario.apply_option_settings();

  ScriptRunner runner(scenario, stimulus);
  for (const auto& line : lines) runner.run(line);
  report.check("script", runner.misses().empty() && runner.checks() > 0,
               format("%d checks, %zu misses", runner.checks(), runner.misses().size()), runner.misses());
  return scenario.finish();
}

}  // namespace dpc::sim
