// Phase sequencer cover points

module mrt_seq_cover
  import mrt_pkg::*;
(
    // A cover module reads only the fields its points need
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input timing_cfg_t                               timing_cfg_i,
    input ontime_out_t                               ontime_out_i,
    input isense_out_t                               isense_out_i,
    input seq_out_t                                  seq_out_i,
    input logic                                      boost_i,
    input logic                                      shed_cancel_i,
    input logic                                      running_i,
    input logic                                      request_i,
    input logic        [NumPhases-1:0]               shed_mark_i,
    input logic        [NumPhases-1:0]               in_next_i,
    input logic        [NumPhases-1:0]               wanted_i,
    input logic        [NumPhases-1:0]               pickable_i,
    input logic        [NumPhases-1:0]               boost_flag_i,
    input logic        [NumPhases-1:0]               start_next_i,
    input logic        [PhaseIdxW-1:0]               rotation_base_i,
    input logic        [NumPhases-1:0][MinOffW-1:0]  off_gap_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef logic [NumPhases-1:0] phase_mask_t;

  // Registered take-out states and shed history
  takeout_e    [NumPhases-1:0] takeout_q;
  phase_mask_t                 left_by_shed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPhases; p++) begin
        takeout_q[p] <= TAKEOUT_IN;
      end
      left_by_shed_q <= '0;
    end else begin
      takeout_q      <= seq_out_i.takeout;
      left_by_shed_q <= (left_by_shed_q | (seq_out_i.shed & shed_mark_i)) & ~seq_out_i.add;
    end
  end

  // Find states and transitions on any phase
  logic [3:0] state_seen;
  logic in_to_drain, in_to_recal, in_to_out;
  logic drain_to_in, drain_to_recal, drain_to_out;
  logic recal_to_out, recal_to_in, out_to_in;

  always_comb begin
    state_seen = '0;
    {in_to_drain, in_to_recal, in_to_out} = '0;
    {drain_to_in, drain_to_recal, drain_to_out} = '0;
    {recal_to_out, recal_to_in, out_to_in} = '0;
    for (int p = 0; p < NumPhases; p++) begin
      state_seen[seq_out_i.takeout[p]] = 1'b1;
      case ({takeout_q[p], seq_out_i.takeout[p]})
        {TAKEOUT_IN, TAKEOUT_DRAIN}: in_to_drain = 1'b1;
        {TAKEOUT_IN, TAKEOUT_RECAL}: in_to_recal = 1'b1;
        {TAKEOUT_IN, TAKEOUT_OUT}: in_to_out = 1'b1;
        {TAKEOUT_DRAIN, TAKEOUT_IN}: drain_to_in = 1'b1;
        {TAKEOUT_DRAIN, TAKEOUT_RECAL}: drain_to_recal = 1'b1;
        {TAKEOUT_DRAIN, TAKEOUT_OUT}: drain_to_out = 1'b1;
        {TAKEOUT_RECAL, TAKEOUT_OUT}: recal_to_out = 1'b1;
        {TAKEOUT_RECAL, TAKEOUT_IN}: recal_to_in = 1'b1;
        {TAKEOUT_OUT, TAKEOUT_IN}: out_to_in = 1'b1;
        default: ;
      endcase
    end
  end

  // Find a start held by the minimum off-time alone
  phase_mask_t off_held;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      off_held[p] = running_i && in_next_i[p] && !isense_out_i.oc_phase_now[p] &&
                    !ontime_out_i.busy[p] && !seq_out_i.start[p] && !ontime_out_i.done[p] &&
                    (off_gap_i[p] < timing_cfg_i.min_off);
    end
  end

  // Find a request served past the next phase in rotation
  logic passed_over;

  assign passed_over = request_i && !boost_i && (|start_next_i) &&
                       wanted_i[rotation_base_i] && !pickable_i[rotation_base_i];

  // Keep the limit flags that the eligibility of this cycle was formed from
  phase_mask_t oc_now_q;
  phase_mask_t ilim_now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oc_now_q   <= '0;
      ilim_now_q <= '0;
    end else begin
      oc_now_q   <= isense_out_i.oc_phase_now;
      ilim_now_q <= isense_out_i.ilim_phase_now;
    end
  end

  // Find a request passed over a phase held by its valley flag alone
  logic passed_by_valley;

  assign passed_by_valley = passed_over && ilim_now_q[rotation_base_i] &&
                            !oc_now_q[rotation_base_i];

  // Take-out states
  takeout_in : cover property (@(posedge clk_i) disable iff (!rst_ni) state_seen[TAKEOUT_IN]);
  takeout_drain : cover property (@(posedge clk_i) disable iff (!rst_ni) state_seen[TAKEOUT_DRAIN]);
  takeout_out : cover property (@(posedge clk_i) disable iff (!rst_ni) state_seen[TAKEOUT_OUT]);
  takeout_recal : cover property (@(posedge clk_i) disable iff (!rst_ni) state_seen[TAKEOUT_RECAL]);

  // Take-out transitions
  takeout_in_to_drain : cover property (@(posedge clk_i) disable iff (!rst_ni) in_to_drain);
  takeout_in_to_recal : cover property (@(posedge clk_i) disable iff (!rst_ni) in_to_recal);
  takeout_in_to_out : cover property (@(posedge clk_i) disable iff (!rst_ni) in_to_out);
  takeout_drain_cancel : cover property (@(posedge clk_i) disable iff (!rst_ni) drain_to_in);
  takeout_drain_to_recal : cover property (@(posedge clk_i) disable iff (!rst_ni) drain_to_recal);
  takeout_drain_to_out : cover property (@(posedge clk_i) disable iff (!rst_ni) drain_to_out);
  takeout_recal_to_out : cover property (@(posedge clk_i) disable iff (!rst_ni) recal_to_out);
  takeout_recal_to_in : cover property (@(posedge clk_i) disable iff (!rst_ni) recal_to_in);
  takeout_out_to_in : cover property (@(posedge clk_i) disable iff (!rst_ni) out_to_in);

  // Shedding
  phase_shed : cover property (@(posedge clk_i) disable iff (!rst_ni) |(seq_out_i.shed & shed_mark_i));
  phase_added : cover property (@(posedge clk_i) disable iff (!rst_ni) |(seq_out_i.add & left_by_shed_q));
  shed_cancel_clears : cover property (@(posedge clk_i) disable iff (!rst_ni) shed_cancel_i && (|shed_mark_i));

  // Trigger service
  min_off_holds_start : cover property (@(posedge clk_i) disable iff (!rst_ni) request_i && (|off_held) && !(|start_next_i));
  request_passes_phase : cover property (@(posedge clk_i) disable iff (!rst_ni) passed_over);
  pending_passes_phase : cover property (@(posedge clk_i) disable iff (!rst_ni) passed_over && seq_out_i.pending);
  valley_passes_phase : cover property (@(posedge clk_i) disable iff (!rst_ni) passed_by_valley);

  // Boost
  boost_flag_blocks_pick : cover property (@(posedge clk_i) disable iff (!rst_ni) boost_i && (|(pickable_i & ~boost_flag_i)));

endmodule
