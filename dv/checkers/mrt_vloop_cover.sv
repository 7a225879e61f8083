// Voltage loop cover points

module mrt_vloop_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic boost_i
);

  logic boost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boost_q <= 1'b0;
    end else begin
      boost_q <= boost_i;
    end
  end

  boost_entry : cover property (@(posedge clk_i) disable iff (!rst_ni) boost_i && !boost_q);
  boost_exit : cover property (@(posedge clk_i) disable iff (!rst_ni) !boost_i && boost_q);

endmodule
