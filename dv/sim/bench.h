// Event-driven bench around mrt_top
#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <vector>

#include "apb_master.h"
#include "buck_plant.h"
#include "delay_line.h"
#include "dut.h"
#include "monitors.h"
#include "mrt_ports.h"
#include "samplers.h"
#include "sim_options.h"

namespace mrt::sim {

using bench::ApbMaster;
using bench::ApbTransfer;


constexpr uint64_t kApbTimeoutEdges = 64;
constexpr uint64_t kResetSyncEdges = 1;

// Rising edge n of clk_i is at n x 2500 ps (n from 1); the sample inputs and
// the APB bus change 1250 ps before it. Ring clocks and end-of-pulse inputs
// change at their own times in between, each followed by an evaluation.
class Bench {
 public:
  Bench(const SimOptions& options, std::unique_ptr<Dut> dut);
  ~Bench();

  void add_observer(PortObserver* observer) { observers_.push_back(observer); }

  // Time control
  void reset(uint64_t edges);
  void run_edges(uint64_t edges);
  void run_until_ps(uint64_t time_ps);
  uint64_t now_ps() const { return now_ps_; }
  uint64_t edge() const { return edge_; }

  // Register access, blocking in simulated time
  ApbTransfer apb_read(uint32_t address);
  ApbTransfer apb_write(uint32_t address, uint32_t data, uint32_t strobe = 0xF);
  uint64_t apb_timeouts() const { return apb_timeouts_; }

  // Views
  const DutOutputs& outputs() const { return outputs_; }
  BuckPlant& plant() { return plant_; }
  const DelayLine& line(int index) const { return *lines_[index]; }
  const LineDriver& driver(int index) const { return *drivers_[index]; }
  double temperature_c() const;
  double temperature_at(uint64_t time_ps) const { return temperature_.at(time_ps * 1e-12); }
  uint32_t vin_code() const { return Samplers::vin_code(plant_.params().vin); }
  PulseMonitor& pulses() { return pulses_; }
  RailMonitor& rail() { return rail_; }
  uint64_t reset_release_edge() const { return reset_release_edge_; }
  uint64_t evaluations() const { return evaluations_; }

  // A line fault that starts during the run
  void inject(const FaultSpec& fault) { drivers_[fault.line]->add_fault(fault); }

  // Codes that --boundary placed on the lines, empty without it
  const std::vector<int>& placed_codes() const { return placed_codes_; }

 private:
  SimOptions options_;
  std::unique_ptr<Dut> dut_;
  std::vector<std::unique_ptr<DelayLine>> lines_;
  std::vector<std::unique_ptr<LineDriver>> drivers_;
  BuckPlant plant_;
  Samplers samplers_;
  TemperatureProfile temperature_;
  ApbMaster apb_;
  std::vector<PortObserver*> observers_;
  PulseMonitor pulses_;
  RailMonitor rail_;

  DutInputs inputs_;
  DutOutputs outputs_;
  uint64_t now_ps_ = 0;
  uint64_t edge_ = 0;
  bool clock_high_ = false;
  bool reset_active_ = true;
  bool outputs_reset_ = false;
  uint64_t reset_release_edge_ = 0;
  uint64_t apb_timeouts_ = 0;
  uint64_t evaluations_ = 0;
  std::vector<int> placed_codes_;
  std::vector<LineDelayChange> timed_delays_;

  void place_lines(const SimOptions& options);
  void half_cycle();
  void process_line_events(uint64_t limit_ps);
  void evaluate(uint64_t time_ps);
  void react(uint64_t time_ps, const DutOutputs& before);
  bool sync_line_inputs();
  PortSample build_sample(uint64_t edge) const;
  ApbTransfer apb_transfer(const ApbTransfer& request);
};

PlantParams plant_params(const SimOptions& options);
LoadProfile load_profile(const SimOptions& options);
SamplerParams sampler_params(const SimOptions& options);

}  // namespace mrt::sim
