// Bring-up and register access shared by the commands
#pragma once

#include <cstdint>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "options.h"
#include "reg_map.h"
#include "report.h"

namespace dpc::sim {

using mrt::bench::Report;


constexpr uint64_t kResetEdges = 16;

// Release-to-cycle-0 distance of the two-flop reset synchronizer, counted in
// falling edges after the one that releases rst_ni
constexpr int kFirstCycleDrives = 2;

class Scenario {
 public:
  Scenario(const Options& options, Report& report);

  bool ready() const { return static_cast<bool>(bench_); }
  Bench& bench() { return *bench_; }
  Report& report() { return report_; }
  const Options& options() const { return options_; }
  int domains() const { return options_.domains; }
  uint32_t domain_mask() const { return (1u << options_.domains) - 1u; }

  // Reset for kResetEdges with an ID read whose setup is in cycle 0
  void start();

  // Register access by name; accesses made here must never see PSLVERR
  uint32_t read(const std::string& name, int index = 0);
  void write(const std::string& name, int index, uint32_t value);
  uint32_t read_field(const std::string& name, int index, const std::string& field);
  ApbTransfer raw_read(uint32_t address);
  ApbTransfer raw_write(uint32_t address, uint32_t data, uint32_t strobe = 0xF);

  // Staged field writes, one read-modify-write per register at flush
  void set(const std::string& name, int index, const std::string& field, uint32_t value);
  void set_word(const std::string& name, int index, uint32_t value);
  void flush();

  // --set options on top of the command's own settings
  void apply_option_settings();

  // Bench settings of every domain: the plant's load line, levels at 20, 40
  // and 60 mV, telemetry timeouts of 1 us, and no limit that binds
  void configure_defaults();

  // Commit every group of every domain, then enable with every domain unmasked
  void commit_all();
  void enable(bool on = true);

  // Wait until no group is pending, at most limit edges
  bool wait_applied(uint64_t limit_edges);

  // Log read-out through the registers
  struct LogEntry {
    uint32_t time_stamp = 0;
    uint32_t info = 0;
    uint32_t duration = 0;
    int cause() const { return static_cast<int>(info & 0xFu); }
    int domain() const { return static_cast<int>((info >> 4) & 3u); }
    int level() const { return static_cast<int>((info >> 8) & 3u); }
    int deficit() const;
  };
  std::vector<LogEntry> drain_log(int limit = 64);

  // Energy through ENERGY_LO then ENERGY_HI
  uint64_t read_energy();

  // Closing checks (bench accesses, model score), then the verdict
  void finish_checks(const std::string& tag = "");
  int finish();

 private:
  Options options_;
  Report& report_;
  std::unique_ptr<Bench> bench_;
  std::map<uint32_t, std::vector<std::pair<const FieldInfo*, uint32_t>>> staged_;
  std::map<uint32_t, bool> staged_whole_;
  std::map<uint32_t, uint32_t> staged_words_;
  std::vector<std::string> access_misses_;
  uint64_t accesses_ = 0;

  void note_access(const ApbTransfer& transfer, const std::string& what);
};

std::string hex(uint64_t value);

// Load-line setting of a resistance in ohms, 256 per mOhm
uint32_t rll_code(double ohms);

// Cycles as "123c" or a bare count, else a time
uint64_t parse_cycles(const std::string& text);

}  // namespace dpc::sim
