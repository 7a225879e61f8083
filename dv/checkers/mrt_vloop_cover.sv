// Voltage loop cover points

module mrt_vloop_cover
  import mrt_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   boost_i,
    input logic                   boost_armed_i,
    input logic                   sample_valid_i,
    input logic                   trigger_i,
    input logic                   regulate_i,
    input logic                   rise_over_i,
    input logic signed [  ErrW:0] err_i,
    input logic        [ErrW-2:0] boost_on_i
);

  logic boost_q;
  logic boost_armed_q;
  logic above_on;
  logic held_unarmed;
  logic [2:0] trigger_past_q;
  logic loop_saturated;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boost_q        <= 1'b0;
      boost_armed_q  <= 1'b1;
      trigger_past_q <= '0;
    end else begin
      boost_q        <= boost_i;
      boost_armed_q  <= boost_armed_i;
      trigger_past_q <= {trigger_past_q[1:0], trigger_i};
    end
  end

  assign loop_saturated = trigger_i && trigger_past_q[2] && regulate_i;

  assign above_on       = err_i > $signed({2'b00, boost_on_i});
  assign held_unarmed   = sample_valid_i && above_on && !boost_i && !boost_armed_i;

  boost_entry : cover property (@(posedge clk_i) disable iff (!rst_ni) boost_i && !boost_q);
  boost_exit : cover property (@(posedge clk_i) disable iff (!rst_ni) !boost_i && boost_q);

  // Arming
  boost_rearmed : cover property (@(posedge clk_i) disable iff (!rst_ni) boost_armed_i && !boost_armed_q);
  boost_held_unarmed : cover property (@(posedge clk_i) disable iff (!rst_ni) held_unarmed);

  // Saturated loop
  boost_saturated_disarm : cover property (@(posedge clk_i) disable iff (!rst_ni) loop_saturated && boost_armed_i);
  boost_rise_disarm : cover property (@(posedge clk_i) disable iff (!rst_ni) sample_valid_i && rise_over_i && boost_armed_i);
  boost_saturated_under_boost : cover property (@(posedge clk_i) disable iff (!rst_ni) loop_saturated && boost_i);

endmodule
