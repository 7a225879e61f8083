// Bring-up and register access shared by the commands

#include "scenario.h"

#include <cctype>
#include <cstdlib>
#include <iostream>

namespace dpc::sim {

namespace {

constexpr uint64_t kApplyPollEdges = 4;

}  // namespace

std::string hex(uint64_t value) { return format("0x%llx", static_cast<unsigned long long>(value)); }

uint32_t rll_code(double ohms) { return static_cast<uint32_t>(ohms * 1e3 * 256.0 + 0.5); }

uint64_t parse_cycles(const std::string& text) {
  if (!text.empty() && std::isdigit(static_cast<unsigned char>(text.back()))) {
    char* end = nullptr;
    const unsigned long long value = std::strtoull(text.c_str(), &end, 0);
    if (*end != '\0') throw std::runtime_error("bad cycle count '" + text + "'");
    return value;
  }
  if (!text.empty() && text.back() == 'c') {
    char* end = nullptr;
    const unsigned long long value = std::strtoull(text.c_str(), &end, 0);
    if (text.size() < 2 || *end != 'c') throw std::runtime_error("bad cycle count '" + text + "'");
    return value;
  }
  return Bench::edges_of(parse_time(text));
}

Scenario::Scenario(const Options& options, Report& report) : options_(options), report_(report) {
  report_.note("build: " + dut_build_info());
  DutConfig config;
  config.domains = options.domains;
  config.rand_init = options.rand_init;
  config.rand_init_seed = options.rand_init_seed;
  config.vcd_path = options.vcd_path;
  std::string reason;
  std::unique_ptr<Dut> dut = make_dut(config, reason);
  if (!dut) {
    report_.fail("design", reason);
    return;
  }
  std::string model_reason;
  std::unique_ptr<ReferenceModel> model = make_reference_model(options.domains, model_reason);
  if (!model) report_.note("reference model: " + model_reason);
  bench_.reset(new Bench(options, std::move(dut), std::move(model), report_));
  report_.note(format("domains %d, seed %llu%s", options.domains, static_cast<unsigned long long>(options.seed),
                      options.rand_init ? format(", random initial state %llu",
                                                 static_cast<unsigned long long>(options.rand_init_seed)).c_str()
                                        : ""));
}

void Scenario::start() {
  Bench& bench = *bench_;
  bench.run_edges(kResetEdges);
  ApbTransfer first;
  first.address = RegisterMap::instance().address("ID");
  bench.release_reset(&first, kFirstCycleDrives);
  bench.run_until([&]() { return !bench.first_access_pending() && bench.apb_idle(); }, kApbTimeoutEdges + 8);
  const ApbTransfer& result = bench.apb_result();
  const bool done = result.done && !result.timed_out && !result.slverr;
  const uint32_t expected = RegisterMap::instance().find("ID")->reset_value();
  report_.check("first access after reset", done && result.read_data == expected,
                format("ID read with its setup in cycle 0 returned %s at edge %llu (setup edge %llu), %s",
                       hex(result.read_data).c_str(), static_cast<unsigned long long>(result.end_edge),
                       static_cast<unsigned long long>(result.start_edge),
                       done ? "completed" : (result.timed_out ? "timed out" : "refused")));
}

void Scenario::note_access(const ApbTransfer& transfer, const std::string& what) {
  ++accesses_;
  if (transfer.timed_out) {
    access_misses_.push_back(what + " timed out at edge " + std::to_string(bench_->edge()));
  } else if (transfer.slverr) {
    access_misses_.push_back(what + " answered PSLVERR at edge " + std::to_string(transfer.end_edge));
  }
}

ApbTransfer Scenario::raw_read(uint32_t address) { return bench_->apb_read(address); }

ApbTransfer Scenario::raw_write(uint32_t address, uint32_t data, uint32_t strobe) {
  return bench_->apb_write(address, data, strobe);
}

uint32_t Scenario::read(const std::string& name, int index) {
  const ApbTransfer transfer = bench_->apb_read(RegisterMap::instance().address(name, index));
  note_access(transfer, "read of " + name + "[" + std::to_string(index) + "]");
  return transfer.read_data;
}

void Scenario::write(const std::string& name, int index, uint32_t value) {
  const ApbTransfer transfer = bench_->apb_write(RegisterMap::instance().address(name, index), value);
  note_access(transfer, "write of " + name + "[" + std::to_string(index) + "]");
}

uint32_t Scenario::read_field(const std::string& name, int index, const std::string& field) {
  const RegisterInfo* reg = RegisterMap::instance().find(name);
  const FieldInfo* info = reg != nullptr ? reg->field(field) : nullptr;
  if (info == nullptr) throw std::runtime_error("no field " + name + "." + field);
  return info->get(read(name, index));
}

void Scenario::set(const std::string& name, int index, const std::string& field, uint32_t value) {
  const RegisterInfo* reg = RegisterMap::instance().find(name);
  const FieldInfo* info = reg != nullptr ? reg->field(field) : nullptr;
  if (info == nullptr) throw std::runtime_error("no field " + name + "." + field);
  staged_[reg->address(index)].emplace_back(info, value);
}

void Scenario::set_word(const std::string& name, int index, uint32_t value) {
  const uint32_t address = RegisterMap::instance().address(name, index);
  staged_whole_[address] = true;
  staged_words_[address] = value;
  staged_[address];
}

void Scenario::flush() {
  for (const auto& entry : staged_) {
    const uint32_t address = entry.first;
    uint32_t word = 0;
    if (staged_whole_.count(address)) {
      word = staged_words_[address];
    } else {
      const ApbTransfer before = bench_->apb_read(address);
      note_access(before, "read of " + hex(address));
      word = before.read_data;
    }
    for (const auto& change : entry.second) word = change.first->put(word, change.second);
    const ApbTransfer transfer = bench_->apb_write(address, word);
    note_access(transfer, "write of " + hex(address));
  }
  staged_.clear();
  staged_whole_.clear();
  staged_words_.clear();
}

void Scenario::apply_option_settings() {
  for (const auto& setting : options_.settings) {
    RegisterRef ref;
    if (!RegisterMap::instance().resolve(setting.reg, ref) || ref.info == nullptr) {
      throw std::runtime_error("--set names no register: " + setting.reg);
    }
    if (setting.field.empty()) {
      set_word(ref.info->name, ref.index, setting.value);
    } else {
      set(ref.info->name, ref.index, setting.field, setting.value);
    }
  }
  flush();
}

void Scenario::configure_defaults() {
  const uint32_t thresholds[3] = {40, 80, 120};
  for (int domain = 0; domain < domains(); ++domain) {
    for (int level = 0; level < 3; ++level) {
      const std::string name = "DET_LEVEL" + std::to_string(level + 1);
      set(name, domain, "THRESHOLD", thresholds[level]);
      set(name, domain, "FILTER_M1", 0);
      set(name, domain, "HYSTERESIS", 10);
    }
    set("DET_SLOPE", domain, "EN", 0);
    set("DET_BLANK", domain, "STEP", 20);
    set("DET_BLANK", domain, "TIME", 400);
    set("DET_TIMING", domain, "MERGE_TIME", 400);
    set("DET_TIMING", domain, "SENSE_TIMEOUT", 400);
    set("DET_REF", domain, "SEL_REG", 0);
    set("DET_LOAD_LINE", domain, "OFFSET", 0);
    set("DET_LOAD_LINE", domain, "RLL", rll_code(options_.r_ll));
    set("DET_STALE", domain, "CURRENT", 480);
    set("DET_STALE", domain, "STUCK_COUNT", 64);
    set("THR_TIMING", domain, "HOLD", 400);
    set("THR_TIMING", domain, "RELEASE", 200);
    set("PWR_CTRL", domain, "TELEM_TIMEOUT", 400);
    set("PWR_CTRL", domain, "CUR_AVG_K", 6);
    set("LIM_CAPS", domain, "SW_MAX", 255);
    set("LIM_CAPS", domain, "FAILSAFE", 128);
    set("LIM_CAPS", domain, "FLOOR", 16);
  }
  set("TICK", 0, "DIV", 399);
  set("PKG_AVG_K", 0, "LONG_K", 6);
  set("PKG_AVG_K", 0, "SHORT_K", 3);
  flush();
}

void Scenario::commit_all() {
  const uint32_t mask = domain_mask();
  write("COMMIT", 0, mask | (mask << 8) | (mask << 16) | (1u << 24));
}

void Scenario::enable(bool on) { write("CTRL", 0, (domain_mask() << 8) | (on ? 1u : 0u)); }

bool Scenario::wait_applied(uint64_t limit_edges) {
  const uint64_t end = bench_->edge() + limit_edges;
  while (bench_->edge() < end) {
    if (read("PENDING", 0) == 0) return true;
    bench_->run_edges(kApplyPollEdges);
  }
  return read("PENDING", 0) == 0;
}

int Scenario::LogEntry::deficit() const {
  const int raw = static_cast<int>((info >> 16) & 0x3FFFu);
  return raw >= 0x2000 ? raw - 0x4000 : raw;
}

std::vector<Scenario::LogEntry> Scenario::drain_log(int limit) {
  std::vector<LogEntry> entries;
  for (int count = 0; count < limit; ++count) {
    LogEntry entry;
    entry.info = read("LOG_INFO", 0);
    if ((entry.info >> 31) == 0) break;
    entry.time_stamp = read("LOG_TIME", 0);
    entry.duration = read("LOG_DURATION", 0);
    write("LOG_POP", 0, 1);
    entries.push_back(entry);
  }
  return entries;
}

uint64_t Scenario::read_energy() {
  const uint64_t low = read("ENERGY_LO", 0);
  const uint64_t high = read("ENERGY_HI", 0);
  return (high << 32) | low;
}

int Scenario::finish() {
  finish_checks();
  return report_.finish();
}

void Scenario::finish_checks(const std::string& tag) {
  if (bench_) {
    report_.check("bench register accesses" + tag, access_misses_.empty(),
                  format("%llu accesses, %zu refused or timed out", static_cast<unsigned long long>(accesses_),
                         access_misses_.size()),
                  access_misses_);
    if (ReferenceModel* model = bench_->model()) {
      const auto entries = model->log_entries();
      std::string causes;
      int counts[9] = {};
      for (const auto& entry : entries) ++counts[entry.cause >= 0 && entry.cause <= 8 ? entry.cause : 0];
      for (int cause = 1; cause <= 8; ++cause) {
        if (counts[cause] > 0) causes += format("%s%d of cause %d", causes.empty() ? "" : ", ", counts[cause], cause);
      }
      report_.note(format("model%s: %zu log entries written since the last reset (%s), energy %s", tag.c_str(),
                          entries.size(), causes.empty() ? "none" : causes.c_str(), hex(model->energy()).c_str()));
    }
    bench_->report_port_rules("cap strobe rules" + tag);
    bench_->report_model("reference model" + tag);
  }
}

}  // namespace dpc::sim
