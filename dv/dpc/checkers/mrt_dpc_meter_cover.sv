// Power meter cover points, one domain

module mrt_dpc_meter_cover
  import mrt_dpc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic stale_q,
    input logic lost_q,
    input logic returned_q,
    input logic cur_rise_q
);

  // Telemetry watchdog
  meter_telem_lost : cover property (@(posedge clk_i) disable iff (!rst_ni) lost_q);
  meter_telem_returned : cover property (@(posedge clk_i) disable iff (!rst_ni) returned_q);
  meter_stale_cleared : cover property (@(posedge clk_i) disable iff (!rst_ni) clear_i && stale_q);

  // Domain current trip
  meter_cur_trip : cover property (@(posedge clk_i) disable iff (!rst_ni) cur_rise_q);

endmodule
