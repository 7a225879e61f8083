// On-time generator testbench top

module mrt_ontime_tb
  import mrt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Timing group
    input logic [     TswW-1:0]           tsw_i,
    input logic [  MinOffW-1:0]           min_off_i,
    input logic [  CoarseW-1:0]           min_on_i,
    input logic [NumPhases-1:0]           phase_en_i,
    input logic [NumPhases-1:0][InsW-1:0] ins_offset_i,

    // Reference
    input logic [RefW-1:0] ref_code_i,
    input logic            ref_ramping_i,
    input logic            ref_ss_done_i,
    input logic            ref_us_tick_i,

    // Input voltage samples
    input logic            vin_valid_i,
    input logic [VinW-1:0] vin_sample_i,

    // Sequencer
    input logic [NumPhases-1:0] start_i,
    input logic [NumPhases-1:0] active_i,
    input logic [NumPhases-1:0] shed_i,
    input logic [NumPhases-1:0] add_i,
    input logic [  PhaseIdxW:0] active_count_i,
    input logic                 pending_i,

    // Fault manager
    input logic [          2:0] rail_state_i,
    input logic [NumPhases-1:0] fine_mode_i,
    input logic                 stages_enable_i,
    input logic                 integ_hold_i,
    input logic                 ov_mask_i,
    input logic                 ss_restart_i,
    input logic                 pgood_i,

    // Current sharing
    input logic [NumPhases-1:0][BalW-1:0] correction_i,

    // Delay lines
    input  logic [NumPhases-1:0]           dl_eop_i,
    output logic [NumPhases-1:0]           pwm_o,
    output logic [NumPhases-1:0][TapW-1:0] dl_tap_o,
    output logic [NumPhases-1:0]           dl_launch_o,

    // Status
    output logic [NumPhases-1:0] on_o,
    output logic [NumPhases-1:0] busy_o,
    output logic [NumPhases-1:0] done_o,
    output logic [NumPhases-1:0] bad_missing_o,
    output logic [NumPhases-1:0] bad_early_o,
    output logic [     TonW-1:0] base_ton_o,
    output logic [     VinW-1:0] vin_avg_o,
    output logic [NumPhases-1:0] eop_level_o
);

  timing_cfg_t timing_cfg;
  ref_out_t    ref_out;
  seq_out_t    seq_out;
  fault_ctrl_t fault_ctrl;
  balance_t    balance;
  ontime_out_t ontime_out;

  // Assemble the unit bundles
  always_comb begin
    timing_cfg.tsw           = tsw_i;
    timing_cfg.min_off       = min_off_i;
    timing_cfg.min_on        = min_on_i;
    timing_cfg.phase_en      = phase_en_i;
    timing_cfg.ins_offset    = ins_offset_i;

    ref_out.code             = ref_code_i;
    ref_out.ramping          = ref_ramping_i;
    ref_out.ss_done          = ref_ss_done_i;
    ref_out.us_tick          = ref_us_tick_i;

    seq_out.start            = start_i;
    seq_out.active           = active_i;
    seq_out.shed             = shed_i;
    seq_out.add              = add_i;
    seq_out.active_count     = active_count_i;
    seq_out.pending          = pending_i;

    fault_ctrl.rail_state    = rail_state_e'(rail_state_i);
    fault_ctrl.fine_mode     = fine_mode_i;
    fault_ctrl.stages_enable = stages_enable_i;
    fault_ctrl.integ_hold    = integ_hold_i;
    fault_ctrl.ov_mask       = ov_mask_i;
    fault_ctrl.ss_restart    = ss_restart_i;
    fault_ctrl.pgood         = pgood_i;

    balance.correction       = correction_i;
  end

  mrt_ontime u_ontime (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .timing_cfg_i(timing_cfg),
      .ref_out_i   (ref_out),
      .vin_valid_i (vin_valid_i),
      .vin_sample_i(vin_sample_i),
      .seq_out_i   (seq_out),
      .fault_ctrl_i(fault_ctrl),
      .balance_i   (balance),
      .dl_eop_i    (dl_eop_i),
      .pwm_o       (pwm_o),
      .dl_tap_o    (dl_tap_o),
      .dl_launch_o (dl_launch_o),
      .ontime_out_o(ontime_out)
  );

  // Split the status bundle
  assign on_o          = ontime_out.on;
  assign busy_o        = ontime_out.busy;
  assign done_o        = ontime_out.done;
  assign bad_missing_o = ontime_out.bad_missing;
  assign bad_early_o   = ontime_out.bad_early;
  assign base_ton_o    = ontime_out.base_ton;
  assign vin_avg_o     = ontime_out.vin_avg;
  assign eop_level_o   = ontime_out.eop_level;

endmodule

`ifdef MRT_ONTIME_BIND
`include "mrt_ontime_bind.svh"
`endif
