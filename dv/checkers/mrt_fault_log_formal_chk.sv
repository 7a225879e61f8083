// Cause log model checker

module mrt_fault_log_formal_chk
  import mrt_pkg::*;
#(
    parameter int unsigned NumSlots = 23
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     us_tick_i,
    input logic                                     pop_i,
    input logic       [ NumSlots-1:0]               raise_i,
    input source_e    [ NumSlots-1:0]               source_i,
    input logic       [ NumSlots-1:0][LineIdxW-1:0] index_i,
    input cause_e     [ NumSlots-1:0]               cause_i,
    input action_e    [ NumSlots-1:0]               action_i,
    input logic       [ NumSlots-1:0][ RepeatW-1:0] repeats_i,
    input log_entry_t                               head_o,
    input logic       [LogLevelW-1:0]               level_o,
    input logic       [    DropW-1:0]               dropped_o,
    input logic                                     logged_o,
    input logic                                     drop_o,
    input logic                                     filled_next_o
);

  localparam int unsigned StampW = 8;
  localparam int unsigned SlotCountW = $clog2(NumSlots + 1);
  localparam logic [TimestampW-1:0] AgeLast = {{(TimestampW - StampW) {1'b0}}, {StampW{1'b1}}};
  localparam logic [LogLevelW-1:0] LevelFull = LogLevelW'(LogDepth);
  localparam int unsigned PlaceW = $clog2(LogDepth);

  logic       [TimestampW-1:0] model_time_q;
  logic       [  NumSlots-1:0] model_wait_q;
  log_entry_t [  NumSlots-1:0] model_slot_q;
  logic       [  NumSlots-1:0] model_grant;
  logic       [  NumSlots-1:0] model_overrun;
  logic       [  NumSlots-1:0] model_capture;
  logic       [SlotCountW-1:0] model_overrun_count;
  logic       [SlotCountW-1:0] model_overruns_q;
  logic                        model_drain_valid_q;
  log_entry_t                  model_drain_q;
  log_entry_t                  model_grant_entry;
  log_entry_t [  LogDepth-1:0] model_queue_q;
  log_entry_t [  LogDepth-1:0] model_queue_d;
  logic       [ LogLevelW-1:0] model_level_q;
  logic       [ LogLevelW-1:0] model_level_d;
  logic       [    PlaceW-1:0] model_tail;
  logic                        model_pop;
  logic                        model_push;
  logic                        model_full_drop;
  logic       [     DropW+1:0] model_dropped_sum;
  logic       [     DropW-1:0] model_dropped_q;
  logic                        model_logged_q;
  logic                        model_drop_q;
  log_entry_t                  model_head;
  logic                        model_stamp_span;

  // Count microseconds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_time_q <= '0;
    end else if (us_tick_i) begin
      model_time_q <= model_time_q + 1'b1;
    end
  end

  // Grant the lowest waiting slot
  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      model_grant[s] = model_wait_q[s] && !taken;
      taken = taken || model_wait_q[s];
    end
  end

  // Drop a cause whose slot still waits
  always_comb begin
    model_overrun_count = '0;
    for (int s = 0; s < NumSlots; s++) begin
      model_overrun[s] = raise_i[s] && model_wait_q[s] && !model_grant[s];
      model_capture[s] = raise_i[s] && !model_overrun[s];
      model_overrun_count = model_overrun_count + SlotCountW'(model_overrun[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_wait_q <= '0;
      model_slot_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        model_wait_q[s] <= model_capture[s] || (model_wait_q[s] && !model_grant[s]);
        if (model_capture[s]) begin
          model_slot_q[s].timestamp <= model_time_q;
          model_slot_q[s].source    <= source_i[s];
          model_slot_q[s].index     <= index_i[s];
          model_slot_q[s].cause     <= cause_i[s];
          model_slot_q[s].action    <= action_i[s];
          model_slot_q[s].repeats   <= repeats_i[s];
        end
      end
    end
  end

  // Take the granted cause into the drain stage
  always_comb begin
    model_grant_entry = model_drain_q;
    for (int s = 0; s < NumSlots; s++) begin
      if (model_grant[s]) begin
        model_grant_entry = model_slot_q[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_drain_valid_q <= 1'b0;
      model_drain_q       <= '0;
    end else begin
      model_drain_valid_q <= |model_wait_q;
      model_drain_q       <= model_grant_entry;
    end
  end

  // Shift the log on a pop and append on a push
  assign model_pop = pop_i && (model_level_q != '0);
  assign model_push = model_drain_valid_q && ((model_level_q != LevelFull) || model_pop);
  assign model_full_drop = model_drain_valid_q && !model_push;
  assign model_level_d = model_level_q + LogLevelW'(model_push) - LogLevelW'(model_pop);
  assign model_tail = PlaceW'(model_level_q - LogLevelW'(model_pop));

  always_comb begin
    model_queue_d = model_queue_q;
    if (model_pop) begin
      for (int i = 0; i < LogDepth - 1; i++) begin
        model_queue_d[i] = model_queue_q[i+1];
      end
    end
    if (model_push) begin
      model_queue_d[model_tail] = model_drain_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_queue_q <= '0;
      model_level_q <= '0;
    end else begin
      model_queue_q <= model_queue_d;
      model_level_q <= model_level_d;
    end
  end

  // Count the drops, saturating
  assign model_dropped_sum = (DropW + 2)'(model_dropped_q) + (DropW + 2)'(model_overruns_q) +
      (DropW + 2)'(model_full_drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_overruns_q <= '0;
      model_dropped_q  <= '0;
      model_logged_q   <= 1'b0;
      model_drop_q     <= 1'b0;
    end else begin
      model_overruns_q <= model_overrun_count;
      model_dropped_q  <= (model_dropped_sum > (DropW + 2)'({DropW{1'b1}})) ? '1 :
          model_dropped_sum[DropW-1:0];
      model_logged_q <= model_push;
      model_drop_q <= model_full_drop || (model_overruns_q != '0);
    end
  end

  assign model_head = (model_level_q != '0) ? model_queue_q[0] : '0;

  // Find a cause that has waited as long as its stamp can span
  always_comb begin
    model_stamp_span = model_drain_valid_q && (model_time_q - model_drain_q.timestamp > AgeLast);
    for (int s = 0; s < NumSlots; s++) begin
      if (model_wait_q[s] && (model_time_q - model_slot_q[s].timestamp > AgeLast)) begin
        model_stamp_span = 1'b1;
      end
    end
  end

  // Time each slot's raises and waits, to bound the wait while every slot is
  // raised at most once in any NumSlots cycles
  localparam int unsigned GapW = $clog2(NumSlots + 1) + 1;
  localparam logic [GapW-1:0] RaiseGap = GapW'(NumSlots);

  logic [NumSlots-1:0][GapW-1:0] latency_since_q;
  logic [NumSlots-1:0][GapW-1:0] latency_wait_q;
  logic                          latency_gap_kept_q;
  logic                          latency_gap_broken;
  logic                          latency_over;

  always_comb begin
    latency_gap_broken = 1'b0;
    latency_over = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      if (raise_i[s] && (latency_since_q[s] < RaiseGap)) begin
        latency_gap_broken = 1'b1;
      end
      if (latency_wait_q[s] >= RaiseGap) begin
        latency_over = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_since_q    <= '1;
      latency_wait_q     <= '0;
      latency_gap_kept_q <= 1'b1;
    end else begin
      latency_gap_kept_q <= latency_gap_kept_q && !latency_gap_broken;
      for (int s = 0; s < NumSlots; s++) begin
        if (raise_i[s]) begin
          latency_since_q[s] <= GapW'(1);
        end else if (latency_since_q[s] != '1) begin
          latency_since_q[s] <= latency_since_q[s] + 1'b1;
        end
        if (!model_wait_q[s] || model_grant[s]) begin
          latency_wait_q[s] <= '0;
        end else if (latency_wait_q[s] != '1) begin
          latency_wait_q[s] <= latency_wait_q[s] + 1'b1;
        end
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  // Reset is asynchronous in the design and only disables the checks here
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // Check the log against the model
  log_head_in_order :
  assert property (head_o == model_head)
  else $error("log head %h, model expects %h", head_o, model_head);

  log_level :
  assert property (level_o == model_level_q)
  else $error("log level %0d, model expects %0d", level_o, model_level_q);

  log_dropped_count :
  assert property (dropped_o == model_dropped_q)
  else $error("dropped count %0d, model expects %0d", dropped_o, model_dropped_q);

  log_logged_flag :
  assert property (logged_o == model_logged_q)
  else $error("logged flag differs from the model");

  log_drop_flag :
  assert property (drop_o == model_drop_q)
  else $error("drop flag differs from the model");

  log_filled_next :
  assert property (filled_next_o == (model_level_d != '0))
  else $error("filled-next flag differs from the model");

  log_pop_empty_idle :
  assert property (pop_i && (level_o == '0) |=> level_o == LogLevelW'(logged_o))
  else $error("pop of an empty log changed it");

  log_full_drops :
  assert property (!pop_i && (level_o == LevelFull) && model_drain_valid_q |=>
                   drop_o && !logged_o && (level_o == LevelFull) && (dropped_o != '0) &&
                   ((dropped_o > $past(
      dropped_o
  )) || (dropped_o == '1)))
  else $error("entry not dropped and counted at a full log");

  slot_wait_bound :
  assert property (latency_gap_kept_q |-> !latency_over)
  else $error("a cause waited %0d cycles or more in its slot", RaiseGap);

  // Count what the run reached
  reach_full_drop :
  cover property (model_full_drop);

  reach_overrun :
  cover property (model_overrun != '0);

  reach_same_cycle :
  cover property ($countones(model_capture) > 1);

  reach_gap_broken :
  cover property (latency_gap_broken);

  // Check the surroundings the proof assumes
  env_wait_within_stamp :
  assert property (!model_stamp_span)
  else $error("a cause waited longer than its timestamp can span");

endmodule
