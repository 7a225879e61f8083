// Calibration engine testbench top

module mrt_cal_tb
  import mrt_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic [NumLines-1:0] dl_ring_clk_i,

    // Calibration settings
    input logic [CountW-1:0] target_count_i,
    input logic [CountW-1:0] min_count_i,
    input logic [CountW-1:0] max_count_i,
    input logic [       7:0] stall_limit_i,
    input logic [       3:0] glitch_tol_i,
    input logic [       7:0] track_threshold_i,
    input logic [ TrimW-1:0] drift_bound_i,
    input logic [       7:0] bracket_limit_i,

    // CAL_CTRL command and timing group
    input logic                 cal_start_i,
    input logic [ NumLines-1:0] cal_mask_i,
    input logic [NumPhases-1:0] phase_en_i,

    // Sequencer
    input logic [NumPhases-1:0]      start_i,
    input logic [NumPhases-1:0]      active_i,
    input logic [NumPhases-1:0]      shed_i,
    input logic [NumPhases-1:0]      add_i,
    input logic [NumPhases-1:0]      recal_i,
    input logic [NumPhases-1:0][1:0] takeout_i,
    input logic [  PhaseIdxW:0]      active_count_i,

    // On-time generator
    input logic [NumPhases-1:0] busy_i,
    input logic [NumPhases-1:0] done_i,
    input logic [NumPhases-1:0] eop_level_i,

    // Fault manager
    input logic [          2:0] rail_state_i,
    input logic [NumPhases-1:0] fine_mode_i,
    input logic                 stages_enable_i,
    input logic [NumPhases-1:0] recover_i,
    input logic [ NumLines-1:0] retry_i,
    input logic [ NumLines-1:0] give_up_i,
    input logic                 track_freeze_i,

    // Lines
    output logic [NumLines-1:0][TrimW-1:0] dl_trim_o,
    output logic [NumLines-1:0]            dl_ring_en_o,

    // Results
    output logic [ NumLines-1:0]             result_valid_o,
    output logic [ NumLines-1:0][CauseW-1:0] result_cause_o,
    output logic [ NumLines-1:0]             aborted_o,
    output logic                             replica_step_o,
    output logic [NumPhases-1:0]             ready_o,
    output logic [NumPhases-1:0]             calibrating_o,

    // Status and table
    output logic [NumLines-1:0]              busy_o,
    output logic [NumLines-1:0]              waiting_o,
    output logic [NumLines-1:0]              passed_o,
    output logic [NumLines-1:0]              failed_o,
    output logic [NumLines-1:0]              skipped_o,
    output logic                             all_done_o,
    output logic [NumLines-1:0][ TrimW-1:0]  table_code_o,
    output logic [NumLines-1:0][CountW-1:0]  table_count_k_o,
    output logic [NumLines-1:0][CountW-1:0]  table_count_k1_o,
    output logic [NumLines-1:0][CauseW-1:0]  table_cause_o,
    output logic [NumLines-1:0][RetryW-1:0]  table_retries_o,
    output logic [NumLines-1:0]              table_passed_o,
    output logic [NumLines-1:0]              table_gave_up_o
);

  cal_cfg_t    cal_cfg;
  cmd_t        cmd;
  timing_cfg_t timing_cfg;
  seq_out_t    seq_out;
  ontime_out_t ontime_out;
  fault_ctrl_t fault_ctrl;
  fault_cal_t  fault_cal;
  cal_fault_t  cal_fault;
  cal_ready_t  cal_ready;
  cal_status_t cal_status;

  // Assemble the unit bundles
  always_comb begin
    cal_cfg.target_count     = target_count_i;
    cal_cfg.min_count        = min_count_i;
    cal_cfg.max_count        = max_count_i;
    cal_cfg.stall_limit      = stall_limit_i;
    cal_cfg.glitch_tol       = glitch_tol_i;
    cal_cfg.track_threshold  = track_threshold_i;
    cal_cfg.drift_bound      = drift_bound_i;
    cal_cfg.bracket_limit    = bracket_limit_i;

    cmd                      = '0;
    cmd.cal_start            = cal_start_i;
    cmd.cal_mask             = cal_mask_i;

    timing_cfg               = '0;
    timing_cfg.tsw           = TswW'(21333);
    timing_cfg.min_off       = MinOffW'(20);
    timing_cfg.min_on        = CoarseW'(8);
    timing_cfg.phase_en      = phase_en_i;

    seq_out.start            = start_i;
    seq_out.active           = active_i;
    seq_out.shed             = shed_i;
    seq_out.add              = add_i;
    seq_out.recal            = recal_i;
    for (int phase = 0; phase < NumPhases; phase++) begin
      seq_out.takeout[phase] = takeout_e'(takeout_i[phase]);
    end
    seq_out.active_count     = active_count_i;
    seq_out.pending          = 1'b0;

    ontime_out               = '0;
    ontime_out.on            = busy_i;
    ontime_out.busy          = busy_i;
    ontime_out.done          = done_i;
    ontime_out.eop_level     = eop_level_i;
    ontime_out.base_ton      = TonW'(1776);
    ontime_out.vin_avg       = VinW'(3000);

    fault_ctrl               = '0;
    fault_ctrl.rail_state    = rail_state_e'(rail_state_i);
    fault_ctrl.fine_mode     = fine_mode_i;
    fault_ctrl.stages_enable = stages_enable_i;
    fault_ctrl.pgood         = rail_state_i == RAIL_REGULATE;

    fault_cal.recover        = recover_i;
    fault_cal.retry          = retry_i;
    fault_cal.give_up        = give_up_i;
    fault_cal.track_freeze   = track_freeze_i;
  end

  mrt_cal u_cal (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dl_ring_clk_i(dl_ring_clk_i),
      .cal_cfg_i    (cal_cfg),
      .cmd_i        (cmd),
      .timing_cfg_i (timing_cfg),
      .seq_out_i    (seq_out),
      .ontime_out_i (ontime_out),
      .fault_ctrl_i (fault_ctrl),
      .fault_cal_i  (fault_cal),
      .dl_trim_o    (dl_trim_o),
      .dl_ring_en_o (dl_ring_en_o),
      .cal_fault_o  (cal_fault),
      .cal_ready_o  (cal_ready),
      .cal_status_o (cal_status)
  );

  // Split the result bundles
  assign result_valid_o = cal_fault.result_valid;
  assign result_cause_o = cal_fault.result_cause;
  assign aborted_o      = cal_fault.aborted;
  assign replica_step_o = cal_fault.replica_step;
  assign ready_o        = cal_ready.ready;
  assign calibrating_o  = cal_ready.calibrating;
  assign busy_o         = cal_status.busy;
  assign waiting_o      = cal_status.waiting;
  assign passed_o       = cal_status.passed;
  assign failed_o       = cal_status.failed;
  assign skipped_o      = cal_status.skipped;
  assign all_done_o     = cal_status.all_done;

  // Unpack the table
  always_comb begin
    for (int line = 0; line < NumLines; line++) begin
      cal_entry_t entry;
      entry                   = cal_entry_t'(cal_status.table_entries[line]);
      table_code_o[line]      = entry.code;
      table_count_k_o[line]   = entry.count_k;
      table_count_k1_o[line]  = entry.count_k1;
      table_cause_o[line]     = entry.last_cause;
      table_retries_o[line]   = entry.retries;
      table_passed_o[line]    = entry.passed;
      table_gave_up_o[line]   = entry.gave_up;
    end
  end

endmodule

`ifdef MRT_CAL_BIND
`include "mrt_cal_bind.svh"
`endif
