// One bench run: design, registers, polling and the shared checks

#include "session.h"

#include <algorithm>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <iostream>
#include <limits>
#include <map>

namespace mrt::sim {

namespace {

constexpr int kLogSourceBits = 2;
constexpr int kLogDepth = 16;
constexpr int kLogSourceLine = 0;
constexpr int kLogSourcePhase = 1;
constexpr int kLogSourceRail = 2;
constexpr int kReplicaLog = 8;
constexpr int kAttemptsToGiveUp = 4;
constexpr int kCauseRingStopped = 1;
constexpr int kCauseReplicaDrift = 6;
constexpr int kCauseEopMissing = 7;
constexpr int kCauseEopEarly = 8;
constexpr int kCauseOvervoltage = 9;
constexpr int kCauseHiccupLimit = 14;
constexpr int kCauseTrimLimit = 15;

// Held retries: the window grid, the slack of the answer, and the ring start
// after the releasing window start when the trim is already at 32
constexpr uint64_t kRetryFrameEdges = 4160;
constexpr uint64_t kRetryAnswerEdges = 32;
constexpr uint64_t kRetryRingEdges = 3;
constexpr int kTrimReset = 32;
constexpr int kActionLogged = 0;
constexpr int kActionRetry = 1;
constexpr int kActionCoarseOnly = 2;
constexpr int kActionTrackFreeze = 3;
constexpr int kActionLatch = 4;

// A cause is in the log by t+25 cycles and the bench polls at least every
// 0.25 us; the stamp drops the fraction of its microsecond
constexpr double kLogAgeLimitUs = 2.0;
constexpr uint32_t kFullStrobe = 0xF;
constexpr int kInsOffsetMax = 31;
constexpr uint64_t kCommitPollEdges = 8;

const char* const kSourceNames[] = {"line", "phase", "rail", "?"};
const char* const kCauseNames[] = {"none",          "ring stopped",  "ring runaway",     "measurement glitch",
                                   "SAR on a rail", "bracket failed", "replica drift",    "end of pulse missing",
                                   "end of pulse early", "overvoltage", "undervoltage", "phase overcurrent",
                                   "total overcurrent",  "over-temperature", "hiccup limit", "trim at its limit"};
const char* const kActionNames[] = {"logged", "retry", "coarse-only", "tracking freeze",
                                    "latch",  "shutdown", "hiccup",   "?"};

}  // namespace

std::string format(const char* pattern, ...) {
  char buffer[1024];
  va_list arguments;
  va_start(arguments, pattern);
  std::vsnprintf(buffer, sizeof(buffer), pattern, arguments);
  va_end(arguments);
  return buffer;
}

Session::Session(const SimOptions& options, Report& report) : options_(options), report_(report) {
  DutConfig config;
  config.rand_init = options.rand_init;
  config.rand_init_seed = options.rand_init_seed;
  config.vcd_path = options.vcd_path;
  config.plusargs = options.plusargs;
  auto dut = make_dut(config, reason_);
  if (!dut) return;
  bench_.reset(new Bench(options, std::move(dut)));

  Bench* bench = bench_.get();
  model_ = link_reference_model(options, [bench](int phase, int tap, int trim, uint64_t launch_ps) {
    const double delay = bench->line(phase).eop_delay_ps(tap, trim, bench->temperature_at(launch_ps));
    return bench->driver(phase).fault_delay_ps(launch_ps, delay);
  });
  if (model_.observer) bench_->add_observer(model_.observer.get());
  for (const auto& setting : options.settings) user_settings_.push_back({setting.reg, setting.field, setting.value});
  for (const auto& timed : options.timed_settings) {
    timed_.push_back({static_cast<uint64_t>(std::llround(timed.time_s * 1e12)), timed.setting});
  }
  std::stable_sort(timed_.begin(), timed_.end(), [](const auto& a, const auto& b) { return a.first < b.first; });
}

Session::~Session() = default;

bool Session::read(const std::string& reg, uint32_t& word) {
  const RegisterInfo& info = RegisterMap::instance().at(reg);
  const ApbTransfer transfer = bench_->apb_read(info.address);
  word = transfer.read_data;
  if (transfer.timed_out) {
    access_errors_.push_back("read " + info.name + " timed out");
    return false;
  }
  if (transfer.slverr) {
    access_errors_.push_back("read " + info.name + " returned PSLVERR");
    return false;
  }
  return true;
}

bool Session::write(const std::string& reg, uint32_t word, uint32_t strobe) {
  const RegisterInfo& info = RegisterMap::instance().at(reg);
  const ApbTransfer transfer = bench_->apb_write(info.address, word, strobe);
  if (transfer.timed_out) {
    access_errors_.push_back("write " + info.name + " timed out");
    return false;
  }
  if (transfer.slverr) {
    access_errors_.push_back("write " + info.name + " returned PSLVERR");
    return false;
  }
  return true;
}

bool Session::modify(const std::string& reg, const std::vector<std::pair<std::string, uint32_t>>& fields) {
  const RegisterMap& map = RegisterMap::instance();
  const RegisterInfo& info = map.at(reg);
  uint32_t word = 0;
  if (!read(reg, word)) return false;
  for (const auto& item : fields) {
    const FieldInfo* field = map.field(info, item.first);
    if (field == nullptr) {
      access_errors_.push_back("no field " + item.first + " in " + info.name);
      return false;
    }
    word = field->insert(word, item.second);
  }
  return write(reg, word);
}

uint32_t Session::field_of(const std::string& reg, const std::string& field, uint32_t word) const {
  const RegisterMap& map = RegisterMap::instance();
  const FieldInfo* info = map.field(map.at(reg), field);
  return info == nullptr ? 0 : info->extract(word);
}

std::vector<Setting> Session::settings(bool sharing_off) const {
  std::vector<Setting> list;
  const uint32_t code = static_cast<uint32_t>(std::lround(options_.vout / kDacLsbV));
  const uint32_t period = static_cast<uint32_t>(std::lround(kCoreHz / options_.fsw * (1 << kTswFractionBits)));
  list.push_back({"VBOOT", "CODE", code});
  list.push_back({"VID_TARGET", "CODE", code});
  list.push_back({"TSW", "PERIOD", period});
  list.push_back({"PHASE_EN", "MASK", phase_mask()});

  // Insertion offsets from the characterized delay, or from each line's own
  const double characterized_ps = characterized_insertion_ps(delay_line_params(options_));
  for (int phase = 0; phase < kNumPhases && options_.ins_offset_auto; ++phase) {
    const double insertion_ps =
        options_.ins_offset_per_line ? bench_->line(phase).insertion_ps(kReferenceTempC) : characterized_ps;
    const long offset = std::lround(insertion_ps / kFineLsbPs);
    const std::string reg = phase < 4 ? "INS_OFFSET_LO" : "INS_OFFSET_HI";
    list.push_back({reg, "P" + std::to_string(phase), static_cast<uint32_t>(std::clamp(offset, 0L, static_cast<long>(kInsOffsetMax)))});
  }
  if (options_.ins_offset_auto && !options_.quiet) {
    report_.out() << (options_.ins_offset_per_line ? std::string("INS_OFFSET from each line's insertion delay at 25 C\n")
                                                   : format("INS_OFFSET from the characterized insertion delay, %.2f ps\n",
                                                            characterized_ps));
  }
  if (sharing_off) list.push_back({"SHARE_CFG", "GAIN", 0});
  for (const auto& setting : user_settings_) list.push_back(setting);
  return list;
}

bool Session::configure(const std::vector<Setting>& settings) {
  const RegisterMap& map = RegisterMap::instance();
  std::vector<std::string> misses;

  // Group the fields per register, keeping the order of first mention
  std::vector<std::string> order;
  std::map<std::string, std::vector<std::pair<std::string, uint32_t>>> grouped;
  for (const auto& setting : settings) {
    const RegisterInfo* reg = map.find(setting.reg);
    if (reg == nullptr || map.field(*reg, setting.field) == nullptr) {
      misses.push_back("no register field " + setting.reg + "." + setting.field);
      continue;
    }
    if (grouped.find(reg->name) == grouped.end()) order.push_back(reg->name);

    // A later setting of the same field, such as a --set, replaces the earlier one
    auto& fields = grouped[reg->name];
    auto same = std::find_if(fields.begin(), fields.end(), [&](const auto& item) { return item.first == setting.field; });
    if (same != fields.end()) {
      same->second = setting.value;
    } else {
      fields.push_back({setting.field, setting.value});
    }
  }
  if (!options_.quiet) report_.out() << "configuring " << order.size() << " registers\n";
  for (const auto& reg : order) {
    if (!modify(reg, grouped[reg])) misses.push_back("could not write " + reg);
  }

  // Read back the shadows
  for (const auto& reg : order) {
    uint32_t word = 0;
    if (!read(reg, word)) continue;
    for (const auto& item : grouped[reg]) {
      const uint32_t seen = field_of(reg, item.first, word);
      if (seen != item.second) {
        misses.push_back(format("%s.%s reads %u after writing %u", reg.c_str(), item.first.c_str(), seen, item.second));
      }
    }
  }

  // Commit and wait for every group to apply
  const FieldInfo* commit = map.field(map.at("CTRL"), "COMMIT");
  write("CTRL", commit->insert(0, 1));
  const uint64_t deadline = bench_->now_ps() + kCommitTimeoutPs;
  bool applied = false;
  while (bench_->now_ps() < deadline) {
    uint32_t status = 0;
    if (!read("STATUS", status)) break;
    if (field_of("STATUS", "COMMIT_PENDING", status) == 0) {
      applied = true;
      break;
    }
    bench_->run_edges(kCommitPollEdges);
  }
  if (!applied) misses.push_back("STATUS.COMMIT_PENDING did not clear within 100 us of the commit");

  // Values the scoring needs
  uint32_t word = 0;
  if (read("TSW", word)) tsw_ = field_of("TSW", "PERIOD", word);
  if (read("PULSE_CFG", word)) min_on_ = field_of("PULSE_CFG", "MIN_ON", word);
  if (read("SHARE_CFG", word)) {
    share_gain_ = field_of("SHARE_CFG", "GAIN", word);
    share_clamp_ = field_of("SHARE_CFG", "CLAMP", word);
  }
  if (read("OV_CFG", word)) ov_threshold_ = field_of("OV_CFG", "THRESHOLD", word);
  if (read("UV_CFG", word)) uv_threshold_ = field_of("UV_CFG", "THRESHOLD", word);
  uint32_t low = 0;
  uint32_t high = 0;
  if (read("INS_OFFSET_LO", low) && read("INS_OFFSET_HI", high)) {
    for (int phase = 0; phase < kNumPhases; ++phase) {
      const std::string name = "P" + std::to_string(phase);
      ins_offset_[phase] = static_cast<int>(phase < 4 ? field_of("INS_OFFSET_LO", name, low) : field_of("INS_OFFSET_HI", name, high));
    }
  }

  bench_->pulses().set_idle_limit(static_cast<uint64_t>(kIdlePeriods * tsw_ps()));
  report_.check("configuration", misses.empty(),
                format("%zu fields in %zu registers, TSW %u, sharing gain %u", settings.size(), order.size(), tsw_,
                       share_gain_),
                misses);
  return misses.empty();
}

bool Session::enable_rail() {
  const RegisterMap& map = RegisterMap::instance();
  const FieldInfo* rail = map.field(map.at("CTRL"), "RAIL_EN");
  rail_enable_ps_ = bench_->now_ps();
  if (!options_.quiet) report_.out() << format("rail enabled at %.3f us\n", ps_to_us(rail_enable_ps_));
  return write("CTRL", rail->insert(0, 1));
}

void Session::run_until(uint64_t time_ps, uint64_t poll_ps) {
  const uint64_t progress_ps = 100000000;
  uint64_t next_progress = (bench_->now_ps() / progress_ps + 1) * progress_ps;
  while (bench_->now_ps() < time_ps) {
    uint64_t next = time_ps;
    if (poll_ps > 0) next = std::min(next, std::max(next_poll_ps_, bench_->now_ps() + kClockPeriodPs));
    next = std::min(next, next_progress);
    if (next_timed_ < timed_.size()) next = std::min(next, std::max(timed_[next_timed_].first, bench_->now_ps()));
    bench_->run_until_ps(next);
    apply_timed_settings();
    if (bench_->now_ps() >= next_progress) {
      if (!options_.quiet) {
        report_.out() << format("  %.0f us: vout %.4f V, pgood %d, fine 0x%02x\n", ps_to_us(bench_->now_ps()),
                                bench_->plant().vout(), bench_->outputs().pgood ? 1 : 0,
                                phase_states_.empty() ? 0u : field_of("PHASE_STATE", "FINE", phase_states_.back().word));
        report_.out().flush();
      }
      next_progress += progress_ps;
    }
    if (poll_ps > 0 && bench_->now_ps() >= next_poll_ps_) {
      poll();
      next_poll_ps_ = bench_->now_ps() + poll_ps;
    }
  }
}

// Registers written at set times, each field read, changed and written back
void Session::apply_timed_settings() {
  while (next_timed_ < timed_.size() && timed_[next_timed_].first <= bench_->now_ps()) {
    const FieldSetting& setting = timed_[next_timed_++].second;
    if (!options_.quiet) {
      report_.out() << format("  %.3f us: write %s.%s=%u\n", ps_to_us(bench_->now_ps()), setting.reg.c_str(),
                              setting.field.c_str(), setting.value);
    }
    if (!modify(setting.reg, {{setting.field, setting.value}})) {
      access_errors_.push_back("timed write of " + setting.reg + "." + setting.field + " failed");
    }
  }
}

void Session::poll() {
  uint32_t word = 0;
  if (read("PHASE_STATE", word)) {
    bench_->pulses().show_fine(field_of("PHASE_STATE", "FINE", word));
    if (phase_states_.empty() || phase_states_.back().word != word) phase_states_.push_back({bench_->now_ps(), word});
  }
  if (read("CAL_RESULT", word) && (cal_results_.empty() || cal_results_.back().word != word)) {
    cal_results_.push_back({bench_->now_ps(), word});
  }

  // Drain the cause log
  uint32_t status = 0;
  if (!read("LOG_STATUS", status)) return;
  const int level = static_cast<int>(field_of("LOG_STATUS", "LEVEL", status));
  if (level == 0 && check_empty_log_ && empty_log_due_) check_empty_log();
  empty_log_due_ = empty_log_due_ || level > 0;
  const RegisterMap& map = RegisterMap::instance();
  const FieldInfo* pop = map.field(map.at("LOG_POP"), "POP");
  for (int index = 0; index < std::min(level, kLogDepth); ++index) {
    uint32_t time_us = 0;
    uint32_t entry = 0;
    if (!read("LOG_TIME", time_us) || !read("LOG_ENTRY", entry)) return;
    if (field_of("LOG_ENTRY", "VALID", entry) == 0) {
      access_errors_.push_back("LOG_ENTRY not valid with LOG_STATUS.LEVEL above zero");
      return;
    }
    LogEntry record;
    record.seen_ps = bench_->now_ps();
    record.time_us = field_of("LOG_TIME", "TIME_US", time_us);
    record.source = static_cast<int>(field_of("LOG_ENTRY", "SOURCE", entry));
    record.index = static_cast<int>(field_of("LOG_ENTRY", "INDEX", entry));
    record.cause = static_cast<int>(field_of("LOG_ENTRY", "CAUSE", entry));
    record.action = static_cast<int>(field_of("LOG_ENTRY", "ACTION", entry));
    record.repeats = static_cast<int>(field_of("LOG_ENTRY", "REPEATS", entry));
    if (record.source == kLogSourceLine && record.index <= kReplicaLog) {
      const std::string line = "[" + std::to_string(record.index) + "]";
      record.has_line_words = read("CAL_TABLE" + line, record.table_word) && read("CAL_COUNT" + line, record.count_word);
    }
    log_.push_back(record);
    if (!options_.quiet) {
      report_.out() << format("  log at %.3f us (stamp %u us): %s %d %s, %s, repeats %d\n", ps_to_us(record.seen_ps),
                              record.time_us, kSourceNames[record.source & ((1 << kLogSourceBits) - 1)], record.index,
                              kCauseNames[record.cause & 15], kActionNames[record.action & 7], record.repeats);
    }
    write("LOG_POP", pop->insert(0, 1));
  }
}

// LOG_TIME and LOG_ENTRY read 0 while the log is empty. The reads count only
// when LOG_STATUS shows the log empty on both sides of them.
void Session::check_empty_log() {
  uint32_t time_us = 0;
  uint32_t entry = 0;
  uint32_t status = 0;
  if (!read("LOG_TIME", time_us) || !read("LOG_ENTRY", entry) || !read("LOG_STATUS", status)) return;
  if (field_of("LOG_STATUS", "LEVEL", status) != 0) return;
  empty_log_due_ = false;
  ++empty_log_reads_;
  if ((time_us != 0 || entry != 0) && empty_log_misses_.size() < kLogDepth) {
    empty_log_misses_.push_back(format("empty log at %.3f us: LOG_TIME %08x, LOG_ENTRY %08x",
                                       ps_to_us(bench_->now_ps()), time_us, entry));
  }
}

std::vector<std::string> Session::cause_log_misses() const {
  std::vector<std::string> misses = empty_log_misses_;
  std::map<int, const LogEntry*> last_line;
  std::map<int, const LogEntry*> last_phase;
  const uint64_t release_ps = bench_->reset_release_edge() * kClockPeriodPs;
  for (const auto& entry : log_) {
    const std::string where = format("%s %d cause %d at %.3f us", kSourceNames[entry.source & 3], entry.index,
                                     entry.cause, ps_to_us(entry.seen_ps));

    // Check that the stamp lies within 25 cycles and one poll of the read
    const double age_us = ps_to_us(entry.seen_ps - std::min(entry.seen_ps, release_ps)) - entry.time_us;
    if (age_us < 0.0 || age_us > kLogAgeLimitUs) {
      misses.push_back(format("%s: stamp %u us is %.3f us before the read", where.c_str(), entry.time_us, age_us));
    }

    switch (entry.source) {
      case kLogSourceLine: {
        // A phase trim held at 0 or 63 is logged once, against its line
        if (entry.cause == kCauseTrimLimit) {
          if (entry.index >= kNumPhases || entry.action != kActionLogged || entry.repeats != 1) {
            misses.push_back(format("%s: action %d with repeats %d", where.c_str(), entry.action, entry.repeats));
          }
          break;
        }

        // Retries carry the failed attempts in a row, the fourth gives up
        const int give_up = entry.index == kReplicaLog ? kActionTrackFreeze : kActionCoarseOnly;
        const bool retry = entry.action == kActionRetry && entry.repeats >= 1 && entry.repeats < kAttemptsToGiveUp;
        const bool gave_up = entry.action == give_up && entry.repeats == kAttemptsToGiveUp;
        if (entry.cause < kCauseRingStopped || entry.cause > kCauseReplicaDrift || (!retry && !gave_up)) {
          misses.push_back(format("%s: action %d with repeats %d", where.c_str(), entry.action, entry.repeats));
        }
        const LogEntry* previous = last_line[entry.index];
        if (previous != nullptr && entry.repeats != 1 && entry.repeats != previous->repeats + 1) {
          misses.push_back(format("%s: repeats %d after %d", where.c_str(), entry.repeats, previous->repeats));
        }
        last_line[entry.index] = &entry;
        break;
      }
      case kLogSourcePhase: {
        // First bad pulse logged, the second in a row puts the phase in coarse-only mode
        const LogEntry* previous = last_phase[entry.index];
        const bool first = entry.repeats == 1 && entry.action == kActionLogged;
        const bool second = entry.repeats == 2 && entry.action == kActionCoarseOnly && previous != nullptr &&
                            previous->repeats == 1;
        if ((entry.cause != kCauseEopMissing && entry.cause != kCauseEopEarly) || (!first && !second)) {
          misses.push_back(format("%s: action %d with repeats %d", where.c_str(), entry.action, entry.repeats));
        }
        last_phase[entry.index] = &entry;
        break;
      }
      case kLogSourceRail: {
        const bool action = entry.action == kActionLogged || entry.action >= kActionLatch;
        if (entry.cause < kCauseOvervoltage || entry.cause > kCauseHiccupLimit || entry.repeats != 1 || !action) {
          misses.push_back(format("%s: action %d with repeats %d", where.c_str(), entry.action, entry.repeats));
        }
        break;
      }
      default:
        misses.push_back(format("%s: source %d is not a line, a phase or the rail", where.c_str(), entry.source));
    }
  }
  return misses;
}

void Session::print_log() {
  report_.out() << "cause log (" << log_.size() << " entries)\n";
  for (const auto& entry : log_) {
    report_.out() << format("  %10.3f us  %-5s %d  %-20s %-15s x%d\n", ps_to_us(entry.seen_ps),
                            kSourceNames[entry.source & 3], entry.index, kCauseNames[entry.cause & 15],
                            kActionNames[entry.action & 7], entry.repeats);
  }
}

uint64_t Session::first_bit_set(const std::vector<Sampled>& history, int bit, uint64_t after_ps) const {
  for (const auto& sample : history) {
    if (sample.time_ps >= after_ps && ((sample.word >> bit) & 1u)) return sample.time_ps;
  }
  return 0;
}

uint64_t Session::first_bit_clear(const std::vector<Sampled>& history, int bit, uint64_t after_ps) const {
  for (const auto& sample : history) {
    if (sample.time_ps >= after_ps && !((sample.word >> bit) & 1u)) return sample.time_ps;
  }
  return 0;
}

void Session::write_rail_csv() {
  std::FILE* file = std::fopen(options_.rail_csv_path.c_str(), "w");
  if (file == nullptr) {
    access_errors_.push_back("cannot write " + options_.rail_csv_path);
    return;
  }
  std::fprintf(file, "time_us,vout_min,vout_max,vref,inductor_a,load_a,pgood");
  for (int phase = 0; phase < kNumPhases; ++phase) std::fprintf(file, ",i%d_a", phase);
  std::fprintf(file, "\n");
  for (const auto& point : bench_->rail().points()) {
    std::fprintf(file, "%.4f,%.6f,%.6f,%.6f,%.3f,%.3f,%d", ps_to_us(point.time_ps), point.vout_min, point.vout_max,
                 point.vref, point.inductor_current, point.load_current, point.pgood ? 1 : 0);
    for (float current : point.phase_current) std::fprintf(file, ",%.3f", current);
    std::fprintf(file, "\n");
  }
  std::fclose(file);
  report_.out() << "rail trace written to " << options_.rail_csv_path << "\n";
}

void Session::write_pulse_csv() {
  std::FILE* file = std::fopen(options_.pulse_csv_path.c_str(), "w");
  if (file == nullptr) {
    access_errors_.push_back("cannot write " + options_.pulse_csv_path);
    return;
  }
  std::fprintf(file, "phase,start_edge,rise_us,width_ps,fine,count,tap,trim,dac_code,stage_enabled,ring_on,temp_c\n");
  for (const auto& pulse : bench_->pulses().pulses()) {
    const uint64_t width = pulse.fell ? pulse.width_ps() : bench_->now_ps() - pulse.rise_ps;
    std::fprintf(file, "%d,%llu,%.6f,%s%llu,%d,%llu,%d,%d,%u,%d,%d,%.2f\n", pulse.phase,
                 static_cast<unsigned long long>(pulse.start_edge), ps_to_us(pulse.rise_ps), pulse.fell ? "" : ">",
                 static_cast<unsigned long long>(width), pulse.launched ? 1 : 0,
                 static_cast<unsigned long long>(pulse.launched ? pulse.coarse_count() : 0), pulse.tap, pulse.trim,
                 pulse.dac_code, pulse.stage_enabled ? 1 : 0, pulse.ring_running ? 1 : 0, pulse.temp_c);
  }
  std::fclose(file);
  report_.out() << "pulse list written to " << options_.pulse_csv_path << "\n";
}

double Session::window_v() const { return std::min(ov_threshold_, uv_threshold_) * kAdcLsbV; }

uint32_t Session::base_ton(uint32_t reference, uint32_t tsw, uint32_t vin_avg, uint32_t min_on) {
  constexpr uint32_t kVinFloor = 1024;
  constexpr uint64_t kTonMax = 8191;
  const uint64_t divisor = uint64_t{16} * std::max(vin_avg, kVinFloor);
  const uint64_t rounded = (static_cast<uint64_t>(reference) * tsw + divisor / 2) / divisor;
  return static_cast<uint32_t>(std::clamp<uint64_t>(rounded, uint64_t{min_on} * 16, kTonMax));
}

// The reference code of the rail points in the 50 cycles up to a time is one value
bool Session::reference_steady(uint64_t time_ps) const {
  const auto& points = bench_->rail().points();
  const uint64_t from = time_ps > kSteadyReferenceEdges * kClockPeriodPs ? time_ps - kSteadyReferenceEdges * kClockPeriodPs : 0;
  auto it = std::lower_bound(points.begin(), points.end(), from,
                             [](const RailPoint& point, uint64_t time) { return point.time_ps < time; });
  if (it == points.end()) return true;
  const float vref = it->vref;
  for (; it != points.end() && it->time_ps <= time_ps + RailMonitor::kEdgesPerPoint * kClockPeriodPs; ++it) {
    if (it->vref != vref) return false;
  }
  return true;
}

OnTimeStats Session::score_on_time(int phase, uint64_t from_ps, uint64_t to_ps) {
  OnTimeStats stats;
  stats.min_error = std::numeric_limits<double>::infinity();
  stats.max_error = -std::numeric_limits<double>::infinity();
  stats.min_balance = std::numeric_limits<int>::max();
  stats.max_balance = std::numeric_limits<int>::min();
  double sum = 0.0;
  double raw_sum = 0.0;
  double residual_sum = 0.0;
  double gap_sum = 0.0;
  const uint32_t vin = bench_->vin_code();

  for (const auto& pulse : bench_->pulses().pulses()) {
    if (pulse.phase != phase || pulse.rise_ps < from_ps || pulse.rise_ps >= to_ps || !pulse.fell) continue;
    if (!pulse.launched) {
      ++stats.coarse_pulses;
      continue;
    }
    if (pulse.dac_code == 0) continue;
    if (!reference_steady(pulse.rise_ps)) {
      ++stats.unsteady_pulses;
      continue;
    }

    // Commanded on-time and this pulse's count, tap and offset. The phase's
    // on-time clamps at MIN_ON after the offset is taken off, so a pulse on
    // the clamp is longer than the formula by the line's insertion delay.
    const uint32_t floor_on = std::max<uint32_t>(min_on_, 1);
    const int floor = static_cast<int>(floor_on * 16);
    constexpr int kTonLimit = 8191;
    const int offset = ins_offset_[phase];
    const int base = static_cast<int>(base_ton(pulse.dac_code, tsw_, vin, floor_on));
    const double formula = std::clamp(static_cast<double>(pulse.dac_code) * tsw_ / (16.0 * vin),
                                      static_cast<double>(floor), static_cast<double>(kTonLimit));
    const int total = static_cast<int>(pulse.coarse_count() * 16 + pulse.tap);
    const int balance = sharing_off() ? total - std::clamp(base - offset, floor, kTonLimit) : total + offset - base;
    const double commanded = std::clamp(formula + (sharing_off() ? 0 : balance) - offset, static_cast<double>(floor),
                                        static_cast<double>(kTonLimit)) + offset;
    const double width = static_cast<double>(pulse.width_ps()) / kFineLsbPs;
    const double raw = width - formula;
    const double error = width - commanded;
    const double residual = width - (total + offset);
    const double gap = bench_->line(phase).insertion_ps(pulse.temp_c) / kFineLsbPs - offset;

    ++stats.count;
    sum += error;
    raw_sum += raw;
    residual_sum += residual;
    gap_sum += gap;
    stats.worst_beyond_gap = std::max(stats.worst_beyond_gap, std::fabs(error - gap));
    stats.min_error = std::min(stats.min_error, error);
    stats.max_error = std::max(stats.max_error, error);
    stats.min_balance = std::min(stats.min_balance, balance);
    stats.max_balance = std::max(stats.max_balance, balance);

    // Balance correction must be zero with sharing off and within the clamp otherwise
    const bool balance_ok = sharing_off() ? balance == 0 : std::abs(balance) <= static_cast<int>(share_clamp_);
    if (std::fabs(error) > kOnTimeLimitLsb || !balance_ok) {
      stats.misses.push_back(format("phase %d pulse at %.3f us: width %.2f LSB, formula %.2f, count %llu tap %d "
                                    "offset %d (balance %d), error %+.2f LSB",
                                    phase, ps_to_us(pulse.rise_ps), width, formula,
                                    static_cast<unsigned long long>(pulse.coarse_count()), pulse.tap,
                                    ins_offset_[phase], balance, error));
    }
  }
  if (stats.count > 0) {
    stats.mean_error = sum / stats.count;
    stats.mean_raw_error = raw_sum / stats.count;
    stats.mean_residual = residual_sum / stats.count;
    stats.mean_insertion_gap = gap_sum / stats.count;
  } else {
    stats.min_error = stats.max_error = 0.0;
    stats.min_balance = stats.max_balance = 0;
  }
  return stats;
}

// A held retry enables its ring 3 or 4 edges after the window start that
// releases it, 4 when the trim must first go back to 32, in a pulse or not.
// Window starts are 4,160 edges apart, so every such ring start of the run
// falls on one of two neighbouring residues of 4,160.
void Session::held_retry_check() {
  const auto& rings = bench_->pulses().ring_changes();
  const auto& pulses = bench_->pulses().pulses();
  std::vector<uint64_t> starts;
  std::vector<std::string> notes;
  int in_pulse = 0;
  int in_pulse_moved = 0;
  for (const auto& entry : log_) {
    if (entry.source != kLogSourceLine || entry.action != kActionRetry || entry.index >= kNumLines) continue;
    const uint64_t seen_edge = entry.seen_ps / kClockPeriodPs;
    uint64_t fall = 0;
    for (const auto& change : rings) {
      if (change.line == entry.index && !change.high && change.edge <= seen_edge) fall = change.edge;
    }
    uint64_t rise = 0;
    for (const auto& change : rings) {
      if (change.line == entry.index && change.high && change.edge > fall) {
        rise = change.edge;
        break;
      }
    }
    if (fall == 0 || rise == 0 || rise < fall + kRetryFrameEdges - kRetryAnswerEdges) continue;
    starts.push_back(rise);

    // The releasing window start and the phase's pulse around it
    int trim = kTrimReset;
    for (const auto& change : bench_->pulses().trim_changes()) {
      if (change.line == entry.index && change.edge <= fall) trim = change.to;
    }
    const uint64_t window = rise - (trim == kTrimReset ? kRetryRingEdges : kRetryRingEdges + 1);
    for (const auto& pulse : pulses) {
      if (pulse.phase != entry.index || entry.index >= kNumPhases || !pulse.done_known) continue;
      if (pulse.start_edge <= window && window <= pulse.done_edge) {
        ++in_pulse;
        if (trim != kTrimReset) ++in_pulse_moved;
        notes.push_back(format("line %d ring at edge %llu inside the pulse from edge %llu, trim %d", entry.index,
                               static_cast<unsigned long long>(rise),
                               static_cast<unsigned long long>(pulse.start_edge), trim));
        break;
      }
    }
  }
  if (starts.empty() && !options_.need_retry_in_pulse) return;

  // Spread of the residues, taken round the circle from the first
  std::vector<std::string> misses;
  int64_t low = 0;
  int64_t high = 0;
  for (uint64_t start : starts) {
    const int64_t frame = static_cast<int64_t>(kRetryFrameEdges);
    int64_t offset = (static_cast<int64_t>(start % kRetryFrameEdges) - static_cast<int64_t>(starts.front() % kRetryFrameEdges)) % frame;
    if (offset > frame / 2) offset -= frame;
    if (offset < -frame / 2) offset += frame;
    low = std::min(low, offset);
    high = std::max(high, offset);
  }
  if (high - low > 1) {
    misses.push_back(format("held retry rings start over %lld edges of the window grid, 2 allowed", static_cast<long long>(high - low + 1)));
  }
  for (const auto& note : notes) report_.out() << "  " << note << "\n";
  if (options_.need_retry_in_pulse && in_pulse_moved == 0) {
    misses.push_back("no held retry whose window start fell in a pulse of its phase with its trim away from 32");
  }
  report_.check("held retry starts", misses.empty(),
                format("%zu held retries, ring starts within %lld edges of one grid point; %d window starts in a pulse "
                       "of the phase, %d of them with the trim away from 32",
                       starts.size(), static_cast<long long>(high - low + 1), in_pulse, in_pulse_moved),
                misses);
}

void Session::common_checks(uint64_t window_from_ps, bool check_rail) {
  Bench& bench = *bench_;
  if (!options_.rail_csv_path.empty()) write_rail_csv();
  if (!options_.pulse_csv_path.empty()) write_pulse_csv();

  // Rail inside the UV and OV thresholds while power good is high
  const uint64_t pgood_ps = bench.rail().pgood_rise_ps();
  if (!check_rail) {
    report_.out() << "SKIP rail window: the rail was never enabled\n";
  } else if (options_.no_regulation) {
    report_.check("no regulation", pgood_ps == 0,
                  pgood_ps == 0 ? "power good never rose, as the scenario requires"
                                : format("power good rose at %.3f us", ps_to_us(pgood_ps)));
  } else if (pgood_ps == 0) {
    report_.fail("rail window", "power good never rose, so the window could not be checked");
  } else {
    const double low = uv_threshold_ * kAdcLsbV;
    const double high = ov_threshold_ * kAdcLsbV;
    double worst_low = 0.0;
    double worst_high = 0.0;
    std::vector<std::string> misses;
    for (const auto& point : bench.rail().points()) {
      if (point.time_ps < std::max(window_from_ps, pgood_ps) || !point.pgood) continue;
      worst_low = std::max(worst_low, point.vref - static_cast<double>(point.vout_min));
      worst_high = std::max(worst_high, static_cast<double>(point.vout_max) - point.vref);
      if ((point.vref - point.vout_min > low || point.vout_max - point.vref > high) && misses.size() < 10) {
        misses.push_back(format("at %.3f us vout %.4f..%.4f V against %.4f V", ps_to_us(point.time_ps), point.vout_min,
                                point.vout_max, point.vref));
      }
    }
    report_.check("rail window",
                  misses.empty() && (low > 0.0 && high > 0.0),
                  format("below %.1f mV, above %.1f mV (UV %.1f mV, OV %.1f mV) while power good",
                         worst_low * 1e3, worst_high * 1e3, low * 1e3, high * 1e3),
                  misses.empty() && (low <= 0.0 || high <= 0.0)
                      ? std::vector<std::string>{"UV or OV threshold read as zero"}
                      : misses);
  }

  // No enabled stage left without pulses
  bench.pulses().finish_idle(bench.now_ps());
  const std::vector<std::string>& idle = bench.pulses().idle_misses();
  report_.check("enabled stages switch", idle.empty(),
                format("no enabled stage idle for %d switching periods (%.2f us) while the others switch twice "
                       "round",
                       kIdlePeriods, kIdlePeriods * tsw_ps() * 1e-6),
                idle);

  // No pulse on a disabled stage
  uint64_t disabled_pulses = 0;
  for (const auto& pulse : bench.pulses().pulses()) disabled_pulses += pulse.stage_enabled ? 0 : 1;
  const uint64_t disabled_edges = bench.pulses().disabled_stage_edges();
  std::vector<std::string> stage_misses;
  if (disabled_edges > 0 || disabled_pulses > 0) {
    stage_misses.push_back(format("ps_pwm_o high with ps_en_o low on %llu edges and %llu pulse starts, first at %.3f us",
                                  static_cast<unsigned long long>(disabled_edges),
                                  static_cast<unsigned long long>(disabled_pulses),
                                  ps_to_us(bench.pulses().first_disabled_stage_ps())));
  }
  report_.check("disabled stages", stage_misses.empty(),
                format("%zu pulses seen", bench.pulses().pulses().size()), stage_misses);

  // Trim hand-off rules
  std::vector<std::string> trim_misses = bench.pulses().handoff_misses();
  for (const auto& miss : bench.pulses().step_misses()) trim_misses.push_back(miss);
  if (bench.pulses().launch_while_ring() > 0) {
    trim_misses.push_back(format("%llu launches on a line whose ring was enabled",
                                 static_cast<unsigned long long>(bench.pulses().launch_while_ring())));
  }
  report_.check("trim hand-off", trim_misses.empty(),
                format("%zu trim changes", bench.pulses().trim_changes().size()), trim_misses);

  held_retry_check();

  // The bench's own register accesses
  std::vector<std::string> access = access_errors_;
  report_.check("register access", access.empty(), format("%zu errors in the bench's own accesses", access.size()),
                access);

  // Error-sample-to-PWM latency, as the model scores it from the ports
  if (options_.check_latency) {
    if (!model_.latency) {
      report_.fail("sample-to-PWM latency", "the reference model is not linked, so nothing was measured");
    } else {
      const auto [largest, events] = model_.latency();
      std::vector<std::string> misses;
      if (events < kMinLatencyEvents) {
        misses.push_back(format("only %llu triggers from a new PID output were scored, at least %llu needed",
                                static_cast<unsigned long long>(events),
                                static_cast<unsigned long long>(kMinLatencyEvents)));
      }
      if (largest > options_.latency_limit) {
        misses.push_back(format("largest latency %d cycles is over the limit of %d", largest, options_.latency_limit));
      }
      report_.check("sample-to-PWM latency", misses.empty(),
                    format("largest %d cycles after the registering edge over %llu triggers (limit %d)", largest,
                           static_cast<unsigned long long>(events), options_.latency_limit),
                    misses);
    }
  }

  // Reference model score
  if (!model_.observer || !model_.report) {
    report_.fail("reference model", model_.reason.empty() ? "reference model not linked" : model_.reason);
  } else {
    const int misses = model_.report(report_.out());
    report_.check("reference model", misses == 0, format("%d misses", misses));
  }
}

}  // namespace mrt::sim
