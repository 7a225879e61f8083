// Phase sequencer proof harness

module mrt_phase_seq_props
  import mrt_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input timing_cfg_t timing_cfg_i,
    input limit_cfg_t  limit_cfg_i,
    input ref_out_t    ref_out_i,
    input vloop_seq_t  vloop_seq_i,
    input ontime_out_t ontime_out_i,
    input cal_ready_t  cal_ready_i,
    input fault_ctrl_t fault_ctrl_i,
    input isense_out_t isense_out_i
);

`ifdef MRT_SEQ_SHED
  localparam bit Shedding = 1'b1;
`else
  localparam bit Shedding = 1'b0;
`endif

  typedef logic [NumPhases-1:0] phase_mask_t;

  logic                           init_q = 1'b1;

  logic                           timing_safe;
  seq_out_t                       seq_out;
  phase_mask_t                    ps_en;

  logic                           rail_running;
  phase_mask_t                    wanted;
  phase_mask_t                    busy;
  phase_mask_t                    done;
  phase_mask_t                    start;
  phase_mask_t                    in_rotation;
  phase_mask_t                    out_of_rotation;
  logic                           rail_on;
  logic                           none_in;

  // Pick model
  phase_mask_t                    model_pickable;
  logic                           model_request;
  phase_mask_t                    model_pick;
  phase_mask_t                    model_start_q;
  logic                           model_pending_q;

  // Take-out model
  takeout_e    [NumPhases-1:0]    model_state_q;
  phase_mask_t                    model_leave_q;
  phase_mask_t                    model_add_q;
  phase_mask_t                    model_stage_q;

  // Observers
  phase_mask_t                    obs_busy_q;
  phase_mask_t                    obs_start_q;
  logic                           obs_running_q;
  logic                           obs_boost_q;
  logic                           obs_request_q;
  logic                           obs_trigger_q;
  logic                           obs_pending_q;
  logic                           obs_served_q;
  phase_mask_t                    obs_drain_wanted_q;
  phase_mask_t                    obs_in_wanted_q;
  phase_mask_t                    obs_boost_started_q;
  phase_mask_t                    boost_started;
  logic                           obs_none_in_q;
  logic                           obs_safe_q;
  logic                           obs_safe_held_q;
  logic                           obs_safe_held_q2;

  mrt_phase_seq #(
      .ENABLE_SHEDDING(Shedding)
  ) u_seq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .timing_cfg_i (timing_cfg_i),
      .limit_cfg_i  (limit_cfg_i),
      .ref_out_i    (ref_out_i),
      .vloop_seq_i  (vloop_seq_i),
      .ontime_out_i (ontime_out_i),
      .cal_ready_i  (cal_ready_i),
      .fault_ctrl_i (fault_ctrl_i),
      .isense_out_i (isense_out_i),
      .timing_safe_o(timing_safe),
      .seq_out_o    (seq_out),
      .ps_en_o      (ps_en)
  );

  // Read the shed marks only where shedding is built in
  if (Shedding) begin : g_shed
    assign wanted = u_seq.wanted;
  end else begin : g_no_shed
    assign wanted = timing_cfg_i.phase_en;
  end

  assign rail_on = (fault_ctrl_i.rail_state == RAIL_SOFTSTART) ||
                   (fault_ctrl_i.rail_state == RAIL_REGULATE);
  assign rail_running = rail_on && fault_ctrl_i.stages_enable;
  assign busy = ontime_out_i.busy;
  assign done = ontime_out_i.done;
  assign start = seq_out.start;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      in_rotation[p] = (seq_out.takeout[p] == TAKEOUT_IN) ||
                       (seq_out.takeout[p] == TAKEOUT_DRAIN);
      out_of_rotation[p] = (seq_out.takeout[p] == TAKEOUT_OUT) ||
                           (seq_out.takeout[p] == TAKEOUT_RECAL);
    end
  end

  always_comb begin
    none_in = 1'b1;
    for (int p = 0; p < NumPhases; p++) begin
      if (seq_out.takeout[p] == TAKEOUT_IN) begin
        none_in = 1'b0;
      end
    end
  end

  // Start in reset
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Follow the on-time unit's pulse protocol
  // Busy rises only at the edge after a start and falls at the edge that
  // registers pulse-done. The unit shares the sequencer's reset.
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (!rst_ni) begin
      assume (busy == '0);
      assume (done == '0);
    end else begin
      assume ((busy & ~obs_busy_q & ~obs_start_q) == '0);
      assume ((obs_start_q & ~busy) == '0);
      assume (done == (obs_busy_q & ~busy));
    end
  end

  // Run the pick model
  mrt_seq_pick_model u_pick_model (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .running_i   (rail_running),
      .trigger_i   (vloop_seq_i.trigger),
      .boost_i     (vloop_seq_i.boost),
      .takeout_i   (seq_out.takeout),
      .wanted_i    (wanted),
      .over_limit_i(isense_out_i.oc_phase_now | isense_out_i.ilim_phase_now),
      .busy_i      (busy),
      .done_i      (done),
      .min_off_i   (timing_cfg_i.min_off),
      .pickable_o  (model_pickable),
      .request_o   (model_request),
      .pick_o      (model_pick),
      .start_o     (model_start_q),
      .pending_o   (model_pending_q),
      .next_o      ()
  );

  // Run the take-out model
  mrt_seq_takeout_model u_takeout_model (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .running_i    (rail_running),
      .wanted_i     (wanted),
      .busy_i       (busy),
      .start_i      (start),
      .done_i       (done),
      .fine_i       (fault_ctrl_i.fine_mode),
      .ready_i      (cal_ready_i.ready),
      .calibrating_i(cal_ready_i.calibrating),
      .state_o      (model_state_q),
      .returning_o  (),
      .leave_o      (model_leave_q),
      .add_o        (model_add_q),
      .stage_o      (model_stage_q)
  );

  // Collect the phases started by picks of the current boost episode
  assign boost_started = obs_boost_q ? (obs_boost_started_q | start) : '0;

  // Keep the previous cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_busy_q          <= '0;
      obs_start_q         <= '0;
      obs_running_q       <= 1'b0;
      obs_boost_q         <= 1'b0;
      obs_request_q       <= 1'b0;
      obs_trigger_q       <= 1'b0;
      obs_pending_q       <= 1'b0;
      obs_served_q        <= 1'b0;
      obs_drain_wanted_q  <= '0;
      obs_in_wanted_q     <= '0;
      obs_boost_started_q <= '0;
      obs_none_in_q       <= 1'b0;
      obs_safe_q          <= 1'b0;
      obs_safe_held_q     <= 1'b0;
      obs_safe_held_q2    <= 1'b0;
    end else begin
      obs_busy_q          <= busy;
      obs_start_q         <= start;
      obs_running_q       <= rail_running;
      obs_boost_q         <= vloop_seq_i.boost;
      obs_request_q       <= seq_out.pending || vloop_seq_i.trigger;
      obs_trigger_q       <= vloop_seq_i.trigger && rail_running;
      obs_pending_q       <= seq_out.pending && rail_running;
      obs_served_q        <= (seq_out.pending || vloop_seq_i.trigger) && (model_pickable != '0);
      obs_boost_started_q <= boost_started;
      obs_none_in_q       <= none_in;
      obs_safe_q          <= timing_safe;
      obs_safe_held_q     <= timing_safe && rail_on && (seq_out.pending || vloop_seq_i.trigger);
      obs_safe_held_q2    <= obs_safe_held_q;
      for (int p = 0; p < NumPhases; p++) begin
        obs_drain_wanted_q[p] <= (seq_out.takeout[p] == TAKEOUT_DRAIN) && wanted[p];
        obs_in_wanted_q[p]    <= (seq_out.takeout[p] == TAKEOUT_IN) && wanted[p];
      end
    end
  end

`ifdef MRT_SEQ_PENDING
  // Check the pending request and the pick
  always_comb begin
    if (rst_ni) begin
      trigger_kept : assert (!obs_trigger_q || (start != '0) || seq_out.pending);
      pending_kept : assert (!obs_pending_q || (start != '0) || seq_out.pending);
      pending_origin : assert (!seq_out.pending || (obs_request_q && obs_running_q));
      start_single : assert (obs_boost_q || ((start & (start - 1'b1)) == '0));
      start_consumes_request :
      assert (obs_boost_q || (start == '0) || (obs_request_q && !seq_out.pending));
      request_served : assert (!obs_served_q || ((start != '0) && !seq_out.pending));
      pick_order : assert (start == model_start_q);
      pending_flag : assert (seq_out.pending == model_pending_q);
      boost_once :
      assert (!obs_boost_q || ((start & obs_boost_started_q) == '0) ||
              (obs_request_q && ((start & (start - 1'b1)) == '0)));
    end
  end

  // Check the timing safe point
  // A safe cycle that finds a request must leave no phase able to start in it
  // or in the next cycle, whatever the commit writes to the live settings.
  always_comb begin
    if (rst_ni) begin
      safe_no_start : assert (!(timing_safe && rail_on) || (start == '0));
      safe_held_in : assert (!(timing_safe && rail_on && (seq_out.pending || vloop_seq_i.trigger)) ||
                             none_in);
      safe_held_next : assert (!obs_safe_held_q || ((start == '0) && none_in));
      safe_held_after : assert (!obs_safe_held_q2 || (start == '0));
      safe_empty : assert (!(obs_none_in_q && none_in) || obs_safe_q);
    end
  end

  // Induction lemmas on the rotation point, the boost flags and the off-time
  // gaps. They name internal registers, so a renamed one fails the proof
  // rather than weakening it.
  always_comb begin
    if (rst_ni) begin
      lemma_rotation : assert (u_seq.rotation_base_q == u_pick_model.next_q);
      lemma_boost_flag : assert (u_seq.boost_flag_q == u_pick_model.boost_flag_q);
      lemma_boost_started : assert (u_seq.boost_flag_q == ~boost_started);
    end
  end

  for (genvar p = 0; p < NumPhases; p++) begin : g_gap_lemma
    always_comb begin
      if (rst_ni) begin
        lemma_off_gap :
        assert (u_seq.off_gap_q[p] ==
                ((u_pick_model.age_q[p] >= MinOffW'(252)) ? '1 : u_pick_model.age_q[p] + MinOffW'(3)));
      end
    end
  end
`endif

`ifdef MRT_SEQ_TAKEOUT
  // Check the take-out states and the stage enables
  always_comb begin
    if (rst_ni) begin
      takeout_state : assert (seq_out.takeout == model_state_q);
      takeout_leave_strobes :
      assert ((seq_out.shed == model_leave_q) && (seq_out.recal == model_leave_q));
      takeout_add_strobe : assert (seq_out.add == model_add_q);
      stage_in_rotation : assert (!obs_running_q || ((in_rotation & ~ps_en) == '0));
      stage_out_of_rotation : assert ((out_of_rotation & ps_en) == '0);
      stage_rail_stopped : assert (obs_running_q || (ps_en == '0));
      stage_enable_model : assert ((ps_en == model_stage_q) && (seq_out.active == ps_en));
      start_in_rotation : assert ((start & ~obs_in_wanted_q) == '0);
    end
  end

  for (genvar p = 0; p < NumPhases; p++) begin : g_drain
    always_comb begin
      if (rst_ni && obs_drain_wanted_q[p]) begin
        drain_cancel :
        assert ((seq_out.takeout[p] == TAKEOUT_IN) && !seq_out.shed[p] && !seq_out.recal[p] &&
                !seq_out.add[p]);
      end
    end
  end

  // Induction lemmas on the take-out flags
  always_comb begin
    if (rst_ni) begin
      lemma_returning : assert (u_seq.u_takeout.returning_q == u_takeout_model.returning_q);
      lemma_seen :
      assert ((u_seq.u_takeout.seen_q & u_takeout_model.out_now) ==
              (u_takeout_model.cal_seen_q & u_takeout_model.out_now));
    end
  end
`endif

`ifdef MRT_SEQ_PENDING_REACH
  // Show that a trigger can merge into a held request that is then served:
  // the task expects the assertion to fail
  logic reach_merged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reach_merged_q <= 1'b0;
    end else if (seq_out.pending && vloop_seq_i.trigger && rail_running && (model_pick == '0)) begin
      reach_merged_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      reach_merged_served : assert (!(reach_merged_q && !obs_boost_q && (start != '0)));
    end
  end
`endif

`ifdef MRT_SEQ_SAFE_REACH
  // Show a timing safe point while a request is held with no phase in IN:
  // the task expects the assertion to fail
  always_comb begin
    if (rst_ni) begin
      reach_safe_held : assert (!(timing_safe && rail_running && seq_out.pending));
    end
  end
`endif

`ifdef MRT_SEQ_TAKEOUT_REACH
  // Show that a drain can be cancelled and that another take-out can run
  // through recalibration to a return: the task expects the assertion to fail
  takeout_e [NumPhases-1:0] reach_takeout_q;
  logic                     reach_cancelled_q;
  logic                     reach_recal_ended_q;
  logic                     reach_returned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPhases; p++) begin
        reach_takeout_q[p] <= TAKEOUT_IN;
      end
      reach_cancelled_q   <= 1'b0;
      reach_recal_ended_q <= 1'b0;
    end else begin
      reach_takeout_q <= seq_out.takeout;
      for (int p = 0; p < NumPhases; p++) begin
        if ((reach_takeout_q[p] == TAKEOUT_DRAIN) && (seq_out.takeout[p] == TAKEOUT_IN)) begin
          reach_cancelled_q <= 1'b1;
        end
        if ((reach_takeout_q[p] == TAKEOUT_RECAL) && (seq_out.takeout[p] == TAKEOUT_OUT)) begin
          reach_recal_ended_q <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    reach_returned = 1'b0;
    for (int p = 0; p < NumPhases; p++) begin
      if ((reach_takeout_q[p] == TAKEOUT_OUT) && (seq_out.takeout[p] == TAKEOUT_IN) && ps_en[p]) begin
        reach_returned = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      reach_cancel_and_return : assert (!(reach_cancelled_q && reach_recal_ended_q && reach_returned));
    end
  end
`endif

endmodule
