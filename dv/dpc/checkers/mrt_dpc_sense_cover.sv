// Sense unit cover points

module mrt_dpc_sense_cover
  import mrt_dpc_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     active_i,
    input dpc_det_cfg_t             cfg_i,
    input logic                     meter_stale_i,
    input logic                     valid_q1,
    input logic         [VoltW-1:0] volt_q1,
    input logic                     slope_trip,
    input logic                     ref_step,
    input logic                     stuck_d,
    input dpc_health_t              health_q_o,
    input dpc_log_req_t             log_lost_o,
    input dpc_log_req_t             log_stuck_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Keep the marks of the cycle before
  dpc_health_t health_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      health_q <= '0;
    end else begin
      health_q <= health_q_o;
    end
  end

  // Find the sample that sets the stuck mark
  logic stuck_set;

  assign stuck_set = active_i && valid_q1 && stuck_d && !health_q_o.stuck;

  // Slope trip over each span
  sense_slope_span_1 : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && valid_q1 && slope_trip && cfg_i.slope_span == SPAN_1);
  sense_slope_span_2 : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && valid_q1 && slope_trip && cfg_i.slope_span == SPAN_2);
  sense_slope_span_4 : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && valid_q1 && slope_trip && cfg_i.slope_span == SPAN_4);
  sense_slope_span_8 : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && valid_q1 && slope_trip && cfg_i.slope_span == SPAN_8);
  sense_ref_step : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && valid_q1 && ref_step);

  // Lost and stuck marks
  sense_lost : cover property (@(posedge clk_i) disable iff (!rst_ni) log_lost_o.valid);
  sense_lost_at_expiry : cover property (@(posedge clk_i) disable iff (!rst_ni) log_lost_o.valid && valid_q1);
  sense_lost_released : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && health_q.lost && !health_q_o.lost);
  sense_stuck_high : cover property (@(posedge clk_i) disable iff (!rst_ni) stuck_set && volt_q1 == VoltMax);
  sense_stuck_low : cover property (@(posedge clk_i) disable iff (!rst_ni) stuck_set && volt_q1 == '0);
  sense_stuck_released : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && health_q.stuck && !health_q_o.stuck);
  sense_mark_dropped : cover property (@(posedge clk_i) disable iff (!rst_ni) !active_i && (health_q_o.lost || health_q_o.stuck));

  // Load line on the programmed current while the telemetry is stale
  sense_stale_load_line : cover property (@(posedge clk_i) disable iff (!rst_ni) active_i && meter_stale_i && cfg_i.rll != '0 && cfg_i.stale_current != '0);

endmodule
