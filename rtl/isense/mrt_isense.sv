// Current sense

module mrt_isense
  import mrt_pkg::*;
  import mrt_isense_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Samplers
    input logic                                   isns_valid_i,
    input logic        [NumPhases-1:0][IsnsW-1:0] isns_sample_i,
    input logic                                   vin_valid_i,
    input logic        [     VinW-1:0]            vin_sample_i,
    input logic                                   temp_valid_i,
    input logic signed [    TempW-1:0]            temp_sample_i,

    // Configuration and commands
    input isense_cfg_t isense_cfg_i,
    input limit_cfg_t  limit_cfg_i,
    input cmd_t        cmd_i,
    input seq_out_t    seq_out_i,

    // Outputs
    output logic        isense_safe_o,
    output balance_t    balance_o,
    output isense_out_t isense_out_o,
    output telemetry_t  telemetry_o
);

  // Sequencer
  mul_request_t                               seq_request;
  logic         [   PhaseIdxW-1:0]            seq_phase;
  logic         [   NumPhases-1:0][IsnsW-1:0] seq_sample;
  logic         [   NumPhases-1:0]            seq_active;
  logic         [ActiveCountW-1:0]            seq_count;
  logic                                       seq_idle;

  // Multiplier
  logic signed  [       MulAW-1:0]            mul_a;
  logic         [       MulBW-1:0]            mul_b;
  mul_tag_t                                   mul_tag;
  logic signed  [       MulPW-1:0]            mul_product;
  mul_tag_t                                   mul_product_tag;

  // Filters and sharing
  logic         [   NumPhases-1:0]            filt_oc_phase_now;
  logic         [   NumPhases-1:0]            filt_ilim_phase_now;
  logic         [   NumPhases-1:0]            filt_oc_phase;
  logic                                       filt_oc_total;
  logic         [   NumPhases-1:0][ CurW-1:0] filt_current;
  logic         [   NumPhases-1:0][ CurW-1:0] filt_peak;
  logic         [        TotW-1:0]            filt_total;
  logic                                       filt_total_valid;
  logic         [        TotW-1:0]            filt_total_peak;
  logic signed  [        AvgW-1:0]            share_average;
  logic                                       share_average_valid;
  logic                                       share_last;

  // Telemetry samplers
  logic         [        VinW-1:0]            temp_vin;
  logic         [       TempW-1:0]            temp_value;
  logic         [       TempW-1:0]            temp_peak;
  logic                                       temp_ot;
  logic                                       temp_ot_clear;
  logic                                       unused_inputs;

  // Sample sets
  mrt_isense_seq u_seq (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .isns_valid_i             (isns_valid_i),
      .isns_sample_i            (isns_sample_i),
      .seq_active_i             (seq_out_i.active),
      .filter_seq_total_valid_i (filt_total_valid),
      .share_seq_average_valid_i(share_average_valid),
      .share_seq_last_i         (share_last),
      .seq_request_o            (seq_request),
      .seq_phase_o              (seq_phase),
      .seq_sample_o             (seq_sample),
      .seq_active_o             (seq_active),
      .seq_count_o              (seq_count),
      .seq_idle_o               (seq_idle)
  );

  // Apply a new configuration only between sets, or while no phase is active
  assign isense_safe_o = seq_idle & (isns_valid_i | ~(|seq_out_i.active));

  // Select the operands of the one request in this cycle
  always_comb begin
    mul_a         = '0;
    mul_b         = '0;
    mul_tag       = '0;
    mul_tag.phase = seq_phase;
    if (seq_request.correct) begin
      mul_a = MulAW'($signed({1'b0, seq_sample[seq_phase]}) -
                     $signed({1'b0, isense_cfg_i.offset[seq_phase]}));
      mul_b = MulBW'(isense_cfg_i.gain[seq_phase]);
      mul_tag.valid = 1'b1;
      mul_tag.op = MUL_CORRECT;
    end else if (seq_request.average) begin
      mul_a = $signed(filt_total);
      mul_b = reciprocal(seq_count);
      mul_tag.valid = 1'b1;
      mul_tag.op = MUL_AVERAGE;
    end else if (seq_request.share) begin
      mul_a = MulAW'(ShareErrW'(share_average) - ShareErrW'($signed(filt_current[seq_phase])));
      mul_b = MulBW'(isense_cfg_i.share_gain);
      mul_tag.valid = 1'b1;
      mul_tag.op = MUL_SHARE;
    end
  end

  mrt_isense_mul u_mul (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .mul_a_i      (mul_a),
      .mul_b_i      (mul_b),
      .mul_tag_i    (mul_tag),
      .mul_product_o(mul_product),
      .mul_tag_o    (mul_product_tag)
  );

  // Corrected samples, filters, totals, overcurrent and valley limit
  mrt_isense_filter u_filter (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mul_product_i     (mul_product),
      .mul_tag_i         (mul_product_tag),
      .seq_active_i      (seq_active),
      .filter_shift_i    (isense_cfg_i.filter_shift),
      .oc_phase_limit_i  (limit_cfg_i.oc_phase_limit),
      .oc_phase_count_i  (limit_cfg_i.oc_phase_count),
      .oc_total_limit_i  (limit_cfg_i.oc_total_limit),
      .oc_total_count_i  (limit_cfg_i.oc_total_count),
      .ilim_limit_i      (limit_cfg_i.ilim_limit),
      .ilim_en_i         (limit_cfg_i.ilim_en),
      .peak_clear_i      (cmd_i.peak_clear),
      .oc_phase_now_o    (filt_oc_phase_now),
      .ilim_phase_now_o  (filt_ilim_phase_now),
      .oc_phase_o        (filt_oc_phase),
      .oc_total_o        (filt_oc_total),
      .filt_current_o    (filt_current),
      .filt_peak_o       (filt_peak),
      .filt_total_o      (filt_total),
      .filt_total_valid_o(filt_total_valid),
      .filt_total_peak_o (filt_total_peak)
  );

  // Sharing loop
  mrt_isense_share u_share (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .mul_product_i        (mul_product),
      .mul_tag_i            (mul_product_tag),
      .seq_active_i         (seq_active),
      .share_clamp_i        (isense_cfg_i.share_clamp),
      .share_average_o      (share_average),
      .share_average_valid_o(share_average_valid),
      .share_last_o         (share_last),
      .balance_o            (balance_o)
  );

  // Input voltage and temperature
  mrt_isense_temp u_temp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .vin_valid_i    (vin_valid_i),
      .vin_sample_i   (vin_sample_i),
      .temp_valid_i   (temp_valid_i),
      .temp_sample_i  (temp_sample_i),
      .ot_limit_i     (limit_cfg_i.ot_limit),
      .ot_hysteresis_i(limit_cfg_i.ot_hysteresis),
      .peak_clear_i   (cmd_i.peak_clear),
      .vin_o          (temp_vin),
      .temp_o         (temp_value),
      .temp_peak_o    (temp_peak),
      .ot_o           (temp_ot),
      .ot_clear_o     (temp_ot_clear)
  );

  // Outputs
  always_comb begin
    isense_out_o.total_filtered  = filt_total;
    isense_out_o.total_valid     = filt_total_valid;
    isense_out_o.oc_phase_now    = filt_oc_phase_now;
    isense_out_o.ilim_phase_now  = filt_ilim_phase_now;
    isense_out_o.oc_phase        = filt_oc_phase;
    isense_out_o.oc_total        = filt_oc_total;
    isense_out_o.ot              = temp_ot;
    isense_out_o.ot_clear        = temp_ot_clear;

    telemetry_o.phase_current    = filt_current;
    telemetry_o.total_current    = filt_total;
    telemetry_o.total_peak       = filt_total_peak;
    telemetry_o.phase_peak       = filt_peak;
    telemetry_o.vin              = temp_vin;
    telemetry_o.temperature      = temp_value;
    telemetry_o.temperature_peak = temp_peak;
  end

  // Members of shared bundles that current sense does not use
  assign unused_inputs = ^{
      seq_out_i.start,
      seq_out_i.shed,
      seq_out_i.add,
      seq_out_i.recal,
      seq_out_i.takeout,
      seq_out_i.active_count,
      seq_out_i.pending,
      limit_cfg_i.ov_threshold,
      limit_cfg_i.ov_count,
      limit_cfg_i.ov_response,
      limit_cfg_i.uv_threshold,
      limit_cfg_i.uv_count,
      limit_cfg_i.uv_response,
      limit_cfg_i.oc_phase_response,
      limit_cfg_i.oc_total_response,
      limit_cfg_i.ot_response,
      limit_cfg_i.hiccup_wait_us,
      limit_cfg_i.hiccup_max,
      limit_cfg_i.shed_threshold,
      limit_cfg_i.add_threshold,
      limit_cfg_i.shed_dwell_us,
      limit_cfg_i.min_phases,
      limit_cfg_i.shed_en,
      cmd_i.rail_en,
      cmd_i.fault_clear,
      cmd_i.log_pop,
      cmd_i.cal_start,
      cmd_i.cal_mask
  };

endmodule
