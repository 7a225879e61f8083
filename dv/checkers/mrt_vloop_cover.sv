// Voltage loop cover points

module mrt_vloop_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic boost_i,
    input logic boost_armed_i,
    input logic sample_valid_i,
    input logic above_on_i
);

  logic boost_q;
  logic boost_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boost_q       <= 1'b0;
      boost_armed_q <= 1'b1;
    end else begin
      boost_q       <= boost_i;
      boost_armed_q <= boost_armed_i;
    end
  end

  boost_entry : cover property (@(posedge clk_i) disable iff (!rst_ni) boost_i && !boost_q);
  boost_exit : cover property (@(posedge clk_i) disable iff (!rst_ni) !boost_i && boost_q);

  // Arming
  boost_rearmed : cover property (@(posedge clk_i) disable iff (!rst_ni) boost_armed_i && !boost_armed_q);
  boost_held_unarmed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  sample_valid_i && above_on_i && !boost_i && !boost_armed_i);

endmodule
