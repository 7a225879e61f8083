// Event log cover points

module mrt_dpc_log_cover
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumSources = 29,
    parameter int unsigned RankW      = $clog2(NumSources + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 regs_log_pop_i,
    input logic [LogLevelW-1:0] log_count_q,
    input logic [    RankW-1:0] log_requests,
    input logic [LogLevelW-1:0] log_written,
    input logic [    RankW-1:0] log_lost
);

  // Fill and drop
  event_log_full : cover property (@(posedge clk_i) disable iff (!rst_ni) log_count_q == LogLevelW'(LogDepth));
  event_log_drop : cover property (@(posedge clk_i) disable iff (!rst_ni) log_lost != '0);
  event_log_drop_some_written : cover property (@(posedge clk_i) disable iff (!rst_ni) log_lost != '0 && log_written != '0);
  event_log_pop_frees_room : cover property (@(posedge clk_i) disable iff (!rst_ni) regs_log_pop_i && log_count_q == LogLevelW'(LogDepth) && log_requests != '0);

  // Several writes in one cycle, and a pop of an empty log
  event_log_multi_write : cover property (@(posedge clk_i) disable iff (!rst_ni) log_written >= LogLevelW'(2));
  event_log_pop_empty : cover property (@(posedge clk_i) disable iff (!rst_ni) regs_log_pop_i && log_count_q == '0);

endmodule
