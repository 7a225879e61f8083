// Cause log

module mrt_fault_log
  import mrt_pkg::*;
#(
    parameter int unsigned NumSlots = 23
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     us_tick_i,
    input  logic                                     pop_i,
    input  logic       [ NumSlots-1:0]               raise_i,
    input  source_e    [ NumSlots-1:0]               source_i,
    input  logic       [ NumSlots-1:0][LineIdxW-1:0] index_i,
    input  cause_e     [ NumSlots-1:0]               cause_i,
    input  action_e    [ NumSlots-1:0]               action_i,
    input  logic       [ NumSlots-1:0][ RepeatW-1:0] repeats_i,
    output log_entry_t                               head_o,
    output logic       [LogLevelW-1:0]               level_o,
    output logic       [    DropW-1:0]               dropped_o,
    output logic                                     logged_o,
    output logic                                     drop_o,
    output logic                                     filled_next_o
);

  // Each slot keeps the low bits of the microsecond count at the cause. The
  // high bits are taken at the write, which is exact while the write follows
  // the cause by fewer than 2^StampW ticks, far more than the drain can take.
  localparam int unsigned StampW = 8;
  localparam int unsigned PointerW = $clog2(LogDepth);
  localparam int unsigned SlotCountW = $clog2(NumSlots + 1);
  localparam logic [LogLevelW-1:0] LevelFull = LogLevelW'(LogDepth);

  typedef logic [NumSlots-1:0] slot_mask_t;

  // One waiting cause
  typedef struct packed {
    source_e             source;
    logic [LineIdxW-1:0] index;
    cause_e              cause;
    action_e             action;
    logic [RepeatW-1:0]  repeats;
    logic [StampW-1:0]   stamp;
  } slot_t;

  // Isolate the lowest set bit
  function automatic slot_mask_t lowest_one(slot_mask_t value);
    return value & (~value + slot_mask_t'(1));
  endfunction

  // Count the set bits
  function automatic logic [SlotCountW-1:0] count_ones(slot_mask_t value);
    logic [SlotCountW-1:0] sum;
    sum = '0;
    for (int s = 0; s < NumSlots; s++) begin
      sum = sum + SlotCountW'(value[s]);
    end
    return sum;
  endfunction

  // Advance the microsecond count
  logic [TimestampW-1:0] time_us_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_us_q <= '0;
    end else if (us_tick_i) begin
      time_us_q <= time_us_q + 1'b1;
    end
  end

  // Capture each raised cause in its own slot
  // A cause that finds its slot still waiting is dropped, so the older one
  // keeps its place, and is counted with the entries the full log drops.
  slot_mask_t                  slot_valid_q;
  slot_mask_t                  slot_valid_d;
  slot_t      [  NumSlots-1:0] slot_q;
  slot_mask_t                  slot_en;
  slot_mask_t                  slot_grant;
  slot_mask_t                  slot_overrun;
  logic       [SlotCountW-1:0] overrun_count_q;

  assign slot_grant = lowest_one(slot_valid_q);

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      slot_overrun[s] = raise_i[s] && slot_valid_q[s] && !slot_grant[s];
      slot_en[s]      = raise_i[s] && !slot_overrun[s];
      slot_valid_d[s] = raise_i[s] || (slot_valid_q[s] && !slot_grant[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q    <= '0;
      slot_q          <= '0;
      overrun_count_q <= '0;
    end else begin
      slot_valid_q    <= slot_valid_d;
      overrun_count_q <= count_ones(slot_overrun);
      for (int s = 0; s < NumSlots; s++) begin
        if (slot_en[s]) begin
          slot_q[s].source  <= source_i[s];
          slot_q[s].index   <= index_i[s];
          slot_q[s].cause   <= cause_i[s];
          slot_q[s].action  <= action_i[s];
          slot_q[s].repeats <= repeats_i[s];
          slot_q[s].stamp   <= time_us_q[StampW-1:0];
        end
      end
    end
  end

  // Drain the lowest waiting slot, one a cycle
  slot_t drain_d;
  logic  drain_valid_q;
  slot_t drain_q;

  always_comb begin
    drain_d = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (slot_grant[s]) begin
        drain_d = drain_d | slot_q[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid_q <= 1'b0;
      drain_q       <= '0;
    end else begin
      drain_valid_q <= |slot_valid_q;
      if (|slot_valid_q) begin
        drain_q <= drain_d;
      end
    end
  end

  // Rebuild the full timestamp of the drained cause
  logic       [TimestampW-StampW-1:0] time_high;
  logic                               stamp_wrapped;
  log_entry_t                         write_entry;

  assign stamp_wrapped = drain_q.stamp > time_us_q[StampW-1:0];
  assign time_high = time_us_q[TimestampW-1:StampW] - (TimestampW - StampW)'(stamp_wrapped);

  always_comb begin
    write_entry.timestamp = {time_high, drain_q.stamp};
    write_entry.source    = drain_q.source;
    write_entry.index     = drain_q.index;
    write_entry.cause     = drain_q.cause;
    write_entry.action    = drain_q.action;
    write_entry.repeats   = drain_q.repeats;
  end

  // Push and pop the FIFO
  // A pop makes room for a push in the same cycle, so a full log still
  // accepts the new entry.
  log_entry_t [ LogDepth-1:0] entry_q;
  logic       [ PointerW-1:0] write_ptr_q;
  logic       [ PointerW-1:0] read_ptr_q;
  logic       [LogLevelW-1:0] level_q;
  logic       [LogLevelW-1:0] level_d;
  logic                       pop_ok;
  logic                       push_ok;
  logic                       push_drop;

  assign pop_ok    = pop_i && (level_q != '0);
  assign push_ok   = drain_valid_q && ((level_q != LevelFull) || pop_ok);
  assign push_drop = drain_valid_q && !push_ok;
  assign level_d   = level_q + LogLevelW'(push_ok) - LogLevelW'(pop_ok);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q     <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      level_q     <= '0;
    end else begin
      if (push_ok) begin
        entry_q[write_ptr_q] <= write_entry;
        write_ptr_q          <= write_ptr_q + 1'b1;
      end
      if (pop_ok) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push_ok || pop_ok) begin
        level_q <= level_d;
      end
    end
  end

  // Count dropped entries, saturating
  logic [  DropW:0] dropped_sum;
  logic [DropW-1:0] dropped_q;
  logic             dropped_en;

  assign dropped_sum = {1'b0, dropped_q} + (DropW + 1)'(overrun_count_q) + (DropW + 1)'(push_drop);
  assign dropped_en  = push_drop || (overrun_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= '0;
    end else if (dropped_en) begin
      dropped_q <= dropped_sum[DropW] ? '1 : dropped_sum[DropW-1:0];
    end
  end

  // Flag each written and each dropped entry
  logic logged_q;
  logic drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      logged_q <= 1'b0;
      drop_q   <= 1'b0;
    end else begin
      logged_q <= push_ok;
      drop_q   <= dropped_en;
    end
  end

  // Drive the outputs
  assign head_o        = (level_q != '0) ? entry_q[read_ptr_q] : '0;
  assign level_o       = level_q;
  assign dropped_o     = dropped_q;
  assign logged_o      = logged_q;
  assign drop_o        = drop_q;
  assign filled_next_o = level_d != '0;

endmodule
