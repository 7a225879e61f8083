// Cause log proof harness

module mrt_fault_log_props
  import mrt_pkg::*;
#(
    parameter int unsigned Slots = 3
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              us_tick_i,
    input logic                              pop_i,
    input logic    [Slots-1:0]               raise_i,
    input source_e [Slots-1:0]               source_i,
    input logic    [Slots-1:0][LineIdxW-1:0] index_i,
    input cause_e  [Slots-1:0]               cause_i,
    input action_e [Slots-1:0]               action_i,
    input logic    [Slots-1:0][ RepeatW-1:0] repeats_i
);

  localparam int unsigned StampW = 8;
  localparam int unsigned SlotCountW = $clog2(Slots + 1);
  localparam logic [TimestampW-1:0] AgeLast = {{(TimestampW - StampW) {1'b0}}, {StampW{1'b1}}};
  localparam logic [LogLevelW-1:0] LevelFull = LogLevelW'(LogDepth);

  logic                        init_q = 1'b1;

  log_entry_t                  head;
  logic       [ LogLevelW-1:0] level;
  logic       [     DropW-1:0] dropped;
  logic                        logged;
  logic                        drop;
  logic                        filled_next;

  // Reference model
  logic       [TimestampW-1:0] model_time_q;
  logic       [     Slots-1:0] model_wait_q;
  log_entry_t [     Slots-1:0] model_slot_q;
  logic       [     Slots-1:0] model_overrun;
  logic       [SlotCountW-1:0] model_overruns_q;
  logic                        model_drain_valid_q;
  log_entry_t                  model_drain_q;
  log_entry_t [  LogDepth-1:0] model_queue_q;
  logic       [ LogLevelW-1:0] model_level_q;
  logic       [ LogLevelW-1:0] model_level_d;
  logic                        model_pop;
  logic                        model_push;
  logic                        model_full_drop;
  logic       [     DropW-1:0] model_dropped_q;
  logic                        model_logged_q;
  logic                        model_drop_q;

  // Observers
  logic                        obs_pop_empty_q;
  logic                        obs_full_drop_q;
  logic       [     DropW-1:0] obs_dropped_q;

  mrt_fault_log #(
      .NumSlots(Slots)
  ) u_log (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .us_tick_i    (us_tick_i),
      .pop_i        (pop_i),
      .raise_i      (raise_i),
      .source_i     (source_i),
      .index_i      (index_i),
      .cause_i      (cause_i),
      .action_i     (action_i),
      .repeats_i    (repeats_i),
      .head_o       (head),
      .level_o      (level),
      .dropped_o    (dropped),
      .logged_o     (logged),
      .drop_o       (drop),
      .filled_next_o(filled_next)
  );

  // Start in reset
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Run the reference model
  mrt_fault_log_model #(
      .NumSlots(Slots)
  ) u_model (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .us_tick_i    (us_tick_i),
      .pop_i        (pop_i),
      .raise_i      (raise_i),
      .source_i     (source_i),
      .index_i      (index_i),
      .cause_i      (cause_i),
      .action_i     (action_i),
      .repeats_i    (repeats_i),
      .time_o       (model_time_q),
      .wait_o       (model_wait_q),
      .slot_o       (model_slot_q),
      .grant_o      (),
      .overrun_o    (model_overrun),
      .capture_o    (),
      .overruns_o   (model_overruns_q),
      .drain_valid_o(model_drain_valid_q),
      .drain_o      (model_drain_q),
      .queue_o      (model_queue_q),
      .level_o      (model_level_q),
      .level_next_o (model_level_d),
      .pop_o        (model_pop),
      .push_o       (model_push),
      .full_drop_o  (model_full_drop),
      .dropped_o    (model_dropped_q),
      .logged_o     (model_logged_q),
      .drop_o       (model_drop_q)
  );

  // Hold the microsecond count while a cause has waited 255 ticks, the most
  // that its eight-bit stamp can span
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      if (model_wait_q[s] && (model_time_q - model_slot_q[s].timestamp == AgeLast)) begin
        assume (!us_tick_i);
      end
    end
    if (model_drain_valid_q && (model_time_q - model_drain_q.timestamp == AgeLast)) begin
      assume (!us_tick_i);
    end
  end

  // Keep the previous cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_pop_empty_q <= 1'b0;
      obs_full_drop_q <= 1'b0;
      obs_dropped_q   <= '0;
    end else begin
      obs_pop_empty_q <= pop_i && (level == '0);
      obs_full_drop_q <= !pop_i && (level == LevelFull) && model_drain_valid_q;
      obs_dropped_q   <= dropped;
    end
  end

`ifdef MRT_LOG_CHECK
  // Check the log against the model
  always_comb begin
    if (rst_ni) begin
      log_head_in_order : assert (head == ((model_level_q != '0) ? model_queue_q[0] : '0));
      log_level : assert (level == model_level_q);
      log_dropped_count : assert (dropped == model_dropped_q);
      log_logged_flag : assert (logged == model_logged_q);
      log_drop_flag : assert (drop == model_drop_q);
      log_filled_next : assert (filled_next == (model_level_d != '0));
      log_pop_empty_idle : assert (!obs_pop_empty_q || (level == LogLevelW'(logged)));
      log_full_drops :
      assert (!obs_full_drop_q || (drop && !logged && (level == LevelFull) && (dropped != '0) &&
                                   ((dropped > obs_dropped_q) || (dropped == '1))));
    end
  end

  // Induction lemmas on the unit's slots, drain stage and FIFO. They name
  // internal signals, so a renamed register fails the proof loudly rather
  // than weakening it.
  always_comb begin
    if (rst_ni) begin
      lemma_time : assert (u_log.time_us_q == model_time_q);
      lemma_wait : assert (u_log.slot_valid_q == model_wait_q);
      lemma_overruns : assert (u_log.overrun_count_q == model_overruns_q);
      lemma_drain_valid : assert (u_log.drain_valid_q == model_drain_valid_q);
      lemma_drain :
      assert ((u_log.drain_q.source == model_drain_q.source) &&
              (u_log.drain_q.index == model_drain_q.index) &&
              (u_log.drain_q.cause == model_drain_q.cause) &&
              (u_log.drain_q.action == model_drain_q.action) &&
              (u_log.drain_q.repeats == model_drain_q.repeats) &&
              (u_log.drain_q.stamp == model_drain_q.timestamp[StampW-1:0]));
      lemma_drain_age :
      assert (!model_drain_valid_q || (model_time_q - model_drain_q.timestamp <= AgeLast));
      lemma_level : assert (u_log.level_q == model_level_q);
      lemma_level_bound : assert (model_level_q <= LevelFull);
      lemma_pointers :
      assert (u_log.write_ptr_q == u_log.read_ptr_q + model_level_q[LogLevelW-2:0]);
      lemma_dropped : assert (u_log.dropped_q == model_dropped_q);
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_slot_lemma
    always_comb begin
      if (rst_ni) begin
        lemma_slot :
        assert ((u_log.slot_q[s].source == model_slot_q[s].source) &&
                (u_log.slot_q[s].index == model_slot_q[s].index) &&
                (u_log.slot_q[s].cause == model_slot_q[s].cause) &&
                (u_log.slot_q[s].action == model_slot_q[s].action) &&
                (u_log.slot_q[s].repeats == model_slot_q[s].repeats) &&
                (u_log.slot_q[s].stamp == model_slot_q[s].timestamp[StampW-1:0]));
        lemma_slot_age :
        assert (!model_wait_q[s] || (model_time_q - model_slot_q[s].timestamp <= AgeLast));
      end
    end
  end

  for (genvar i = 0; i < LogDepth; i++) begin : g_entry_lemma
    always_comb begin
      if (rst_ni) begin
        lemma_entry :
        assert ((LogLevelW'(i) >= model_level_q) ||
                (u_log.entry_q[u_log.read_ptr_q+(LogLevelW-1)'(i)] == model_queue_q[i]));
      end
    end
  end
`endif

`ifdef MRT_LOG_REACH
  // Show that a full log, a drop of each kind and a pop of the full log can
  // all be reached: the task expects the assertion to fail
  logic reach_overrun_q;
  logic reach_full_drop_q;
  logic reach_full_pop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reach_overrun_q   <= 1'b0;
      reach_full_drop_q <= 1'b0;
      reach_full_pop_q  <= 1'b0;
    end else begin
      reach_overrun_q   <= reach_overrun_q || (model_overrun != '0);
      reach_full_drop_q <= reach_full_drop_q || model_full_drop;
      reach_full_pop_q  <= reach_full_pop_q || (model_pop && model_push && (level == LevelFull));
    end
  end

  always_comb begin
    if (rst_ni) begin
      reach_every_drop : assert (!(reach_overrun_q && reach_full_drop_q && reach_full_pop_q));
    end
  end
`endif

`ifdef MRT_LOG_LATENCY
  // Raise each slot at most once in any Slots cycles, and bound the wait of
  // every waiting slot of the unit
  localparam int unsigned GapW = $clog2(Slots + 1) + 1;
  localparam logic [GapW-1:0] RaiseGap = GapW'(Slots);

  logic [Slots-1:0][GapW-1:0] latency_since_q;
  logic [Slots-1:0][GapW-1:0] latency_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latency_since_q <= '1;
      latency_wait_q  <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (raise_i[s]) begin
          latency_since_q[s] <= GapW'(1);
        end else if (latency_since_q[s] != '1) begin
          latency_since_q[s] <= latency_since_q[s] + 1'b1;
        end
        if (!u_log.slot_valid_q[s] || u_log.slot_grant[s]) begin
          latency_wait_q[s] <= '0;
        end else if (latency_wait_q[s] != '1) begin
          latency_wait_q[s] <= latency_wait_q[s] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      if (raise_i[s]) begin
        assume (latency_since_q[s] >= RaiseGap);
      end
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_latency
    always_comb begin
      if (rst_ni) begin
        slot_wait_bound : assert (latency_wait_q[s] < RaiseGap);
      end
    end
  end
`endif

endmodule
