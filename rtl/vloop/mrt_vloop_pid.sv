// Voltage loop PID

module mrt_vloop_pid
  import mrt_pkg::*;
#(
    parameter int unsigned LimitW = 16
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     running_i,
    input  logic                     err_valid_q0_i,
    input  logic signed [  ErrW-1:0] err_sample_q0_i,
    input  logic                     integ_freeze_i,
    input  logic        [ CoefW-1:0] kp_i,
    input  logic        [ CoefW-1:0] ki_i,
    input  logic        [ CoefW-1:0] kd_i,
    input  logic        [LimitW-1:0] int_limit_i,
    output logic signed [ CtrlW-1:0] pid_trig_u_q3_o
);

  localparam int unsigned UnscaledW = PidSumW - PidFracW;
  localparam int unsigned LimitShiftW = LimitW + PidFracW;
  localparam logic signed [CtrlW-1:0] CtrlMax = {1'b0, {(CtrlW - 1) {1'b1}}};
  localparam logic signed [CtrlW-1:0] CtrlMin = {1'b1, {(CtrlW - 1) {1'b0}}};

  logic                          pid_valid_q1;
  logic signed [      ProdW-1:0] pid_p_d;
  logic signed [      ProdW-1:0] pid_d_d;
  logic signed [      ProdW-1:0] pid_i_prod;
  logic signed [      ProdW-1:0] pid_iin_d;
  logic signed [      ProdW-1:0] pid_p_q1;
  logic signed [      ProdW-1:0] pid_d_q1;
  logic signed [      ProdW-1:0] pid_iin_q1;

  logic        [    PidSumW-1:0] csa_sum_l1;
  logic        [    PidSumW-1:0] csa_carry_l1;
  logic        [    PidSumW-1:0] csa_sum_l2;
  logic        [    PidSumW-1:0] csa_carry_l2;
  logic        [    PidSumW-1:0] csa_sum_l3;
  logic        [    PidSumW-1:0] csa_carry_l3;
  logic                          pid_valid_q2;
  logic signed [  UnscaledW-1:0] pid_unscaled_d;
  logic signed [     IntegW-1:0] pid_cand_d;
  logic signed [  UnscaledW-1:0] pid_unscaled_q2;
  logic signed [     IntegW-1:0] pid_cand_q2;
  logic signed [      ProdW-1:0] pid_d_q2;

  logic signed [      CtrlW-1:0] pid_u_d;
  logic                          pid_update_en;
  logic        [LimitShiftW-1:0] pid_limit_shifted;
  logic signed [     IntegW-1:0] pid_limit_pos;
  logic signed [     IntegW-1:0] pid_margin_low;
  logic signed [     IntegW-1:0] pid_integ_clamped;
  logic signed [     IntegW-1:0] pid_integ_d;
  logic signed [      ProdW-1:0] pid_dprev_d;
  logic signed [      CtrlW-1:0] pid_u_d_gated;
  logic signed [     IntegW-1:0] pid_integ_q;
  logic signed [      ProdW-1:0] pid_dprev_q;
  logic signed [      CtrlW-1:0] pid_u_q3;

  // Form the three products
  assign pid_p_d = $signed({1'b0, kp_i}) * err_sample_q0_i;
  assign pid_d_d = $signed({1'b0, kd_i}) * err_sample_q0_i;
  assign pid_i_prod = $signed({1'b0, ki_i}) * err_sample_q0_i;

  // Freeze the integrator input
  assign pid_iin_d = integ_freeze_i ? '0 : pid_i_prod;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pid_valid_q1 <= 1'b0;
    end else begin
      pid_valid_q1 <= err_valid_q0_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pid_p_q1   <= '0;
      pid_d_q1   <= '0;
      pid_iin_q1 <= '0;
    end else if (err_valid_q0_i) begin
      pid_p_q1   <= pid_p_d;
      pid_d_q1   <= pid_d_d;
      pid_iin_q1 <= pid_iin_d;
    end
  end

  // Reduce P + D - D_prev + I + I_in to two rows
  // The subtraction is the inverted D_prev plus the carry in of the first row.
  mrt_vloop_csa #(
      .Width(PidSumW)
  ) u_csa_l1 (
      .a_i    (PidSumW'(pid_p_q1)),
      .b_i    (PidSumW'(pid_d_q1)),
      .c_i    (PidSumW'(pid_iin_q1)),
      .carry_i(1'b1),
      .sum_o  (csa_sum_l1),
      .carry_o(csa_carry_l1)
  );

  mrt_vloop_csa #(
      .Width(PidSumW)
  ) u_csa_l2 (
      .a_i    (csa_sum_l1),
      .b_i    (csa_carry_l1),
      .c_i    (~PidSumW'(pid_dprev_q)),
      .carry_i(1'b0),
      .sum_o  (csa_sum_l2),
      .carry_o(csa_carry_l2)
  );

  mrt_vloop_csa #(
      .Width(PidSumW)
  ) u_csa_l3 (
      .a_i    (csa_sum_l2),
      .b_i    (csa_carry_l2),
      .c_i    (PidSumW'(pid_integ_q)),
      .carry_i(1'b0),
      .sum_o  (csa_sum_l3),
      .carry_o(csa_carry_l3)
  );

  // Add the two rows, keep S >>> 8, and form the integrator candidate
  assign pid_unscaled_d = $signed(UnscaledW'((csa_sum_l3 + csa_carry_l3) >> PidFracW));
  assign pid_cand_d = pid_integ_q + IntegW'(pid_iin_q1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pid_valid_q2 <= 1'b0;
    end else begin
      pid_valid_q2 <= pid_valid_q1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pid_unscaled_q2 <= '0;
      pid_cand_q2     <= '0;
      pid_d_q2        <= '0;
    end else if (pid_valid_q1) begin
      pid_unscaled_q2 <= pid_unscaled_d;
      pid_cand_q2     <= pid_cand_d;
      pid_d_q2        <= pid_d_q1;
    end
  end

  // Saturate the output
  always_comb begin
    if (pid_unscaled_q2 > UnscaledW'(CtrlMax)) begin
      pid_u_d = CtrlMax;
    end else if (pid_unscaled_q2 < UnscaledW'(CtrlMin)) begin
      pid_u_d = CtrlMin;
    end else begin
      pid_u_d = pid_unscaled_q2[CtrlW-1:0];
    end
  end

  // Clamp the integrator to the limit
  // The lower bound is tested on candidate + limit, which avoids negating the
  // limit in front of the comparison.
  assign pid_limit_shifted = {int_limit_i, {PidFracW{1'b0}}};
  assign pid_limit_pos     = $signed(IntegW'(pid_limit_shifted));
  assign pid_margin_low    = pid_cand_q2 + pid_limit_pos;

  always_comb begin
    if (pid_cand_q2 > pid_limit_pos) begin
      pid_integ_clamped = pid_limit_pos;
    end else if (pid_margin_low < 0) begin
      pid_integ_clamped = -pid_limit_pos;
    end else begin
      pid_integ_clamped = pid_cand_q2;
    end
  end

  // Update on each sample, clear while the rail is not running
  assign pid_update_en = pid_valid_q2 || !running_i;
  assign pid_u_d_gated = running_i ? pid_u_d : '0;
  assign pid_integ_d   = running_i ? pid_integ_clamped : '0;
  assign pid_dprev_d   = running_i ? pid_d_q2 : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pid_u_q3    <= '0;
      pid_integ_q <= '0;
      pid_dprev_q <= '0;
    end else if (pid_update_en) begin
      pid_u_q3    <= pid_u_d_gated;
      pid_integ_q <= pid_integ_d;
      pid_dprev_q <= pid_dprev_d;
    end
  end

  assign pid_trig_u_q3_o = pid_u_q3;

endmodule
