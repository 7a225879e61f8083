// DPC event log checker

module mrt_dpc_log_chk
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumSources = 29
) (
    input logic clk_i,
    input logic rst_ni,

    input dpc_log_req_t [NumSources-1:0] all_log_req_i,
    input logic                          regs_log_pop_i,

    input dpc_log_entry_t                 log_regs_head_o,
    input logic           [LogLevelW-1:0] log_regs_count_o,
    input logic           [    DropW-1:0] log_regs_drops_o,
    input logic                           log_regs_pushed_o,
    input logic                           log_regs_dropped_o
);

  localparam int unsigned CountW = 8;
  localparam int unsigned SeqW = 32;

  logic                          chk_active_q;
  logic           [  CountW-1:0] chk_requests;
  logic                          chk_pop;
  logic           [  CountW-1:0] chk_room;
  logic           [  CountW-1:0] chk_written;
  logic           [  CountW-1:0] chk_lost;
  logic           [    SeqW-1:0] chk_pushes_q;
  logic           [    SeqW-1:0] chk_pops_q;
  logic           [     DropW:0] chk_drops_sum;
  logic           [   DropW-1:0] chk_drops_q;
  dpc_log_entry_t [LogDepth-1:0] chk_fifo_q;
  dpc_log_entry_t [LogDepth-1:0] chk_fifo_d;
  logic           [    SeqW-1:0] chk_level;
  dpc_log_entry_t                chk_head;

  // Track reset as data so that the properties sample no reset pin
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_active_q <= 1'b0;
    end else begin
      chk_active_q <= 1'b1;
    end
  end

  // Count the requests and the room after a pop
  always_comb begin
    chk_requests = '0;
    for (int source = 0; source < NumSources; source++) begin
      chk_requests = chk_requests + CountW'(all_log_req_i[source].valid);
    end
  end

  assign chk_level = chk_pushes_q - chk_pops_q;
  assign chk_pop = regs_log_pop_i && chk_level != '0;
  assign chk_room = CountW'(LogDepth) - CountW'(chk_level) + CountW'(chk_pop);
  assign chk_written = (chk_requests < chk_room) ? chk_requests : chk_room;
  assign chk_lost = chk_requests - chk_written;

  // Model the queue oldest first: shift out a pop, then append in source order
  always_comb begin
    int unsigned fill;
    chk_fifo_d = chk_fifo_q;
    fill = chk_level;
    if (chk_pop) begin
      for (int slot = 0; slot < LogDepth - 1; slot++) begin
        chk_fifo_d[slot] = chk_fifo_q[slot+1];
      end
      chk_fifo_d[LogDepth-1] = '0;
      fill = fill - 1;
    end
    for (int source = 0; source < NumSources; source++) begin
      if (all_log_req_i[source].valid && fill < LogDepth) begin
        chk_fifo_d[fill] = all_log_req_i[source].entry;
        fill = fill + 1;
      end
    end
  end

  assign chk_drops_sum = {1'b0, chk_drops_q} + (DropW + 1)'(chk_lost);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_pushes_q <= '0;
      chk_pops_q   <= '0;
      chk_drops_q  <= '0;
      chk_fifo_q   <= '0;
    end else begin
      chk_pushes_q <= chk_pushes_q + SeqW'(chk_written);
      chk_pops_q   <= chk_pops_q + SeqW'(chk_pop);
      chk_drops_q  <= chk_drops_sum[DropW] ? '1 : chk_drops_sum[DropW-1:0];
      chk_fifo_q   <= chk_fifo_d;
    end
  end

  assign chk_head = (chk_level != '0) ? chk_fifo_q[0] : '0;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || !chk_active_q);

  // Level and capacity
  a_count_pushes_less_pops :
  assert property (32'(log_regs_count_o) == chk_level)
  else $error("log count %0d, pushes less pops %0d", log_regs_count_o, chk_level);

  a_count_bounded :
  assert property (log_regs_count_o <= LogLevelW'(LogDepth))
  else $error("log count over its depth");

  // Order and content
  a_head_in_order :
  assert property (log_regs_head_o == chk_head)
  else $error("log head is not the oldest entry in request order");

  // Drops
  a_drop_only_when_full :
  assert property (log_regs_dropped_o |-> log_regs_count_o == LogLevelW'(LogDepth))
  else $error("request dropped while the log had room");

  a_drop_count :
  assert property (log_regs_drops_o == chk_drops_q)
  else $error("drop count differs from the dropped requests");

  // Strobes
  a_pushed_strobe :
  assert property (log_regs_pushed_o == $past(chk_written != '0))
  else $error("push strobe without a write, or a write without it");

  a_dropped_strobe :
  assert property (log_regs_dropped_o == $past(chk_lost != '0))
  else $error("drop strobe without a drop, or a drop without it");

endmodule
