// Reference model internals
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "mrt_check.h"
#include "mrt_done.h"
#include "mrt_loop.h"
#include "mrt_model.h"
#include "mrt_pick.h"
#include "mrt_protect.h"
#include "mrt_registers.h"
#include "mrt_sense.h"
#include "mrt_shed.h"
#include "mrt_ton.h"

namespace mrt {

// One pulse as the ports show it
struct SeenPulse {
  int phase = 0;
  uint64_t start = 0;
  uint32_t tap_at_start = 0;
  uint32_t trim_at_start = 0;
  bool trim_moved = false;
  std::string trim_detail;
  bool launched = false;
  uint64_t launch = 0;
  int launch_cycles = 0;
  bool launch_split = false;
  uint32_t tap_at_launch = 0;
  bool ended = false;
  uint64_t end = 0;
  int count = -1;
  bool fine = false;
  bool cut_by_stage = false;
  bool cut_by_reset = false;
  uint64_t rise_ps = 0;
  uint64_t fall_ps = 0;
  bool rise_seen = false;
  bool fall_seen = false;
  int extra_rises = 0;
  std::array<bool, 5> eop_samples{};  // end-of-pulse input before edges S+C-2 .. S+C+2
  int eop_samples_seen = 0;
  bool closed = false;
  uint64_t close_cycle = 0;
  bool scored = false;
  bool coarse_at_start = false;
  bool tap_moved = false;

  uint64_t done() const { return start + static_cast<uint64_t>(count < 0 ? 0 : count) + kVerdictEdges; }
};

class Model : public ReferenceModel {
 public:
  explicit Model(const ModelOptions& options);

  void on_edge(const PortSample& sample) override;
  void on_pwm(const PwmEdge& edge) override;
  int report(std::ostream& out) override;
  void set_eop_delay(EopDelayFunction function) override { options_.eop_delay_ps = std::move(function); }
  int predicted_ton(int phase) const override { return last_predicted_ton_[phase]; }
  RailState rail_state() const override { return rail_; }
  uint32_t predicted_dac_code() const override { return code_; }
  uint32_t vin_avg() const override { return vin_avg_; }
  uint64_t pulses_scored() const override { return pulses_scored_; }
  int max_sample_latency() const override { return max_latency_; }
  uint64_t latency_events() const override { return checks_.sample_latency.scored(); }
  bool boost_request(uint64_t cycle) const override { return boost_requests_.count(cycle) != 0; }
  bool trigger(uint64_t edge) const override { return edge < trigger_edges_.size() && trigger_edges_[edge]; }

 private:
  // Checks
  struct Checks {
    Check apb_protocol{"apb_protocol"};
    Check apb_error{"apb_error"};
    Check apb_readback{"apb_readback"};
    Check commit_pending{"commit_pending"};
    Check reset_values{"reset_values"};
    Check dac_code{"dac_code"};
    Check pgood{"pgood"};
    Check stages_off{"stages_off"};
    Check softstart_release{"softstart_release"};
    Check status_rail_state{"status_rail_state"};
    Check start_edge{"start_edge"};
    Check start_phase{"start_phase"};
    Check interleave{"interleave"};
    Check sample_latency{"sample_latency"};
    Check pulse_ton{"pulse_ton"};
    Check ton_formula{"ton_formula"};
    Check ton_status{"ton_status"};
    Check pulse_tap{"pulse_tap"};
    Check pulse_bound{"pulse_bound"};
    Check launch_shape{"launch_shape"};
    Check launch_fine_only{"launch_fine_only"};
    Check min_off{"min_off"};
    Check trim_handoff{"trim_handoff"};
    Check trim_step{"trim_step"};
    Check stage_cut{"stage_cut"};
    Check pwm_width{"pwm_width"};
    Check bad_pulse_mode{"bad_pulse_mode"};
    Check timing_mode{"timing_mode"};
    Check sar_bracket{"sar_bracket"};
    Check tap_hold{"tap_hold"};
    Check ref_status{"ref_status"};
    Check telemetry{"telemetry"};
    Check cal_status{"cal_status"};
    Check parameters{"parameters"};
    Check cause_log{"cause_log"};
    Check shed_decision{"shed_decision"};
    Check status_boost{"status_boost"};
    Check status_boost_armed{"status_boost_armed"};
    Check protection{"protection"};
    Check restart_count{"restart_count"};
    Check status_cal_done{"status_cal_done"};
    Check irq_cal_done{"irq_cal_done"};
    Check fine_return{"fine_return"};
  };

  ModelOptions options_;
  Checks checks_;
  std::map<std::string, uint64_t> resyncs_;
  std::vector<std::string> notes_;

  // Samples by edge
  std::deque<PortSample> samples_;
  uint64_t first_sample_ = 0;
  uint64_t next_step_ = 0;
  uint64_t stepping_edge_ = 0;
  bool started_ = false;
  const PortSample* sample(uint64_t edge) const;
  bool reset_low(uint64_t edge) const;
  bool functional(uint64_t edge) const;

  // Immediate observation of pulses, as samples arrive
  std::array<std::optional<SeenPulse>, kNumPhases> open_{};
  std::array<std::deque<SeenPulse>, kNumPhases> history_{};
  std::array<bool, kNumPhases> pwm_before_{};
  std::array<bool, kNumPhases> launch_before_{};
  std::array<bool, kNumPhases> enable_before_{};
  std::array<uint32_t, kNumPhases> tap_before_{};
  std::array<std::deque<bool>, kNumPhases> eop_recent_{};
  std::array<uint64_t, kNumPhases> last_rise_ps_{};
  std::array<uint64_t, kNumPhases> last_fall_ps_{};
  std::array<int, kNumPhases> rises_since_open_{};
  std::array<uint32_t, kNumLines> trim_before_{};
  std::array<uint32_t, kNumLines> ring_before_{};
  std::array<int, kNumPhases> bad_run_{};

  // Timing mode as the specification sets it, with passes and failures of an
  // attempt followed from PHASE_STATE.FINE reads and the cause log
  struct HeldLaunch {
    uint64_t start = 0;
    uint64_t launch = 0;
  };
  std::array<bool, kNumPhases> coarse_{};
  std::array<uint64_t, kNumPhases> coarse_since_{};
  std::array<bool, kNumPhases> coarse_by_pulses_{};
  std::array<uint64_t, kNumPhases> attempt_end_{};
  std::array<std::deque<uint64_t>, kNumPhases> attempt_ends_{};
  std::array<std::deque<HeldLaunch>, kNumPhases> held_launches_{};
  uint64_t launches_held_ = 0;
  uint64_t launches_unread_ = 0;
  void enter_coarse(int phase, uint64_t cycle, bool by_pulses);
  bool attempt_between(int phase, uint64_t from, uint64_t to) const;
  void resolve_launches(int phase, uint64_t edge, bool fine_shown);
  void follow_phase_state(uint64_t edge, uint32_t data);
  void follow_log_entry(uint64_t edge, uint32_t data);

  // Take-out states of the sequencer; RECAL and OUT look the same at the ports
  enum class TakeOut { kIn, kDrain, kOut };
  std::array<TakeOut, kNumPhases> take_out_{};
  uint32_t wanted_before_ = 0xFF;
  void check_take_out(uint64_t edge, const PortSample& now, const PortSample& before);
  std::array<uint64_t, kNumPhases> recalibrated_at_{};
  uint64_t first_attempt_end_ = 0;
  DoneWatch done_watch_;
  uint32_t ps_en_before_ = 0;

  // A phase taken out while the rail runs and added back in fine mode must
  // return with its ring off and launch on its last trim plus the replica's
  // steps, unless an attempt long enough to pass ended in between
  struct ReturnWatch {
    bool out = false;
    bool back = false;
    int replica_at_return = 0;
    uint64_t back_cycle = 0;
  };
  std::array<ReturnWatch, kNumPhases> return_watch_{};
  std::array<int, kNumPhases> last_launch_trim_{};
  std::array<int, kNumPhases> replica_since_launch_{};
  std::array<bool, kNumPhases> replica_attempt_since_launch_{};
  std::array<bool, kNumPhases> full_attempt_since_launch_{};
  std::array<uint64_t, kNumPhases> ring_on_cycle_{};
  void observe_returns(const PortSample& now);
  void check_return_launch(int phase, uint64_t cycle, uint32_t trim);
  void score_done(bool final);
  void observe(const PortSample& sample);
  void observe_phase(const PortSample& sample, int phase);
  void close_pulse(int phase, uint64_t cycle);
  void observe_trims(const PortSample& sample);

  // Lagged step of the whole block
  void step(uint64_t edge);
  void reset_state();
  void check_reset_values(const PortSample& sample);

  // Registers and APB
  RegisterFile registers_;
  int access_cycles_ = 0;
  std::array<std::pair<uint64_t, uint32_t>, kNumLines> table_reads_{};
  std::array<std::pair<uint64_t, uint32_t>, kNumLines> count_reads_{};
  std::array<bool, kNumLines> table_valid_{};
  std::array<bool, kNumLines> count_valid_{};
  std::array<uint64_t, kNumLines> ring_activity_{};
  void apb(uint64_t edge);
  void check_read(uint64_t edge, uint32_t address, uint32_t data);
  void check_cal_pair(int line);
  void apply_commits(uint64_t edge);
  void record_pending();

  // STATUS.COMMIT_PENDING values allowed in recent cycles: bit 0 for 0, bit 1 for 1
  std::deque<int> pending_history_;
  int pending_allowed() const;

  // Current sense
  SenseModel sense_;
  void offer_sense_set(uint64_t edge);

  // Histories for on-time windows, by cycle
  ValueHistory ref_history_;
  ValueHistory vid_history_;
  ValueHistory tsw_history_;
  ValueHistory vin_history_;
  ValueHistory min_on_history_;
  ValueHistory offset_history_[kNumPhases];
  ValueHistory min_off_history_;

  // Input voltage average
  uint32_t vin_avg_ = kVinAvgReset;
  uint32_t vin_sum_ = 0;
  int vin_count_ = 0;
  std::optional<std::pair<uint64_t, uint32_t>> vin_update_;

  // Rail and reference code
  RailState rail_ = RailState::kOff;
  uint64_t rail_since_ = 0;
  uint32_t code_ = 0;
  bool tick_locked_ = false;
  uint64_t next_tick_ = 0;
  bool rail_enabled_ever_ = false;
  bool regulated_ever_ = false;
  uint64_t softstart_seen_ = 0;
  bool softstart_release_pending_ = false;
  bool release_due_ = false;
  uint64_t release_due_cycle_ = 0;
  bool stages_before_ = false;
  uint64_t rail_enable_write_ = 0;
  ValueHistory ss_done_history_;
  ValueHistory boost_history_;
  ValueHistory boost_armed_history_;
  bool ss_done_ = false;
  void track_rail(uint64_t edge);

  // End of the startup calibration as STATUS.CAL_DONE and IRQ_STATUS.CAL_DONE
  // show it, with kCalDoneEither while the model cannot place that end
  static constexpr uint32_t kCalDoneEither = 2;
  ValueHistory cal_done_history_;
  ValueHistory irq_cal_done_history_;
  uint32_t cal_done_ = 0;
  uint32_t irq_cal_done_ = 0;
  bool irq_cleared_in_calibrate_ = false;
  void set_cal_done(uint64_t cycle, uint32_t status, uint32_t irq);
  void clear_irq_cal_done(uint64_t edge);

  // Protection responses and the waits of the fault states
  ProtectionModel protect_;
  bool softstart_exact_ = false;
  bool softstart_counted_ = false;
  std::deque<RailLogEntry> rail_entries_;
  void protect(uint64_t edge);
  void softstart_answered(uint64_t edge);
  void check_response(uint64_t rise, int condition);
  void check_rail_entry(uint64_t edge, uint32_t data);
  bool wait_predicted() const;
  void enter(RailState state, uint64_t cycle, const char* why);
  uint32_t tick_step(uint32_t code) const;

  // Loop and sequencer
  LoopModel loop_;
  bool pending_ = false;
  PhasePicker picker_;
  std::set<uint64_t> boost_requests_;
  std::vector<bool> trigger_edges_;
  uint32_t last_picks_ = 0;
  std::deque<bool> trigger_history_;
  void sequence(uint64_t edge, bool trigger);
  uint32_t observed_starts(uint64_t cycle) const;
  uint32_t staying_in(uint64_t cycle) const;
  bool busy_in(int phase, uint64_t cycle) const;
  uint64_t earliest_start(int phase, uint64_t cycle) const;
  int flops_set(uint64_t cycle) const;

  // Pulse scoring
  void score_pulses(uint64_t edge);
  void score_pulse(const SeenPulse& pulse);
  std::array<int, kNumPhases> last_predicted_ton_{};
  uint64_t pulses_scored_ = 0;
  int max_latency_ = 0;
  struct LatencyWatch {
    uint64_t sample_edge;
    uint64_t trigger_edge;
  };
  std::deque<LatencyWatch> latency_watch_;
  bool pending_before_ = false;
  bool trigger_before_ = false;
  uint64_t launches_seen_ = 0;
  uint64_t coarse_seen_ = 0;
  uint64_t reads_seen_ = 0;
  uint64_t edges_stepped_ = 0;
  bool pgood_entry_open_ = false;
  bool release_scored_ = false;
  bool release_known_ = false;
  int held_samples_ = 0;
  uint64_t commit_edge_ = 0;
  bool interleave_possible_ = false;
  bool reset_seen_ = false;
  uint64_t release_edge_ = 0;
  uint64_t setup_edge_ = 0;
  uint64_t skipped_transfers_ = 0;
  void score_latency(uint64_t edge);
  void check_interleave(uint64_t start, uint32_t observed, bool boost, uint32_t over_limit);
  int interleave_phase_ = -1;
  uint64_t interleave_cycle_ = 0;
  double spacing_mean_ = 0.0;
  bool after_burst_ = false;
  uint64_t last_loud_sample_ = 0;
  uint64_t enable_change_ = 0;
  struct PendingSpacing {
    uint64_t start = 0;
    bool good = true;
    std::string detail;
  };
  std::deque<PendingSpacing> pending_spacing_;
  void resolve_spacing(uint64_t cycle, bool final);
  ShedWatch shed_watch_;
  bool tick_now_ = false;
  int spacing_count_ = 0;

  void progress(const std::string& text);
  void resync(const std::string& kind, const std::string& detail);
};

}  // namespace mrt
