// Cycle count and microsecond tick

module mrt_dpc_regs_time
  import mrt_dpc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic      [TickDivW-1:0] regs_time_div_i,
    output dpc_time_t                regs_all_time_o
);

  logic [   TimeW-1:0] time_now_q;
  logic [TickDivW-1:0] time_div_q;
  logic                time_wrap;
  logic                time_tick_q;

  // Count cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_now_q <= '0;
    end else begin
      time_now_q <= time_now_q + 1'b1;
    end
  end

  // Divide to the tick, a count above a lowered divider wraps at once
  assign time_wrap = time_div_q >= regs_time_div_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_div_q  <= '0;
      time_tick_q <= 1'b0;
    end else begin
      time_div_q  <= time_wrap ? '0 : time_div_q + 1'b1;
      time_tick_q <= time_wrap;
    end
  end

  assign regs_all_time_o.now = time_now_q;
  assign regs_all_time_o.us_tick = time_tick_q;

endmodule
