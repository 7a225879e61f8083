// Trim hand-off cover points

module mrt_cal_handoff_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,
    input logic delta_move_i
);

  delta_in_rotation : cover property (@(posedge clk_i) disable iff (!rst_ni) delta_move_i && active_i);
  delta_out_of_rotation : cover property (@(posedge clk_i) disable iff (!rst_ni) delta_move_i && !active_i);

endmodule
