// On-time generator

module mrt_ontime
  import mrt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Vin samples
    input logic            vin_valid_i,
    input logic [VinW-1:0] vin_sample_i,

    // Only some fields of the shared bundles are read here
    // verilator lint_off UNUSEDSIGNAL
    input timing_cfg_t timing_cfg_i,
    input ref_out_t    ref_out_i,
    input seq_out_t    seq_out_i,
    input fault_ctrl_t fault_ctrl_i,
    // verilator lint_on UNUSEDSIGNAL
    input balance_t    balance_i,

    // Delay lines and power stages
    input  logic [NumPhases-1:0]           dl_eop_i,
    output logic [NumPhases-1:0]           pwm_o,
    output logic [NumPhases-1:0][TapW-1:0] dl_tap_o,
    output logic [NumPhases-1:0]           dl_launch_o,

    output ontime_out_t ontime_out_o
);

  logic [TonW-1:0] ton_phase_base;
  logic [CoarseW-1:0] ton_phase_min_on;

  // Compute the base on-time
  mrt_ontime_ton u_ton (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .vin_valid_i   (vin_valid_i),
      .vin_sample_i  (vin_sample_i),
      .ref_code_i    (ref_out_i.code),
      .tsw_i         (timing_cfg_i.tsw),
      .min_on_i      (timing_cfg_i.min_on),
      .vin_avg_o     (ontime_out_o.vin_avg),
      .base_ton_o    (ontime_out_o.base_ton),
      .phase_base_o  (ton_phase_base),
      .phase_min_on_o(ton_phase_min_on)
  );

  // Generate the phase pulses
  for (genvar phase = 0; phase < NumPhases; phase++) begin : g_phase
    mrt_ontime_phase u_phase (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .base_i         (ton_phase_base),
        .min_on_i       (ton_phase_min_on),
        .balance_i      (balance_i.correction[phase]),
        .offset_i       (timing_cfg_i.ins_offset[phase]),
        .start_i        (seq_out_i.start[phase]),
        .fine_mode_i    (fault_ctrl_i.fine_mode[phase]),
        .stages_enable_i(fault_ctrl_i.stages_enable),
        .eop_i          (dl_eop_i[phase]),
        .pwm_o          (pwm_o[phase]),
        .tap_o          (dl_tap_o[phase]),
        .launch_o       (dl_launch_o[phase]),
        .on_o           (ontime_out_o.on[phase]),
        .busy_o         (ontime_out_o.busy[phase]),
        .done_o         (ontime_out_o.done[phase]),
        .bad_missing_o  (ontime_out_o.bad_missing[phase]),
        .bad_early_o    (ontime_out_o.bad_early[phase]),
        .eop_level_o    (ontime_out_o.eop_level[phase])
    );
  end

endmodule
