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

  // Cause and domain that the source table gives each index
  function automatic dpc_cause_e chk_cause(int unsigned source);
    if (source == NumSources - 1) begin
      return CAUSE_PKG_POWER;
    end
    case (source % SrcPerDomain)
      SrcDroop: return CAUSE_DROOP;
      SrcSenseLost: return CAUSE_SENSE_LOST;
      SrcSenseStuck: return CAUSE_SENSE_STUCK;
      SrcTelemLost: return CAUSE_TELEM_LOST;
      SrcTelemReturned: return CAUSE_TELEM_RETURNED;
      SrcDomCurrent: return CAUSE_DOM_CURRENT;
      default: return CAUSE_CAP_FLOOR;
    endcase
  endfunction

  function automatic logic [DomainIdxW-1:0] chk_domain(int unsigned source);
    return (source == NumSources - 1) ? '0 : DomainIdxW'(source / SrcPerDomain);
  endfunction

  function automatic logic chk_is_droop(int unsigned source);
    return source != NumSources - 1 && source % SrcPerDomain == SrcDroop;
  endfunction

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
  logic           [   TimeW-1:0] chk_now;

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

  // Take the time stamp of the lowest valid request that is not a droop event
  always_comb begin
    chk_now = '0;
    for (int source = NumSources - 1; source >= 0; source--) begin
      if (all_log_req_i[source].valid && !chk_is_droop(source)) begin
        chk_now = all_log_req_i[source].entry.time_stamp;
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || !chk_active_q);

  // Inputs: the log keeps only the time stamp and the droop fields of a request
  for (genvar source = 0; source < NumSources; source++) begin : g_input
    a_input_cause_domain :
    assert property (all_log_req_i[source].valid |->
        all_log_req_i[source].entry.cause == chk_cause(source) &&
        all_log_req_i[source].entry.domain == chk_domain(source))
    else $error("log request %0d has a cause or domain other than its source's", source);

    if (!chk_is_droop(source)) begin : g_plain
      a_input_plain_fields :
      assert property (all_log_req_i[source].valid |->
          all_log_req_i[source].entry.duration == '0 &&
          all_log_req_i[source].entry.level == '0 &&
          all_log_req_i[source].entry.deficit == '0 &&
          all_log_req_i[source].entry.time_stamp == chk_now)
      else $error("log request %0d has a field other than 0 or a time stamp other than the cycle's",
                  source);
    end
  end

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
