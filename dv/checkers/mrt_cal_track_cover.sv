// Replica tracking cover points

module mrt_cal_track_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic step_up_i,
    input logic step_down_i
);

  replica_step_up : cover property (@(posedge clk_i) disable iff (!rst_ni) step_up_i);
  replica_step_down : cover property (@(posedge clk_i) disable iff (!rst_ni) step_down_i);

endmodule
