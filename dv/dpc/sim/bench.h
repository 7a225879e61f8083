// Cycle bench around mrt_dpc_top
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "apb_master.h"
#include "dut.h"
#include "model_link.h"
#include "options.h"
#include "plant.h"
#include "report.h"

namespace dpc::sim {

using mrt::bench::ApbMaster;
using mrt::bench::ApbTransfer;
using mrt::bench::Report;


constexpr uint64_t kApbTimeoutEdges = 64;

class WatchdogExpired : public std::runtime_error {
 public:
  explicit WatchdogExpired(const std::string& what) : std::runtime_error(what) {}
};

// What a monitor sees at one rising edge: the inputs that it registered and
// the outputs after it
struct EdgeView {
  uint64_t edge = 0;
  const DutInputs* inputs = nullptr;
  const DutOutputs* outputs = nullptr;
  const DutOutputs* expected = nullptr;
};

// Rising edge n of clk_i is at n x 2500 ps; the plant steps, and every input
// changes, at the falling edge 1250 ps before it
class Bench {
 public:
  Bench(const Options& options, std::unique_ptr<Dut> dut, std::unique_ptr<ReferenceModel> model, Report& report);
  ~Bench();

  int domains() const { return domains_; }
  const Options& options() const { return options_; }
  Report& report() { return report_; }

  // Reset: rst_ni falls at once and rises with the falling edge after
  // the given count of rising edges
  void reset(uint64_t edges, const ApbTransfer* first_access = nullptr, int first_drives = 0);
  void assert_reset();

  // The first access starts its setup first_drives falling edges after the
  // one that releases rst_ni
  void release_reset(const ApbTransfer* first_access = nullptr, int first_drives = 0);
  bool in_reset() const { return !inputs_.rst_n; }
  bool first_access_pending() const { return first_pending_; }

  // Time
  void run_edges(uint64_t edges);
  bool run_until(const std::function<bool()>& done, uint64_t limit_edges);
  uint64_t edge() const { return edge_; }
  double now_s() const { return edge_ * kClockPeriodPs * 1e-12; }
  static uint64_t edges_of(double seconds) { return static_cast<uint64_t>(seconds / (kClockPeriodPs * 1e-12) + 0.5); }

  // Register access, blocking in simulated time
  ApbTransfer apb_read(uint32_t address);
  ApbTransfer apb_write(uint32_t address, uint32_t data, uint32_t strobe = 0xF);

  // Register access that runs while the caller steps time itself
  void apb_start(const ApbTransfer& transfer);
  bool apb_idle() const { return apb_.idle(); }
  const ApbTransfer& apb_result() const { return apb_.result(); }

  // Plant and ports
  DomainPlant& plant(int domain) { return *plants_[domain]; }
  const DutOutputs& outputs() const { return outputs_; }
  const DutInputs& inputs() const { return inputs_; }

  // Regulator reference target in codes, slewed one code every slew_edges,
  // or at once for 0
  void set_reference(int domain, uint32_t code, uint64_t slew_edges);

  // Input hook, called after the plant and the APB master have driven
  void set_input_hook(std::function<void(uint64_t edge, DutInputs&)> hook) { input_hook_ = std::move(hook); }
  size_t add_monitor(std::function<void(const EdgeView&)> monitor) {
    monitors_.push_back(std::move(monitor));
    return monitors_.size() - 1;
  }
  void remove_monitor(size_t index) { monitors_[index] = nullptr; }

  // Reference model and its score
  ReferenceModel* model() { return model_.get(); }
  void report_model(const std::string& name = "reference model");

  // Cap strobe rules checked at the ports, apart from the model
  void report_port_rules(const std::string& name = "cap strobe rules");
  std::string recent_transfers() const;

 private:
  Options options_;
  Report& report_;
  std::unique_ptr<Dut> dut_;
  std::unique_ptr<ReferenceModel> model_;
  int domains_ = 4;
  std::array<std::unique_ptr<DomainPlant>, kMaxDomains> plants_;
  std::array<uint32_t, kMaxDomains> ref_target_{};
  std::array<uint64_t, kMaxDomains> ref_slew_edges_{};
  std::array<uint64_t, kMaxDomains> ref_count_{};
  ApbMaster apb_;
  std::function<void(uint64_t, DutInputs&)> input_hook_;
  std::vector<std::function<void(const EdgeView&)>> monitors_;

  DutInputs inputs_;
  DutOutputs outputs_;
  uint64_t edge_ = 0;
  uint64_t watchdog_ = 0;
  bool release_pending_ = false;
  bool first_pending_ = false;
  int first_countdown_ = 0;
  ApbTransfer first_access_;

  uint64_t mismatch_count_ = 0;
  std::map<std::string, std::pair<uint64_t, uint64_t>> mismatch_signals_;
  std::vector<std::string> mismatches_;
  std::deque<std::string> transfers_;
  DutOutputs previous_;
  uint64_t rule_checks_ = 0;
  std::vector<std::string> rule_misses_;
  uint64_t rule_miss_count_ = 0;

  void cycle();
  void drive_inputs();
  void compare(const char* phase);
  void check_port_rules();
  void note_mismatch(const std::string& signal, uint64_t expected, uint64_t seen, const char* phase);
  void remember(const ApbTransfer& transfer);
  ApbTransfer apb_transfer(const ApbTransfer& request);
};

PlantParams plant_params(const Options& options);
std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));

}  // namespace dpc::sim
