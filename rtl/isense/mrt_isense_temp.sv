// Input voltage and temperature telemetry

module mrt_isense_temp
  import mrt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Samplers
    input logic                    vin_valid_i,
    input logic        [ VinW-1:0] vin_sample_i,
    input logic                    temp_valid_i,
    input logic signed [TempW-1:0] temp_sample_i,

    // Over-temperature limits and peak clear
    input logic [TempW-1:0] ot_limit_i,
    input logic [TempW-1:0] ot_hysteresis_i,
    input logic             peak_clear_i,

    // Telemetry and flags
    output logic [ VinW-1:0] vin_o,
    output logic [TempW-1:0] temp_o,
    output logic [TempW-1:0] temp_peak_o,
    output logic             ot_o,
    output logic             ot_clear_o
);

  logic        [ VinW-1:0] vin_q1;
  logic signed [TempW-1:0] temp_q1;
  logic                    temp_new_q1;
  logic signed [  TempW:0] temp_limit;
  logic signed [  TempW:0] temp_release;
  logic                    temp_over;
  logic                    temp_under;
  logic                    ot_q2;
  logic                    ot_clear_q2;
  logic signed [TempW-1:0] temp_peak_q2;

  // Register the samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vin_q1 <= '0;
    end else if (vin_valid_i) begin
      vin_q1 <= vin_sample_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      temp_q1 <= '0;
    end else if (temp_valid_i) begin
      temp_q1 <= temp_sample_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      temp_new_q1 <= 1'b0;
    end else begin
      temp_new_q1 <= temp_valid_i;
    end
  end

  // Compare with LIMIT and LIMIT - HYSTERESIS, both unsigned fields
  assign temp_limit = $signed({1'b0, ot_limit_i});
  assign temp_release = temp_limit - $signed({1'b0, ot_hysteresis_i});
  assign temp_over = (TempW + 1)'(temp_q1) > temp_limit;
  assign temp_under = (TempW + 1)'(temp_q1) < temp_release;

  // Over-temperature sets above the limit and clears below the release point
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ot_q2       <= 1'b0;
      ot_clear_q2 <= 1'b0;
    end else if (temp_new_q1) begin
      ot_q2       <= temp_over | (ot_q2 & ~temp_under);
      ot_clear_q2 <= temp_under;
    end
  end

  // Peak follows the sample in the cycle it first shows, a clear takes the sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      temp_peak_q2 <= '0;
    end else if (peak_clear_i || (temp_new_q1 && temp_q1 > temp_peak_q2)) begin
      temp_peak_q2 <= temp_q1;
    end
  end

  assign vin_o = vin_q1;
  assign temp_o = temp_q1;
  assign temp_peak_o = temp_peak_q2;
  assign ot_o = ot_q2;
  assign ot_clear_o = ot_clear_q2;

endmodule
