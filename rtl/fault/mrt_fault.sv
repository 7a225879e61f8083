// Fault manager

module mrt_fault
  import mrt_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  limit_cfg_t    limit_cfg_i,
    input  cmd_t          cmd_i,
    input  ref_out_t      ref_out_i,
    input  vloop_fault_t  vloop_fault_i,
    input  seq_out_t      seq_out_i,
    input  ontime_out_t   ontime_out_i,
    input  cal_fault_t    cal_fault_i,
    input  cal_ready_t    cal_ready_i,
    input  cal_status_t   cal_status_i,
    input  isense_out_t   isense_out_i,
    output fault_cal_t    fault_cal_o,
    output fault_ctrl_t   fault_ctrl_o,
    output fault_status_t fault_status_o
);

  // Log slots: lines, then phases, then the rail causes 9 to 14
  localparam int unsigned NumRailSlots = 6;
  localparam int unsigned FirstPhaseSlot = NumLines;
  localparam int unsigned FirstRailSlot = NumLines + NumPhases;
  localparam int unsigned NumSlots = FirstRailSlot + NumRailSlots;

  // Retry counters and timing mode
  logic    [ NumLines-1:0]              line_raise;
  cause_e  [ NumLines-1:0]              line_cause;
  action_e [ NumLines-1:0]              line_action;
  logic    [ NumLines-1:0][RepeatW-1:0] line_repeats;
  logic    [NumPhases-1:0]              phase_raise;
  cause_e  [NumPhases-1:0]              phase_cause;
  action_e [NumPhases-1:0]              phase_action;
  logic    [NumPhases-1:0][RepeatW-1:0] phase_repeats;
  logic    [NumPhases-1:0]              fine_mode;
  cause_e  [ NumLines-1:0]              result_cause;
  logic                                 rail_off;

  always_comb begin
    for (int l = 0; l < NumLines; l++) begin
      result_cause[l] = cause_e'(cal_fault_i.result_cause[l]);
    end
  end

  mrt_fault_mode u_mode (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .result_valid_i (cal_fault_i.result_valid),
      .result_cause_i (result_cause),
      .aborted_i      (cal_fault_i.aborted),
      .trim_limit_i   (cal_fault_i.trim_limit),
      .rail_off_i     (rail_off),
      .ready_i        (cal_ready_i.ready),
      .busy_i         (ontime_out_i.busy),
      .done_i         (ontime_out_i.done),
      .bad_missing_i  (ontime_out_i.bad_missing),
      .bad_early_i    (ontime_out_i.bad_early),
      .fault_cal_o    (fault_cal_o),
      .fine_mode_o    (fine_mode),
      .line_raise_o   (line_raise),
      .line_cause_o   (line_cause),
      .line_action_o  (line_action),
      .line_repeats_o (line_repeats),
      .phase_raise_o  (phase_raise),
      .phase_cause_o  (phase_cause),
      .phase_action_o (phase_action),
      .phase_repeats_o(phase_repeats)
  );

  // Rail state machine and protection
  rail_state_e                                  rail_state;
  logic                                         stages_enable;
  logic                                         integ_hold;
  logic                                         ov_mask;
  logic                                         ss_restart;
  logic                                         pgood;
  logic        [ FaultCountW-1:0]               hiccup_count;
  logic                                         cal_done;
  logic                                         fault_state_next;
  logic        [NumRailSlots-1:0]               rail_raise;
  cause_e      [NumRailSlots-1:0]               rail_cause;
  action_e     [NumRailSlots-1:0]               rail_action;
  logic        [NumRailSlots-1:0][LineIdxW-1:0] rail_index;

  mrt_fault_rail #(
      .NumRailSlots(NumRailSlots)
  ) u_rail (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .limit_cfg_i       (limit_cfg_i),
      .rail_en_i         (cmd_i.rail_en),
      .fault_clear_i     (cmd_i.fault_clear),
      .ss_done_i         (ref_out_i.ss_done),
      .us_tick_i         (ref_out_i.us_tick),
      .all_done_i        (cal_status_i.all_done),
      .sample_valid_i    (vloop_fault_i.sample_valid),
      .sample_negative_i (vloop_fault_i.sample[ErrW-1]),
      .ov_i              (vloop_fault_i.ov),
      .uv_i              (vloop_fault_i.uv),
      .oc_phase_i        (isense_out_i.oc_phase),
      .oc_total_i        (isense_out_i.oc_total),
      .ot_i              (isense_out_i.ot),
      .ot_clear_i        (isense_out_i.ot_clear),
      .rail_state_o      (rail_state),
      .stages_enable_o   (stages_enable),
      .integ_hold_o      (integ_hold),
      .ov_mask_o         (ov_mask),
      .ss_restart_o      (ss_restart),
      .pgood_o           (pgood),
      .hiccup_count_o    (hiccup_count),
      .cal_done_o        (cal_done),
      .fault_state_next_o(fault_state_next),
      .rail_raise_o      (rail_raise),
      .rail_cause_o      (rail_cause),
      .rail_action_o     (rail_action),
      .rail_index_o      (rail_index)
  );

  assign rail_off = (rail_state == RAIL_OFF);

  // Gather the causes in log order
  logic    [NumSlots-1:0]               slot_raise;
  source_e [NumSlots-1:0]               slot_source;
  logic    [NumSlots-1:0][LineIdxW-1:0] slot_index;
  cause_e  [NumSlots-1:0]               slot_cause;
  action_e [NumSlots-1:0]               slot_action;
  logic    [NumSlots-1:0][ RepeatW-1:0] slot_repeats;

  always_comb begin
    for (int l = 0; l < NumLines; l++) begin
      slot_raise[l]   = line_raise[l];
      slot_source[l]  = SRC_LINE;
      slot_index[l]   = LineIdxW'(l);
      slot_cause[l]   = line_cause[l];
      slot_action[l]  = line_action[l];
      slot_repeats[l] = line_repeats[l];
    end
    for (int p = 0; p < NumPhases; p++) begin
      slot_raise[FirstPhaseSlot+p]   = phase_raise[p];
      slot_source[FirstPhaseSlot+p]  = SRC_PHASE;
      slot_index[FirstPhaseSlot+p]   = LineIdxW'(p);
      slot_cause[FirstPhaseSlot+p]   = phase_cause[p];
      slot_action[FirstPhaseSlot+p]  = phase_action[p];
      slot_repeats[FirstPhaseSlot+p] = phase_repeats[p];
    end
    for (int r = 0; r < NumRailSlots; r++) begin
      slot_raise[FirstRailSlot+r]   = rail_raise[r];
      slot_source[FirstRailSlot+r]  = SRC_RAIL;
      slot_index[FirstRailSlot+r]   = rail_index[r];
      slot_cause[FirstRailSlot+r]   = rail_cause[r];
      slot_action[FirstRailSlot+r]  = rail_action[r];
      slot_repeats[FirstRailSlot+r] = RepeatW'(1);
    end
  end

  // Cause log
  log_entry_t                 log_head;
  logic       [LogLevelW-1:0] log_level;
  logic       [    DropW-1:0] log_dropped;
  logic                       log_logged;
  logic                       log_drop;
  logic                       log_filled_next;

  mrt_fault_log #(
      .NumSlots(NumSlots)
  ) u_log (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .us_tick_i    (ref_out_i.us_tick),
      .pop_i        (cmd_i.log_pop),
      .raise_i      (slot_raise),
      .source_i     (slot_source),
      .index_i      (slot_index),
      .cause_i      (slot_cause),
      .action_i     (slot_action),
      .repeats_i    (slot_repeats),
      .head_o       (log_head),
      .level_o      (log_level),
      .dropped_o    (log_dropped),
      .logged_o     (log_logged),
      .drop_o       (log_drop),
      .filled_next_o(log_filled_next)
  );

  // Raise the alert while the rail is in a fault state or the log holds entries
  logic alert_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alert_q <= 1'b0;
    end else begin
      alert_q <= fault_state_next || log_filled_next;
    end
  end

  // Drive the outputs
  assign fault_ctrl_o.rail_state     = rail_state;
  assign fault_ctrl_o.fine_mode      = fine_mode;
  assign fault_ctrl_o.stages_enable  = stages_enable;
  assign fault_ctrl_o.integ_hold     = integ_hold;
  assign fault_ctrl_o.ov_mask        = ov_mask;
  assign fault_ctrl_o.ss_restart     = ss_restart;
  assign fault_ctrl_o.pgood          = pgood;

  assign fault_status_o.head         = log_head;
  assign fault_status_o.level        = log_level;
  assign fault_status_o.dropped      = log_dropped;
  assign fault_status_o.logged       = log_logged;
  assign fault_status_o.drop         = log_drop;
  assign fault_status_o.alert        = alert_q;
  assign fault_status_o.hiccup_count = hiccup_count;
  assign fault_status_o.cal_done     = cal_done;

  // Leave the fields that the fault manager does not read
  logic unused_inputs;
  assign unused_inputs = ^{
      cmd_i.peak_clear,
      cmd_i.cal_start,
      cmd_i.cal_mask,
      ref_out_i.code,
      ref_out_i.ramping,
      vloop_fault_i.sample[ErrW-2:0],
      seq_out_i,
      ontime_out_i.on,
      ontime_out_i.base_ton,
      ontime_out_i.vin_avg,
      ontime_out_i.eop_level,
      cal_fault_i.replica_step,
      cal_ready_i.calibrating,
      cal_status_i.busy,
      cal_status_i.waiting,
      cal_status_i.passed,
      cal_status_i.failed,
      cal_status_i.skipped,
      cal_status_i.table_entries,
      isense_out_i.total_filtered,
      isense_out_i.total_valid,
      isense_out_i.oc_phase_now,
      isense_out_i.ilim_phase_now
  };

endmodule
