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

  localparam int unsigned NumDomains = (NumSources - 1) / SrcPerDomain;
  localparam int unsigned PtrW = $clog2(LogDepth);
  localparam int unsigned RankW = $clog2(NumSources + 1);
  localparam int unsigned CmpW = (RankW > LogLevelW) ? RankW : LogLevelW;
  localparam int unsigned DropSumW = DropW + 1;

  // Cause of each source index
  function automatic dpc_cause_e source_cause(int unsigned source);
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

  // Domain of each source index, 0 for the package trip
  function automatic logic [DomainIdxW-1:0] source_domain(int unsigned source);
    if (source == NumSources - 1) begin
      return '0;
    end
    return DomainIdxW'(source / SrcPerDomain);
  endfunction

  logic           [NumSources-1:0]                 log_valid;
  logic           [NumSources-1:0]                 log_plain;
  logic           [NumSources-1:0][     RankW-1:0] log_rank;
  logic           [NumSources-1:0]                 log_accept;
  logic           [NumSources-1:0][      PtrW-1:0] log_place;
  logic           [     RankW-1:0]                 log_requests;
  logic                                            log_pop;
  logic           [ LogLevelW-1:0]                 log_room;
  logic           [ LogLevelW-1:0]                 log_written;
  logic           [     RankW-1:0]                 log_lost;
  logic           [     TimeW-1:0]                 log_now;
  logic           [  LogDepth-1:0][NumSources-1:0] log_hit;
  logic           [  LogDepth-1:0]                 log_slot_write;
  logic           [  LogDepth-1:0]                 log_slot_plain;
  logic           [  LogDepth-1:0][NumDomains-1:0] log_slot_droop;
  dpc_log_entry_t [  LogDepth-1:0]                 log_slot_entry;
  dpc_log_entry_t [  LogDepth-1:0]                 log_entry_q;
  logic           [      PtrW-1:0]                 log_head_q;
  logic           [      PtrW-1:0]                 log_head_d;
  logic           [      PtrW-1:0]                 log_tail;
  logic           [ LogLevelW-1:0]                 log_count_q;
  logic           [ LogLevelW-1:0]                 log_count_d;
  logic                                            log_count_update;
  logic           [     DropW-1:0]                 log_drops_q;
  logic           [  DropSumW-1:0]                 log_drops_sum;
  logic                                            log_pushed_q;
  logic                                            log_dropped_q;

  // Rank each request among the valid ones below it
  for (genvar source = 0; source < NumSources; source++) begin : g_valid
    assign log_valid[source] = all_log_req_i[source].valid;
    assign log_plain[source] = (source % SrcPerDomain != SrcDroop) || (source == NumSources - 1);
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

  // Place each accepted request at the tail plus its rank
  for (genvar source = 0; source < NumSources; source++) begin : g_place
    assign log_accept[source] = log_valid[source] && CmpW'(log_rank[source]) < CmpW'(log_room);
    assign log_place[source]  = log_tail + PtrW'(log_rank[source]);
  end

  for (genvar slot = 0; slot < LogDepth; slot++) begin : g_hit
    for (genvar source = 0; source < NumSources; source++) begin : g_source
      assign log_hit[slot][source] = log_accept[source] && log_place[source] == PtrW'(slot);
    end
  end

  // Take the time of the cycle from the valid requests other than droop events.
  // Their sources all stamp them with the same now, so an OR of them gives it.
  always_comb begin
    log_now = '0;
    for (int source = 0; source < NumSources; source++) begin
      if (log_plain[source]) begin
        log_now = log_now | ({TimeW{log_valid[source]}} & all_log_req_i[source].entry.time_stamp);
      end
    end
  end

  // Build each slot's entry from its one hit
  always_comb begin
    for (int slot = 0; slot < LogDepth; slot++) begin
      log_slot_write[slot] = |log_hit[slot];
      log_slot_plain[slot] = |(log_hit[slot] & log_plain);
      for (int domain = 0; domain < NumDomains; domain++) begin
        log_slot_droop[slot][domain] = log_hit[slot][domain*SrcPerDomain+SrcDroop];
      end
    end
  end

  always_comb begin
    log_slot_entry = '0;
    for (int slot = 0; slot < LogDepth; slot++) begin
      log_slot_entry[slot].time_stamp = {TimeW{log_slot_plain[slot]}} & log_now;
      for (int source = 0; source < NumSources; source++) begin
        if (log_hit[slot][source]) begin
          log_slot_entry[slot].cause =
              dpc_cause_e'(log_slot_entry[slot].cause | source_cause(source));
          log_slot_entry[slot].domain = log_slot_entry[slot].domain | source_domain(source);
        end
      end
      for (int domain = 0; domain < NumDomains; domain++) begin
        if (log_slot_droop[slot][domain]) begin
          log_slot_entry[slot].time_stamp = log_slot_entry[slot].time_stamp |
              all_log_req_i[domain*SrcPerDomain+SrcDroop].entry.time_stamp;
          log_slot_entry[slot].duration = log_slot_entry[slot].duration |
              all_log_req_i[domain*SrcPerDomain+SrcDroop].entry.duration;
          log_slot_entry[slot].level = log_slot_entry[slot].level |
              all_log_req_i[domain*SrcPerDomain+SrcDroop].entry.level;
          log_slot_entry[slot].deficit = log_slot_entry[slot].deficit |
              all_log_req_i[domain*SrcPerDomain+SrcDroop].entry.deficit;
        end
      end
    end
  end

  // Store entries
  // The entries have no reset, to save area. The head reads 0 while the count
  // is 0, so a slot is seen only after it has been written. The new entry of a
  // slot that is not written is 0, so the kept entry is ORed in rather than
  // multiplexed, which lets synthesis merge the two into one AND-OR.
  for (genvar slot = 0; slot < LogDepth; slot++) begin : g_slot
    always_ff @(posedge clk_i) begin
      log_entry_q[slot] <= log_slot_entry[slot] | (log_slot_write[slot] ? '0 : log_entry_q[slot]);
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
