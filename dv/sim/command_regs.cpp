// Register script replay

#include <cmath>
#include <cstdlib>
#include <fstream>
#include <iostream>
#include <sstream>
#include <string>
#include <vector>

#include "commands.h"
#include "session.h"

namespace mrt::sim {

namespace {

constexpr uint64_t kPollDefaultPs = 1000000000;
constexpr uint64_t kPollGapEdges = 20;
constexpr uint64_t kDrainPollPs = 250000;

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

// A register by name, or "@ADDR" for a raw address with no fields
bool resolve(const std::string& token, RegisterInfo& reg) {
  if (!token.empty() && token[0] == '@') {
    int64_t address = 0;
    if (!parse_value(token.substr(1), address) || address < 0) return false;
    reg = RegisterInfo();
    reg.name = token;
    reg.address = static_cast<uint32_t>(address);
    return true;
  }
  const RegisterInfo* found = RegisterMap::instance().find(token);
  if (found == nullptr) return false;
  reg = *found;
  return true;
}

bool needs_register(const std::string& verb) {
  return verb != "wait" && verb != "drain" && verb != "reset" && verb != "straddle";
}

std::vector<ScriptLine> load_script(const std::string& path, std::vector<std::string>& errors) {
  std::vector<ScriptLine> lines;
  std::ifstream file(path);
  if (!file) {
    errors.push_back("cannot open script " + path);
    return lines;
  }
  static const char* const kVerbs[] = {"wr", "wrerr", "rd", "rderr", "poll", "expect", "wait", "drain", "reset", "straddle"};
  std::string text;
  int number = 0;
  while (std::getline(file, text)) {
    ++number;
    const auto hash = text.find('#');
    const std::string body = hash == std::string::npos ? text : text.substr(0, hash);
    std::istringstream stream(body);
    ScriptLine line;
    line.number = number;
    line.text = text;
    if (!(stream >> line.verb)) continue;
    std::string word;
    while (stream >> word) line.words.push_back(word);

    bool known = false;
    for (const char* verb : kVerbs) known = known || line.verb == verb;
    if (!known) {
      errors.push_back(format("line %d: unknown command '%s'", number, line.verb.c_str()));
      continue;
    }
    if (needs_register(line.verb) && line.words.empty()) {
      errors.push_back(format("line %d: no register named", number));
      continue;
    }
    RegisterInfo reg;
    if (needs_register(line.verb) && !resolve(line.words[0], reg)) {
      errors.push_back(format("line %d: unknown register '%s'", number, line.words[0].c_str()));
      continue;
    }
    lines.push_back(line);
  }
  return lines;
}

class ScriptRunner {
 public:
  explicit ScriptRunner(Session& session) : session_(session), map_(RegisterMap::instance()) {}

  void run(const ScriptLine& line) {
    std::ostream& out = session_.report().out();
    out << format("[%9.3f us] %s\n", ps_to_us(session_.bench().now_ps()), line.text.c_str());
    if (line.verb == "wait") {
      wait(line);
    } else if (line.verb == "drain") {
      drain(line);
    } else if (line.verb == "reset") {
      reset(line);
    } else if (line.verb == "wr" || line.verb == "wrerr") {
      write(line, line.verb == "wrerr");
    } else if (line.verb == "rd" || line.verb == "rderr") {
      read(line, line.verb == "rderr");
    } else if (line.verb == "poll") {
      poll(line);
    } else if (line.verb == "expect") {
      expect(line);
    } else if (line.verb == "straddle") {
      straddle(line);
    }
    out.flush();
  }

  std::vector<std::string>& misses() { return misses_; }
  int actions() const { return actions_; }
  bool rail_enabled() const { return rail_enabled_; }
  bool drained() const { return drained_; }

 private:
  Session& session_;
  const RegisterMap& map_;
  std::vector<std::string> misses_;
  int actions_ = 0;
  bool rail_enabled_ = false;
  bool drained_ = false;

  void miss(const ScriptLine& line, const std::string& text) {
    misses_.push_back(format("line %d: %s", line.number, text.c_str()));
    session_.report().out() << "    MISS " << text << '\n';
  }

  void wait(const ScriptLine& line) {
    if (line.words.size() != 1) return miss(line, "wait takes one time");
    const uint64_t span = static_cast<uint64_t>(parse_time(line.words[0]) * 1e12);
    session_.bench().run_until_ps(session_.bench().now_ps() + span);
    ++actions_;
  }

  // Run while the bench drains the cause log, as the fault command does
  void drain(const ScriptLine& line) {
    if (line.words.size() != 1) return miss(line, "drain takes one time");
    const uint64_t span = static_cast<uint64_t>(parse_time(line.words[0]) * 1e12);
    session_.set_check_empty_log(true);
    session_.run_until(session_.bench().now_ps() + span, kDrainPollPs);
    drained_ = true;
    ++actions_;
  }

  // Find, for one of the steps given, two drained entries in a row stamped in
  // the last microsecond before the step and at or after it
  void straddle(const ScriptLine& line) {
    if (line.words.empty()) return miss(line, "straddle takes one or more times");
    std::vector<int64_t> steps;
    for (const auto& word : line.words) {
      const double step_s = parse_time(word);
      const int64_t step_us = std::llround(step_s * 1e6);
      if (step_us < 1 || std::fabs(step_s * 1e6 - static_cast<double>(step_us)) > 1e-6) {
        return miss(line, "straddle takes whole numbers of microseconds");
      }
      steps.push_back(step_us);
    }
    ++actions_;
    const std::vector<LogEntry>& log = session_.log();
    int found = 0;
    std::string stamps;
    for (const int64_t step_us : steps) {
      bool across = false;
      for (size_t index = 0; index + 1 < log.size() && !across; ++index) {
        if (static_cast<int64_t>(log[index].time_us) != step_us - 1) continue;
        if (static_cast<int64_t>(log[index + 1].time_us) < step_us) continue;
        across = true;
        session_.report().out() << format("    step at %lld us: entries %zu and %zu read out stamped %u and %u us\n",
                                          static_cast<long long>(step_us), index, index + 1, log[index].time_us,
                                          log[index + 1].time_us);
      }
      if (!across) {
        std::string near;
        for (const auto& entry : log) {
          const int64_t stamp = entry.time_us;
          if (stamp >= step_us - 4 && stamp < step_us + 4) near += format(" %lld", static_cast<long long>(stamp));
        }
        session_.report().out() << format("    step at %lld us: no entry stamped %lld us followed by one at or after "
                                          "the step (stamps near it:%s)\n",
                                          static_cast<long long>(step_us), static_cast<long long>(step_us - 1),
                                          near.empty() ? " none" : near.c_str());
      }
      found += across ? 1 : 0;
    }
    if (found == 0) {
      miss(line, format("no step straddled by two entries in a row of the %zu read out", log.size()));
    }
  }

  // Core reset in mid-run; the next access falls in the first cycle after release
  void reset(const ScriptLine& line) {
    int64_t edges = static_cast<int64_t>(kResetEdges);
    if (line.words.size() > 1 || (line.words.size() == 1 && (!parse_value(line.words[0], edges) || edges < 1))) {
      return miss(line, "reset takes an optional cycle count");
    }
    session_.bench().reset(static_cast<uint64_t>(edges));
    ++actions_;
  }

  // A bare number writes the word, names build it from zero
  void write(const ScriptLine& line, bool expect_error) {
    RegisterInfo reg;
    resolve(line.words[0], reg);
    uint32_t word = 0;
    for (size_t index = 1; index < line.words.size(); ++index) {
      const std::string& item = line.words[index];
      int64_t value = 0;
      if (index == 1 && line.words.size() == 2 && parse_value(item, value)) {
        word = static_cast<uint32_t>(value);
        break;
      }
      const auto equals = item.find('=');
      const std::string name = item.substr(0, equals);
      const FieldInfo* field = map_.field(reg, name);
      if (field == nullptr) return miss(line, "no field " + name + " in " + reg.name);
      value = 1;
      if (equals != std::string::npos && !parse_value(item.substr(equals + 1), value)) {
        return miss(line, "bad value in " + item);
      }
      word = field->insert(word, static_cast<uint32_t>(value));
    }
    const ApbTransfer transfer = session_.bench().apb_write(reg.address, word);
    ++actions_;
    const FieldInfo* rail = map_.field(map_.at("CTRL"), "RAIL_EN");
    if (reg.name == "CTRL" && rail->extract(word) != 0) rail_enabled_ = true;
    if (transfer.timed_out) return miss(line, "write timed out");
    if (transfer.slverr != expect_error) {
      return miss(line, expect_error ? "write completed without PSLVERR" : "write returned PSLVERR");
    }
    session_.report().out() << format("    wrote 0x%08x, %llu cycles\n", word,
                                      static_cast<unsigned long long>(transfer.end_edge - transfer.start_edge + 1));
  }

  bool fetch(const ScriptLine& line, const RegisterInfo& reg, uint32_t& word, bool expect_error = false) {
    const ApbTransfer transfer = session_.bench().apb_read(reg.address);
    word = transfer.read_data;
    if (transfer.timed_out) {
      miss(line, "read timed out");
      return false;
    }
    if (transfer.slverr != expect_error) {
      miss(line, expect_error ? "read completed without PSLVERR" : "read returned PSLVERR");
      return false;
    }
    return true;
  }

  void read(const ScriptLine& line, bool expect_error) {
    RegisterInfo reg;
    resolve(line.words[0], reg);
    uint32_t word = 0;
    ++actions_;
    if (!fetch(line, reg, word, expect_error)) return;
    session_.report().out() << format("    %s = 0x%08x  %s\n", reg.name.c_str(), word, map_.describe(reg, word).c_str());
  }

  // poll REG FIELD [VALUE] [TIMEOUT]: until the field is nonzero or equal
  void poll(const ScriptLine& line) {
    RegisterInfo reg;
    resolve(line.words[0], reg);
    if (line.words.size() < 2) return miss(line, "poll needs a field");
    const FieldInfo* field = map_.field(reg, line.words[1]);
    if (field == nullptr) return miss(line, "no field " + line.words[1] + " in " + reg.name);
    bool has_value = false;
    int64_t value = 0;
    uint64_t timeout = kPollDefaultPs;
    for (size_t index = 2; index < line.words.size(); ++index) {
      int64_t number = 0;
      if (!has_value && parse_value(line.words[index], number)) {
        has_value = true;
        value = number;
      } else {
        timeout = static_cast<uint64_t>(parse_time(line.words[index]) * 1e12);
      }
    }
    ++actions_;
    const uint64_t start = session_.bench().now_ps();
    uint32_t word = 0;
    for (;;) {
      if (!fetch(line, reg, word)) return;
      const int64_t seen = field->is_signed ? field->extract_signed(word) : field->extract(word);
      if (has_value ? seen == value : seen != 0) {
        session_.report().out() << format("    %s.%s = %lld after %.3f us\n", reg.name.c_str(), field->name.c_str(),
                                          static_cast<long long>(seen), ps_to_us(session_.bench().now_ps() - start));
        return;
      }
      if (session_.bench().now_ps() - start > timeout) {
        return miss(line, format("%s.%s still %lld after %.1f us", reg.name.c_str(), field->name.c_str(),
                                 static_cast<long long>(seen), ps_to_us(timeout)));
      }
      session_.bench().run_edges(kPollGapEdges);
    }
  }

  // expect REG FIELD VALUE, or expect REG VALUE for the whole word
  void expect(const ScriptLine& line) {
    RegisterInfo reg;
    resolve(line.words[0], reg);
    const FieldInfo* field = nullptr;
    int64_t value = 0;
    if (line.words.size() == 2) {
      if (!parse_value(line.words[1], value)) return miss(line, "bad value " + line.words[1]);
    } else if (line.words.size() == 3) {
      field = map_.field(reg, line.words[1]);
      if (field == nullptr) return miss(line, "no field " + line.words[1] + " in " + reg.name);
      if (!parse_value(line.words[2], value)) return miss(line, "bad value " + line.words[2]);
    } else {
      return miss(line, "expect takes REG [FIELD] VALUE");
    }
    ++actions_;
    uint32_t word = 0;
    if (!fetch(line, reg, word)) return;
    const int64_t seen = field == nullptr ? word : (field->is_signed ? field->extract_signed(word) : field->extract(word));
    const int64_t wanted = field == nullptr ? static_cast<int64_t>(static_cast<uint32_t>(value)) : value;
    if (seen != wanted) {
      return miss(line, format("%s%s%s is %lld (0x%llx), expected %lld (0x%llx)", reg.name.c_str(), field ? "." : "",
                               field ? field->name.c_str() : "", static_cast<long long>(seen),
                               static_cast<unsigned long long>(seen), static_cast<long long>(wanted),
                               static_cast<unsigned long long>(wanted)));
    }
    session_.report().out() << "    ok\n";
  }
};

}  // namespace

int run_regs(const SimOptions& options) {
  Report report(std::cout);
  if (options.arguments.empty()) {
    report.fail("script", "no script file given");
    return report.finish();
  }
  const std::string path = options.arguments[0];
  if (!options.timed_settings.empty()) {
    report.fail("timed writes", "a register script takes no --write; use wr and wait in the script");
    return report.finish();
  }
  std::vector<std::string> errors;
  const std::vector<ScriptLine> lines = load_script(path, errors);
  if (!errors.empty()) {
    report.check("script syntax", false, format("%zu unparsed lines in %s", errors.size(), path.c_str()), errors);
    return report.finish();
  }
  if (lines.empty()) {
    report.fail("script", path + " has no commands");
    return report.finish();
  }

  // Reset and configure, leaving the rail to the script
  Session session(options, report);
  report.out() << "mrt_sim regs " << path << ", design: " << dut_build_info() << "\n";
  if (!session.ready()) {
    report.fail("design", session.not_ready_reason());
    return report.finish();
  }
  report.out() << "reset for " << kResetEdges << " cycles\n";
  session.bench().reset(kResetEdges);
  session.configure(session.settings(false));

  ScriptRunner runner(session);
  for (const auto& line : lines) runner.run(line);
  if (options.until_given) session.bench().run_until_ps(static_cast<uint64_t>(options.until_s * 1e12));

  report.check("script", runner.misses().empty(),
               format("%d actions from %zu lines, %zu misses", runner.actions(), lines.size(), runner.misses().size()),
               runner.misses());

  // Check every drained entry against the cause-log rules
  if (runner.drained()) {
    session.print_log();
    std::vector<std::string> log_misses = session.cause_log_misses();
    if (session.log().empty()) log_misses.push_back("drain ran, but no entry was logged");
    report.check("cause log", log_misses.empty(),
                 format("%zu entries, %llu reads of the empty log", session.log().size(),
                        static_cast<unsigned long long>(session.empty_log_reads())),
                 log_misses);
  }
  session.common_checks(session.bench().rail().pgood_rise_ps(), runner.rail_enabled());
  return report.finish();
}

}  // namespace mrt::sim
