// Droop detector cover points

module mrt_dpc_droop_cover
  import mrt_dpc_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       active_i,
    input dpc_det_cfg_t               cfg_i,
    input logic                       close_i,
    input dpc_judge_t                 judge_i,
    input dpc_health_t                health_i,
    input logic                       counted,
    input logic                       blank_start,
    input logic                       blanked,
    input logic         [NumLevels-1:0] tripped_q,
    input logic         [LevelW-1:0]  level_q,
    input logic         [LevelW-1:0]  level_d,
    input logic                       open_q,
    input logic                       opening,
    input logic                       returning,
    input logic                       merge_last,
    input logic         [CycleW-1:0]  merge_left_q,
    input logic                       log_valid_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Find a trip inside the merge time
  logic retrip;

  assign retrip = active_i && open_q && level_q == '0 && level_d != '0;

  // Trip of each level
  droop_trip_level_1 : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && level_q < 2'd1 && level_d >= 2'd1);
  droop_trip_level_2 : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && level_q < 2'd2 && level_d >= 2'd2);
  droop_trip_level_3 : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && level_q < 2'd3 && level_d == 2'd3);
  droop_jump_0_to_3 : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && level_q == '0 && level_d == 2'd3);
  droop_release_to_lower : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && level_d != '0 && level_d < level_q);
  droop_slope_trip : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && counted && judge_i.slope_trip && !tripped_q[0]);

  // Blanking
  droop_blank_start : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && blank_start);
  droop_blanked_over : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && blanked && !blank_start && judge_i.valid && judge_i.over[0]);

  // Held at level 0 while the sense is lost or stuck
  droop_held_lost : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && !close_i && health_i.lost && level_q != '0);
  droop_held_stuck : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && !close_i && health_i.stuck && level_q != '0);

  // Events and merging
  droop_event_open : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && opening);
  droop_merge_inside : cover property (@(posedge clk_i) disable iff (!rst_ni) retrip);
  droop_merge_last_cycle : cover property (@(posedge clk_i) disable iff (!rst_ni) retrip && merge_left_q == '0);
  droop_merge_expired : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && !close_i && merge_last);
  droop_open_after_merge : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && opening && log_valid_q);
  droop_close_no_merge : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && !close_i && returning && cfg_i.merge_time == '0);

  // Forced close by a detector commit
  droop_forced_close_tripped : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && close_i && open_q && level_q != '0);
  droop_forced_close_merging : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && close_i && open_q && level_q == '0);

endmodule
