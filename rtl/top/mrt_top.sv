// Murter-COT top level

module mrt_top
  import mrt_pkg::*;
#(
    parameter bit ENABLE_TRACKING = 1'b1,
    parameter bit ENABLE_SHEDDING = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [ApbAddrW-1:0] apb_paddr_i,
    input  logic [ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbStrbW-1:0] apb_pstrb_i,
    input  logic [         2:0] apb_pprot_i,
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic                apb_pready_o,
    output logic                apb_pslverr_o,

    // Error ADC
    input logic                   adc_err_valid_i,
    input logic signed [ErrW-1:0] adc_err_sample_i,

    // Current sense
    input logic                            isns_valid_i,
    input logic [NumPhases-1:0][IsnsW-1:0] isns_sample_i,

    // Telemetry samplers
    input logic                    vin_valid_i,
    input logic        [ VinW-1:0] vin_sample_i,
    input logic                    temp_valid_i,
    input logic signed [TempW-1:0] temp_sample_i,

    // Reference DAC
    output logic [RefW-1:0] dac_ref_code_o,

    // Power stages
    output logic [NumPhases-1:0] ps_pwm_o,
    output logic [NumPhases-1:0] ps_en_o,

    // Delay lines, index 8 of trim and ring is the replica
    output logic [ NumLines-1:0][TrimW-1:0] dl_trim_o,
    output logic [NumPhases-1:0][ TapW-1:0] dl_tap_o,
    output logic [NumPhases-1:0]            dl_launch_o,
    input  logic [NumPhases-1:0]            dl_eop_i,
    output logic [ NumLines-1:0]            dl_ring_en_o,
    input  logic [ NumLines-1:0]            dl_ring_clk_i,

    // Status
    output logic pgood_o,
    output logic fault_alert_o,
    output logic irq_o
);

  // Core reset
  logic          rst_core_n;

  // Configuration and commands
  loop_cfg_t     regs_loop_cfg;
  timing_cfg_t   regs_timing_cfg;
  isense_cfg_t   regs_isense_cfg;
  limit_cfg_t    regs_limit_cfg;
  ref_cfg_t      regs_ref_cfg;
  cal_cfg_t      regs_cal_cfg;
  cmd_t          regs_cmd;
  safe_t         unit_regs_safe;

  // Unit bundles
  ref_out_t      ref_out;
  vloop_seq_t    vloop_seq;
  vloop_fault_t  vloop_fault;
  seq_out_t      seq_out;
  ontime_out_t   ontime_out;
  cal_fault_t    cal_fault;
  cal_ready_t    cal_ready;
  cal_status_t   cal_status;
  fault_cal_t    fault_cal;
  fault_ctrl_t   fault_ctrl;
  fault_status_t fault_status;
  balance_t      isense_balance;
  isense_out_t   isense_out;
  telemetry_t    isense_telemetry;

  // Reset synchronizer
  mrt_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_core_n)
  );

  // Registers
  mrt_regs u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_core_n),
      .apb_psel_i    (apb_psel_i),
      .apb_penable_i (apb_penable_i),
      .apb_pwrite_i  (apb_pwrite_i),
      .apb_paddr_i   (apb_paddr_i),
      .apb_pwdata_i  (apb_pwdata_i),
      .apb_pstrb_i   (apb_pstrb_i),
      .apb_pprot_i   (apb_pprot_i),
      .apb_prdata_o  (apb_prdata_o),
      .apb_pready_o  (apb_pready_o),
      .apb_pslverr_o (apb_pslverr_o),
      .safe_i        (unit_regs_safe),
      .ref_out_i     (ref_out),
      .vloop_seq_i   (vloop_seq),
      .seq_out_i     (seq_out),
      .ontime_out_i  (ontime_out),
      .cal_ready_i   (cal_ready),
      .cal_status_i  (cal_status),
      .fault_ctrl_i  (fault_ctrl),
      .fault_status_i(fault_status),
      .telemetry_i   (isense_telemetry),
      .loop_cfg_o    (regs_loop_cfg),
      .timing_cfg_o  (regs_timing_cfg),
      .isense_cfg_o  (regs_isense_cfg),
      .limit_cfg_o   (regs_limit_cfg),
      .ref_cfg_o     (regs_ref_cfg),
      .cal_cfg_o     (regs_cal_cfg),
      .cmd_o         (regs_cmd),
      .irq_o         (irq_o)
  );

  // Reference
  mrt_ref u_ref (
      .clk_i       (clk_i),
      .rst_ni      (rst_core_n),
      .ref_cfg_i   (regs_ref_cfg),
      .fault_ctrl_i(fault_ctrl),
      .ref_out_o   (ref_out)
  );

  // Voltage loop
  mrt_vloop u_vloop (
      .clk_i           (clk_i),
      .rst_ni          (rst_core_n),
      .adc_err_valid_i (adc_err_valid_i),
      .adc_err_sample_i(adc_err_sample_i),
      .loop_cfg_i      (regs_loop_cfg),
      .limit_cfg_i     (regs_limit_cfg),
      .ref_out_i       (ref_out),
      .seq_out_i       (seq_out),
      .ontime_out_i    (ontime_out),
      .fault_ctrl_i    (fault_ctrl),
      .loop_safe_o     (unit_regs_safe.loop_safe),
      .vloop_seq_o     (vloop_seq),
      .vloop_fault_o   (vloop_fault)
  );

  // Phase sequencer
  mrt_phase_seq #(
      .ENABLE_SHEDDING(ENABLE_SHEDDING)
  ) u_phase_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_core_n),
      .timing_cfg_i (regs_timing_cfg),
      .limit_cfg_i  (regs_limit_cfg),
      .ref_out_i    (ref_out),
      .vloop_seq_i  (vloop_seq),
      .ontime_out_i (ontime_out),
      .cal_ready_i  (cal_ready),
      .fault_ctrl_i (fault_ctrl),
      .isense_out_i (isense_out),
      .timing_safe_o(unit_regs_safe.timing_safe),
      .seq_out_o    (seq_out),
      .ps_en_o      (ps_en_o)
  );

  // On-time generator
  mrt_ontime u_ontime (
      .clk_i       (clk_i),
      .rst_ni      (rst_core_n),
      .timing_cfg_i(regs_timing_cfg),
      .ref_out_i   (ref_out),
      .vin_valid_i (vin_valid_i),
      .vin_sample_i(vin_sample_i),
      .seq_out_i   (seq_out),
      .fault_ctrl_i(fault_ctrl),
      .balance_i   (isense_balance),
      .dl_eop_i    (dl_eop_i),
      .pwm_o       (ps_pwm_o),
      .dl_tap_o    (dl_tap_o),
      .dl_launch_o (dl_launch_o),
      .ontime_out_o(ontime_out)
  );

  // Calibration engine
  mrt_cal #(
      .ENABLE_TRACKING(ENABLE_TRACKING)
  ) u_cal (
      .clk_i        (clk_i),
      .rst_ni       (rst_core_n),
      .dl_ring_clk_i(dl_ring_clk_i),
      .cal_cfg_i    (regs_cal_cfg),
      .cmd_i        (regs_cmd),
      .timing_cfg_i (regs_timing_cfg),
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

  // Current sense
  mrt_isense u_isense (
      .clk_i        (clk_i),
      .rst_ni       (rst_core_n),
      .isns_valid_i (isns_valid_i),
      .isns_sample_i(isns_sample_i),
      .vin_valid_i  (vin_valid_i),
      .vin_sample_i (vin_sample_i),
      .temp_valid_i (temp_valid_i),
      .temp_sample_i(temp_sample_i),
      .isense_cfg_i (regs_isense_cfg),
      .limit_cfg_i  (regs_limit_cfg),
      .cmd_i        (regs_cmd),
      .seq_out_i    (seq_out),
      .isense_safe_o(unit_regs_safe.isense_safe),
      .balance_o    (isense_balance),
      .isense_out_o (isense_out),
      .telemetry_o  (isense_telemetry)
  );

  // Fault manager
  mrt_fault u_fault (
      .clk_i         (clk_i),
      .rst_ni        (rst_core_n),
      .limit_cfg_i   (regs_limit_cfg),
      .cmd_i         (regs_cmd),
      .ref_out_i     (ref_out),
      .vloop_fault_i (vloop_fault),
      .seq_out_i     (seq_out),
      .ontime_out_i  (ontime_out),
      .cal_fault_i   (cal_fault),
      .cal_ready_i   (cal_ready),
      .cal_status_i  (cal_status),
      .isense_out_i  (isense_out),
      .fault_cal_o   (fault_cal),
      .fault_ctrl_o  (fault_ctrl),
      .fault_status_o(fault_status)
  );

  // Status outputs
  assign dac_ref_code_o = ref_out.code;
  assign pgood_o        = fault_ctrl.pgood;
  assign fault_alert_o  = fault_status.alert;

endmodule
