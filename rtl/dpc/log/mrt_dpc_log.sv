// Event log

module mrt_dpc_log
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumSources = 29
) (
    input logic clk_i,
    input logic rst_ni,

    input dpc_log_req_t [NumSources-1:0] all_log_req_i,
    input logic                          regs_log_pop_i,

    output dpc_log_entry_t                 log_regs_head_o,
    output logic           [LogLevelW-1:0] log_regs_count_o,
    output logic           [    DropW-1:0] log_regs_drops_o,
    output logic                           log_regs_pushed_o,
    output logic                           log_regs_dropped_o
);

  localparam int unsigned PtrW = $clog2(LogDepth);
  localparam int unsigned RankW = $clog2(NumSources + 1);
  localparam int unsigned CmpW = (RankW > LogLevelW) ? RankW : LogLevelW;
  localparam int unsigned DropSumW = DropW + 1;

  logic           [NumSources-1:0]            log_valid;
  logic           [NumSources-1:0][RankW-1:0] log_rank;
  logic           [     RankW-1:0]            log_requests;
  logic                                       log_pop;
  logic           [ LogLevelW-1:0]            log_room;
  logic           [ LogLevelW-1:0]            log_written;
  logic           [     RankW-1:0]            log_lost;
  logic           [  LogDepth-1:0]            log_slot_write;
  dpc_log_entry_t [  LogDepth-1:0]            log_slot_entry;
  dpc_log_entry_t [  LogDepth-1:0]            log_entry_q;
  logic           [      PtrW-1:0]            log_head_q;
  logic           [      PtrW-1:0]            log_head_d;
  logic           [      PtrW-1:0]            log_tail;
  logic           [ LogLevelW-1:0]            log_count_q;
  logic           [ LogLevelW-1:0]            log_count_d;
  logic                                       log_count_update;
  logic           [     DropW-1:0]            log_drops_q;
  logic           [  DropSumW-1:0]            log_drops_sum;
  logic                                       log_pushed_q;
  logic                                       log_dropped_q;

  // Rank each request among the valid ones below it
  for (genvar source = 0; source < NumSources; source++) begin : g_valid
    assign log_valid[source] = all_log_req_i[source].valid;
  end

  always_comb begin
    for (int source = 0; source < NumSources; source++) begin
      log_rank[source] = '0;
      for (int lower = 0; lower < source; lower++) begin
        log_rank[source] = log_rank[source] + RankW'(log_valid[lower]);
      end
    end
    log_requests = log_rank[NumSources-1] + RankW'(log_valid[NumSources-1]);
  end

  // Pop first, then fill the room in source order
  assign log_pop = regs_log_pop_i & (log_count_q != '0);
  assign log_room = LogLevelW'(LogDepth) - log_count_q + LogLevelW'(log_pop);
  assign log_written = (CmpW'(log_requests) > CmpW'(log_room)) ? log_room :
      LogLevelW'(log_requests);
  assign log_lost = log_requests - RankW'(log_written);

  assign log_tail = log_head_q + PtrW'(log_count_q);

  // Steer the accepted requests to their slots
  always_comb begin
    logic [PtrW-1:0] offset;
    log_slot_write = '0;
    log_slot_entry = '0;
    for (int slot = 0; slot < LogDepth; slot++) begin
      offset = PtrW'(slot) - log_tail;
      for (int source = 0; source < NumSources; source++) begin
        if (log_valid[source] && CmpW'(log_rank[source]) == CmpW'(offset) &&
            CmpW'(offset) < CmpW'(log_written)) begin
          log_slot_write[slot] = 1'b1;
          log_slot_entry[slot] = log_slot_entry[slot] | all_log_req_i[source].entry;
        end
      end
    end
  end

  // Store entries
  for (genvar slot = 0; slot < LogDepth; slot++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        log_entry_q[slot] <= '0;
      end else if (log_slot_write[slot]) begin
        log_entry_q[slot] <= log_slot_entry[slot];
      end
    end
  end

  // Move the head and the count
  assign log_head_d = log_head_q + PtrW'(log_pop);
  assign log_count_d = log_count_q - LogLevelW'(log_pop) + log_written;
  assign log_count_update = log_pop | (log_written != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_head_q  <= '0;
      log_count_q <= '0;
    end else if (log_count_update) begin
      log_head_q  <= log_head_d;
      log_count_q <= log_count_d;
    end
  end

  // Count drops, saturating
  assign log_drops_sum = DropSumW'(log_drops_q) + DropSumW'(log_lost);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_drops_q <= '0;
    end else if (log_lost != '0) begin
      log_drops_q <= (log_drops_sum > DropSumW'({DropW{1'b1}})) ? '1 : DropW'(log_drops_sum);
    end
  end

  // Strobes for the interrupt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_pushed_q  <= 1'b0;
      log_dropped_q <= 1'b0;
    end else begin
      log_pushed_q  <= log_written != '0;
      log_dropped_q <= log_lost != '0;
    end
  end

  assign log_regs_head_o = (log_count_q != '0) ? log_entry_q[log_head_q] : '0;
  assign log_regs_count_o = log_count_q;
  assign log_regs_drops_o = log_drops_q;
  assign log_regs_pushed_o = log_pushed_q;
  assign log_regs_dropped_o = log_dropped_q;

endmodule
