// Current sense filters and overcurrent

module mrt_isense_filter
  import mrt_pkg::*;
  import mrt_isense_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Corrected samples from the multiplier
    input logic signed [MulPW-1:0] mul_product_i,
    input mul_tag_t                mul_tag_i,

    // Set and configuration
    input logic [NumPhases-1:0] seq_active_i,
    input logic [          3:0] filter_shift_i,
    input logic [     CurW-1:0] oc_phase_limit_i,
    input logic [          3:0] oc_phase_count_i,
    input logic [     TotW-1:0] oc_total_limit_i,
    input logic [          3:0] oc_total_count_i,
    input logic [     CurW-1:0] ilim_limit_i,
    input logic                 ilim_en_i,
    input logic                 peak_clear_i,

    // Overcurrent and valley limit
    output logic [NumPhases-1:0] oc_phase_now_o,
    output logic [NumPhases-1:0] ilim_phase_now_o,
    output logic [NumPhases-1:0] oc_phase_o,
    output logic                 oc_total_o,

    // Filtered currents
    output logic [NumPhases-1:0][CurW-1:0] filt_current_o,
    output logic [NumPhases-1:0][CurW-1:0] filt_peak_o,
    output logic [     TotW-1:0]           filt_total_o,
    output logic                           filt_total_valid_o,
    output logic [     TotW-1:0]           filt_total_peak_o
);

  localparam logic [PhaseIdxW-1:0] LastPhase = PhaseIdxW'(NumPhases - 1);

  // Stage 3, corrected sample
  logic                                       corr_hit;
  logic signed [      CurW-1:0]               corr_value;
  logic                                       corr_over;
  logic signed [FiltDeltaW-1:0]               corr_delta_d;
  logic        [ NumPhases-1:0]               oc_now_q3;
  logic                                       corr_ilim;
  logic        [ NumPhases-1:0]               ilim_now_q3;
  logic        [ NumPhases-1:0][OcCountW-1:0] oc_count_q3;
  logic        [ NumPhases-1:0]               oc_phase_q3;
  logic        [  OcCountW-1:0]               oc_count_d;
  logic signed [     FiltW-1:0]               corr_scaled;
  logic signed [     FiltW-1:0]               filt_read;
  logic signed [      TotW-1:0]               corr_sum_d;
  logic signed [      TotW-1:0]               corr_sum_q3;
  logic signed [FiltDeltaW-1:0]               corr_delta_q3;
  phase_tag_t                                 corr_tag_d;
  phase_tag_t                                 corr_tag_q3;

  // Stage 4, filter and total overcurrent
  logic signed [FiltDeltaW-1:0]               filt_step;
  logic signed [     FiltW-1:0]               filt_update;
  logic signed [     FiltW-1:0]               filt_next;
  logic signed [ NumPhases-1:0][   FiltW-1:0] filt_acc_q4;
  logic                                       sum_check;
  logic                                       sum_over;
  logic        [  OcCountW-1:0]               oc_total_count_d;
  logic        [  OcCountW-1:0]               oc_total_count_q4;
  logic                                       oc_total_q4;
  phase_tag_t                                 filt_tag_q4;

  // Stage 5, total over the active phases and phase peaks
  logic signed [      CurW-1:0]               filt_value;
  logic signed [      TotW-1:0]               total_term;
  logic signed [      TotW-1:0]               total_next;
  logic signed [      TotW-1:0]               total_acc_q5;
  logic signed [      TotW-1:0]               total_q5;
  logic                                       total_valid_q5;
  logic        [ NumPhases-1:0][    CurW-1:0] filt_current;
  logic        [ NumPhases-1:0][    CurW-1:0] filt_peak_q5;
  logic                                       filt_rise;
  logic        [ NumPhases-1:0]               filt_peak_load;
  logic signed [      TotW-1:0]               total_peak_q6;
  logic                                       unused_product;

  // Take the corrected sample, the operands bound the product to CurW bits above the shift
  assign corr_hit = mul_tag_i.valid & (mul_tag_i.op == MUL_CORRECT);
  assign corr_value = mul_product_i[CorrShift+:CurW];
  assign unused_product = ^{mul_product_i[MulPW-1:CorrShift+CurW], mul_product_i[CorrShift-1:0]};

  // Count consecutive sets over the phase limit
  assign corr_over = $signed({corr_value[CurW-1], corr_value}) > $signed({1'b0, oc_phase_limit_i});
  assign oc_count_d = count_step(oc_count_q3[mul_tag_i.phase], corr_over);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oc_now_q3   <= '0;
      oc_count_q3 <= '0;
      oc_phase_q3 <= '0;
    end else begin
      for (int unsigned phase = 0; phase < NumPhases; phase++) begin
        if (corr_hit && mul_tag_i.phase == PhaseIdxW'(phase)) begin
          oc_now_q3[phase]   <= corr_over;
          oc_count_q3[phase] <= oc_count_d;
          oc_phase_q3[phase] <= count_reached(oc_count_d, oc_phase_count_i);
        end
      end
    end
  end

  // Flag a phase over its valley limit
  assign corr_ilim = ilim_en_i && ($signed(
      {corr_value[CurW-1], corr_value}
  ) > $signed(
      {1'b0, ilim_limit_i}
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ilim_now_q3 <= '0;
    end else begin
      for (int unsigned phase = 0; phase < NumPhases; phase++) begin
        if (corr_hit && mul_tag_i.phase == PhaseIdxW'(phase)) begin
          ilim_now_q3[phase] <= corr_ilim;
        end
      end
    end
  end

  // Sum the corrected samples of every phase and start the filter step
  assign corr_sum_d = ((mul_tag_i.phase == '0) ? '0 : corr_sum_q3) + TotW'(corr_value);
  assign corr_scaled = {corr_value, FiltFracW'(0)};
  assign filt_read = filt_acc_q4[mul_tag_i.phase];
  assign corr_delta_d = FiltDeltaW'(corr_scaled) - FiltDeltaW'(filt_read);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_sum_q3   <= '0;
      corr_delta_q3 <= '0;
    end else if (corr_hit) begin
      corr_sum_q3   <= corr_sum_d;
      corr_delta_q3 <= corr_delta_d;
    end
  end

  always_comb begin
    corr_tag_d.valid = corr_hit;
    corr_tag_d.phase = mul_tag_i.phase;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_tag_q3 <= '0;
    end else begin
      corr_tag_q3 <= corr_tag_d;
    end
  end

  // Filter F += (I - F) >>> FILTER, the result stays between F and I
  assign filt_step   = corr_delta_q3 >>> filter_shift_i;
  assign filt_update = filt_acc_q4[corr_tag_q3.phase];
  assign filt_next   = FiltW'(FiltDeltaW'(filt_update) + filt_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filt_acc_q4 <= '0;
    end else begin
      for (int unsigned phase = 0; phase < NumPhases; phase++) begin
        if (corr_tag_q3.valid && corr_tag_q3.phase == PhaseIdxW'(phase)) begin
          filt_acc_q4[phase] <= filt_next;
        end
      end
    end
  end

  // Check the total of the corrected samples once the last phase is in
  assign sum_check = corr_tag_q3.valid & (corr_tag_q3.phase == LastPhase);
  assign sum_over = $signed({corr_sum_q3[TotW-1], corr_sum_q3}) > $signed({1'b0, oc_total_limit_i});
  assign oc_total_count_d = count_step(oc_total_count_q4, sum_over);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oc_total_count_q4 <= '0;
      oc_total_q4       <= 1'b0;
    end else if (sum_check) begin
      oc_total_count_q4 <= oc_total_count_d;
      oc_total_q4       <= count_reached(oc_total_count_d, oc_total_count_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filt_tag_q4 <= '0;
    end else begin
      filt_tag_q4 <= corr_tag_q3;
    end
  end

  // Read the filtered currents in CurW integer bits
  always_comb begin
    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      filt_current[phase] = filt_acc_q4[phase][FiltW-1-:CurW];
    end
  end

  // Add the active phases into the total
  assign filt_value = filt_current[filt_tag_q4.phase];
  assign total_term = seq_active_i[filt_tag_q4.phase] ? TotW'(filt_value) : '0;
  assign total_next = ((filt_tag_q4.phase == '0) ? '0 : total_acc_q5) + total_term;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_acc_q5 <= '0;
    end else if (filt_tag_q4.valid) begin
      total_acc_q5 <= total_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_q5 <= '0;
    end else if (filt_tag_q4.valid && filt_tag_q4.phase == LastPhase) begin
      total_q5 <= total_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_valid_q5 <= 1'b0;
    end else begin
      total_valid_q5 <= filt_tag_q4.valid & (filt_tag_q4.phase == LastPhase);
    end
  end

  // Phase peaks follow the value in the cycle it first shows, a clear takes the value
  assign filt_rise = filt_value > $signed(filt_peak_q5[filt_tag_q4.phase]);

  always_comb begin
    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      filt_peak_load[phase] = peak_clear_i |
          (filt_tag_q4.valid & (filt_tag_q4.phase == PhaseIdxW'(phase)) & filt_rise);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filt_peak_q5 <= '0;
    end else begin
      for (int unsigned phase = 0; phase < NumPhases; phase++) begin
        if (filt_peak_load[phase]) begin
          filt_peak_q5[phase] <= filt_current[phase];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_peak_q6 <= '0;
    end else if (peak_clear_i || (total_valid_q5 && total_q5 > total_peak_q6)) begin
      total_peak_q6 <= total_q5;
    end
  end

  assign oc_phase_now_o = oc_now_q3;
  assign ilim_phase_now_o = ilim_now_q3;
  assign oc_phase_o = oc_phase_q3;
  assign oc_total_o = oc_total_q4;
  assign filt_current_o = filt_current;
  assign filt_peak_o = filt_peak_q5;
  assign filt_total_o = total_q5;
  assign filt_total_valid_o = total_valid_q5;
  assign filt_total_peak_o = total_peak_q6;

endmodule
