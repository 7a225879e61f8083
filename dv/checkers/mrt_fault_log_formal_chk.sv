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

  logic       [TimestampW-1:0] model_time_q;
  logic       [  NumSlots-1:0] model_wait_q;
  log_entry_t [  NumSlots-1:0] model_slot_q;
  logic       [  NumSlots-1:0] model_grant;
  logic       [  NumSlots-1:0] model_overrun;
  logic       [  NumSlots-1:0] model_capture;
  logic       [SlotCountW-1:0] model_overruns_q;
  logic                        model_drain_valid_q;
  log_entry_t                  model_drain_q;
  log_entry_t [  LogDepth-1:0] model_queue_q;
  logic       [ LogLevelW-1:0] model_level_q;
  logic       [ LogLevelW-1:0] model_level_d;
  logic                        model_full_drop;
  logic       [     DropW-1:0] model_dropped_q;
  logic                        model_logged_q;
  logic                        model_drop_q;
  log_entry_t                  model_head;
  logic                        model_stamp_span;

  // Run the reference model
  mrt_fault_log_model #(
      .NumSlots(NumSlots)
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
      .grant_o      (model_grant),
      .overrun_o    (model_overrun),
      .capture_o    (model_capture),
      .overruns_o   (model_overruns_q),
      .drain_valid_o(model_drain_valid_q),
      .drain_o      (model_drain_q),
      .queue_o      (model_queue_q),
      .level_o      (model_level_q),
      .level_next_o (model_level_d),
      .pop_o        (),
      .push_o       (),
      .full_drop_o  (model_full_drop),
      .dropped_o    (model_dropped_q),
      .logged_o     (model_logged_q),
      .drop_o       (model_drop_q)
  );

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
