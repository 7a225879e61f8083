// Voltage loop synthetic ramp

module mrt_vloop_ramp
  import mrt_pkg::*;
#(
    parameter int unsigned Ramp1GainW  = 16,
    parameter int unsigned Ramp1LeakW  = 4,
    parameter int unsigned Ramp2SlopeW = 16,
    parameter int unsigned Ramp2LevelW = 16
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          running_i,
    input  logic                          trigger_i,
    input  logic        [  NumPhases-1:0] pulse_on_i,
    input  logic        [  NumPhases-1:0] phase_active_i,
    input  logic        [       VinW-1:0] vin_avg_i,
    input  logic        [       RefW-1:0] ref_code_i,
    input  logic        [ Ramp1GainW-1:0] ramp1_gain_i,
    input  logic        [ Ramp1LeakW-1:0] ramp1_leak_i,
    input  logic signed [Ramp2LevelW-1:0] ramp2_start_i,
    input  logic        [Ramp2SlopeW-1:0] ramp2_slope_i,
    input  logic signed [Ramp2LevelW-1:0] ramp2_floor_i,
    output logic signed [      RampW-1:0] ramp_trig_ramp_q4_o
);

  localparam int unsigned PhaseCountW = PhaseIdxW + 1;
  localparam int unsigned RefShift = 3;
  localparam int unsigned SlopeSrcW = PhaseCountW + VinW + 1;
  localparam int unsigned Ramp1SumW = Ramp1AccW + 2;
  localparam int unsigned Ramp1Shift = Ramp1AccW - CtrlW;
  localparam int unsigned Ramp2FracW = 8;
  localparam logic signed [Ramp1AccW-1:0] Ramp1Max = {1'b0, {(Ramp1AccW - 1) {1'b1}}};
  localparam logic signed [Ramp1AccW-1:0] Ramp1Min = {1'b1, {(Ramp1AccW - 1) {1'b0}}};

  logic        [     PhaseCountW-1:0] ramp_on_count;
  logic        [     PhaseCountW-1:0] ramp_active_count;
  logic        [PhaseCountW+VinW-1:0] ramp_rise;
  logic        [            RefW-1:0] ramp_ref_scaled;
  logic        [PhaseCountW+RefW-1:0] ramp_fall;
  logic signed [       SlopeSrcW-1:0] ramp_slope_d;
  logic signed [       SlopeSrcW-1:0] ramp_slope_q1;
  logic signed [       Ramp1AccW-1:0] ramp1_prod_d;
  logic signed [       Ramp1AccW-1:0] ramp1_prod_q2;
  logic signed [       Ramp1AccW-1:0] ramp1_shifted;
  logic signed [       Ramp1AccW-1:0] ramp1_leak;
  logic signed [       Ramp1SumW-1:0] ramp1_sum;
  logic signed [       Ramp1AccW-1:0] ramp1_acc_d;
  logic signed [       Ramp1AccW-1:0] ramp1_acc_q3;
  logic signed [       Ramp2AccW-1:0] ramp2_start_level;
  logic signed [       Ramp2AccW-1:0] ramp2_floor_level;
  logic signed [       Ramp2AccW-1:0] ramp2_fallen;
  logic signed [       Ramp2AccW-1:0] ramp2_acc_d;
  logic signed [       Ramp2AccW-1:0] ramp2_acc_q3;
  logic signed [           RampW-1:0] ramp_sum_d;
  logic signed [           RampW-1:0] ramp_sum_q4;

  // Count the phases on and active
  always_comb begin
    ramp_on_count = '0;
    ramp_active_count = '0;
    for (int phase = 0; phase < NumPhases; phase++) begin
      ramp_on_count = ramp_on_count + PhaseCountW'(pulse_on_i[phase]);
      ramp_active_count = ramp_active_count + PhaseCountW'(phase_active_i[phase]);
    end
  end

  // Form the ripple slope s(t)
  assign ramp_rise       = ramp_on_count * vin_avg_i;
  assign ramp_ref_scaled = ref_code_i >> RefShift;
  assign ramp_fall       = ramp_active_count * ramp_ref_scaled;
  assign ramp_slope_d    = $signed({1'b0, ramp_rise}) - $signed(SlopeSrcW'(ramp_fall));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ramp_slope_q1 <= '0;
    end else begin
      ramp_slope_q1 <= ramp_slope_d;
    end
  end

  // Scale the slope by the gain
  // Only 32 bits of the product are kept, which is exact because GAIN is below
  // 2^16 and s lies between -8 x 511 and 8 x 4095.
  assign ramp1_prod_d = Ramp1AccW'($signed({1'b0, ramp1_gain_i}) * ramp_slope_q1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ramp1_prod_q2 <= '0;
    end else begin
      ramp1_prod_q2 <= ramp1_prod_d;
    end
  end

  // Accumulate term one with leak and saturation
  assign ramp1_shifted = ramp1_acc_q3 >>> ramp1_leak_i;
  assign ramp1_leak = (ramp1_leak_i == '0) ? '0 : ramp1_shifted;
  assign ramp1_sum = Ramp1SumW'(ramp1_acc_q3) + Ramp1SumW'(ramp1_prod_q2) - Ramp1SumW'(ramp1_leak);

  always_comb begin
    if (!running_i) begin
      ramp1_acc_d = '0;
    end else if (ramp1_sum > Ramp1SumW'(Ramp1Max)) begin
      ramp1_acc_d = Ramp1Max;
    end else if (ramp1_sum < Ramp1SumW'(Ramp1Min)) begin
      ramp1_acc_d = Ramp1Min;
    end else begin
      ramp1_acc_d = Ramp1AccW'(ramp1_sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ramp1_acc_q3 <= '0;
    end else begin
      ramp1_acc_q3 <= ramp1_acc_d;
    end
  end

  // Restart term two at a trigger, else fall to the floor
  assign ramp2_start_level = Ramp2AccW'($signed({ramp2_start_i, {Ramp2FracW{1'b0}}}));
  assign ramp2_floor_level = Ramp2AccW'($signed({ramp2_floor_i, {Ramp2FracW{1'b0}}}));
  assign ramp2_fallen      = ramp2_acc_q3 - $signed(Ramp2AccW'(ramp2_slope_i));

  always_comb begin
    if (!running_i) begin
      ramp2_acc_d = ramp2_floor_level;
    end else if (trigger_i) begin
      ramp2_acc_d = ramp2_start_level;
    end else if (ramp2_fallen < ramp2_floor_level) begin
      ramp2_acc_d = ramp2_floor_level;
    end else begin
      ramp2_acc_d = ramp2_fallen;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ramp2_acc_q3 <= '0;
    end else begin
      ramp2_acc_q3 <= ramp2_acc_d;
    end
  end

  // Register the ramp sum
  assign ramp_sum_d = RampW'(ramp1_acc_q3 >>> Ramp1Shift) + RampW'(ramp2_acc_q3 >>> Ramp2FracW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ramp_sum_q4 <= '0;
    end else begin
      ramp_sum_q4 <= ramp_sum_d;
    end
  end

  assign ramp_trig_ramp_q4_o = ramp_sum_q4;

endmodule
