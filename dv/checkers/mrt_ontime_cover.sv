// On-time cover points

module mrt_ontime_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       launch_i,
    input logic [3:0] tap_i,
    input logic       bad_missing_i,
    input logic       bad_early_i
);

  // Each point needs a line of its own, because the coverage data merges
  // points that share a source line.
  logic launch_rise;
  logic launch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_q <= 1'b0;
    end else begin
      launch_q <= launch_i;
    end
  end

  assign launch_rise = launch_i && !launch_q;

  // Fine code at launch
  fine_code_00 : cover property (@(posedge clk_i) disable iff (!rst_ni) launch_rise && (tap_i == 4'd0));
  fine_code_01 : cover property (@(posedge clk_i) disable iff (!rst_ni) launch_rise && (tap_i == 4'd1));
  fine_code_02 : cover property (@(posedge clk_i) disable iff (!rst_ni) launch_rise && (tap_i == 4'd2));
  fine_code_03 : cover property (@(posedge clk_i) disable iff (!rst_ni) launch_rise && (tap_i == 4'd3));
  fine_code_04 : cover property (@(posedge clk_i) disable iff (!rst_ni) launch_rise && (tap_i == 4'd4));
  fine_code_05 : cover property (@(posedge clk_i) disable iff (!rst_ni) launch_rise && (tap_i == 4'd5));
  fine_code_06 : cover property (@(posedge clk_i) disable iff (!rst_ni) launch_rise && (tap_i == 4'd6));
  fine_code_07 : cover property (@(posedge clk_i) disable iff (!rst_ni) launch_rise && (tap_i == 4'd7));
  fine_code_08 : cover property (@(posedge clk_i) disable iff (!rst_ni) launch_rise && (tap_i == 4'd8));
  fine_code_09 : cover property (@(posedge clk_i) disable iff (!rst_ni) launch_rise && (tap_i == 4'd9));
  fine_code_10 : cover property (@(posedge clk_i) disable iff (!rst_ni) launch_rise && (tap_i == 4'd10));
  fine_code_11 : cover property (@(posedge clk_i) disable iff (!rst_ni) launch_rise && (tap_i == 4'd11));
  fine_code_12 : cover property (@(posedge clk_i) disable iff (!rst_ni) launch_rise && (tap_i == 4'd12));
  fine_code_13 : cover property (@(posedge clk_i) disable iff (!rst_ni) launch_rise && (tap_i == 4'd13));
  fine_code_14 : cover property (@(posedge clk_i) disable iff (!rst_ni) launch_rise && (tap_i == 4'd14));
  fine_code_15 : cover property (@(posedge clk_i) disable iff (!rst_ni) launch_rise && (tap_i == 4'd15));

  // Bad end of pulse
  eop_missing : cover property (@(posedge clk_i) disable iff (!rst_ni) bad_missing_i);
  eop_early : cover property (@(posedge clk_i) disable iff (!rst_ni) bad_early_i);

endmodule
