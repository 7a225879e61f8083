// Throttle arbiter cover points, one domain

module mrt_dpc_throttle_cover
  import mrt_dpc_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      active_i,
    input dpc_thr_cfg_t              cfg_i,
    input logic         [LevelW-1:0] force_i,
    input logic         [LevelW-1:0] droop_level_i,
    input dpc_health_t               health_i,
    input logic                      stale_i,
    input logic                      cur_trip_i,
    input logic                      pkg_trip_i,
    input logic                      floor_i,
    input logic         [LevelW-1:0] request,
    input logic         [LevelW-1:0] level_q,
    input logic         [CycleW-1:0] hold_q,
    input logic         [CycleW-1:0] release_q,
    input logic                      reach,
    input logic                      step
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Find a release step that is due in this cycle
  logic [CycleW:0] release_next;
  logic            step_due;

  assign release_next = {1'b0, release_q} + 1'b1;
  assign step_due = hold_q == '0 && release_next >= {1'b0, cfg_i.release_time};

  // Action map of each detector level
  thr_action_level_1 : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && droop_level_i == 2'd1 && cfg_i.action[0].level != '0);
  thr_action_level_2 : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && droop_level_i == 2'd2 && cfg_i.action[1].level != '0);
  thr_action_level_3 : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && droop_level_i == 2'd3 && cfg_i.action[2].level != '0);
  thr_action_boost : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && droop_level_i != '0 && cfg_i.action[droop_level_i-1].boost);
  thr_action_prochot : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && droop_level_i != '0 && cfg_i.action[droop_level_i-1].prochot);

  // Trip, force, stale and blind requests
  thr_pkg_trip_level : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && pkg_trip_i && cfg_i.pkg_trip_level != '0);
  thr_pkg_trip_prochot : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && pkg_trip_i && cfg_i.pkg_trip_prochot);
  thr_cur_trip_level : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && cur_trip_i && !stale_i && cfg_i.cur_trip_level != '0);
  thr_cur_trip_prochot : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && cur_trip_i && !stale_i && cfg_i.cur_trip_prochot);
  thr_force : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && force_i != '0 && force_i == request);
  thr_stale_level : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && stale_i && cfg_i.stale_level != '0);
  thr_blind_lost : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && health_i.lost && cfg_i.blind_level != '0);
  thr_blind_stuck : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && health_i.stuck && cfg_i.blind_level != '0);
  thr_floor_prochot : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && floor_i);

  // Rise, hold and release of the output
  thr_rise_two_levels : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && reach && {1'b0, request} >= {1'b0, level_q} + 3'd2);
  thr_hold : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && !reach && hold_q != '0);
  thr_release_step : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && step);
  thr_release_step_zero_time : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && step && cfg_i.release_time == '0);
  thr_release_step_stopped : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && reach && level_q != '0 && request == level_q && release_q != '0 && step_due);

endmodule
