// Phase sequencer checker

module mrt_seq_chk
  import mrt_pkg::*;
#(
    parameter bit ENABLE_SHEDDING = 1'b1
) (
    // A checker reads only the fields its properties need
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                        clk_i,
    input logic                        rst_ni,
    input timing_cfg_t                 timing_cfg_i,
    input vloop_seq_t                  vloop_seq_i,
    input ontime_out_t                 ontime_out_i,
    input fault_ctrl_t                 fault_ctrl_i,
    input isense_out_t                 isense_out_i,
    input logic                        timing_safe_i,
    input seq_out_t                    seq_out_i,
    input logic        [NumPhases-1:0] ps_en_i,
    input logic        [NumPhases-1:0] pickable_i,
    input logic        [NumPhases-1:0] wanted_i,
    input cal_ready_t                  cal_ready_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SinceW = MinOffW + 1;
  localparam logic [MinOffW-1:0] OffFloor = MinOffW'(4);

  // Enable the properties one edge after reset
  logic checks_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  logic rail_on;
  logic rail_running;
  logic request;

  assign rail_on = (fault_ctrl_i.rail_state == RAIL_SOFTSTART) ||
                   (fault_ctrl_i.rail_state == RAIL_REGULATE);
  assign rail_running = rail_on && fault_ctrl_i.stages_enable;
  assign request = seq_out_i.pending || vloop_seq_i.trigger;

  // Count the edges since each phase's last pulse-done
  logic [NumPhases-1:0][SinceW-1:0] since_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_done_q <= '1;
    end else begin
      for (int p = 0; p < NumPhases; p++) begin
        if (ontime_out_i.done[p]) begin
          since_done_q[p] <= SinceW'(1);
        end else if (since_done_q[p] != '1) begin
          since_done_q[p] <= since_done_q[p] + 1'b1;
        end
      end
    end
  end

  // Take the off-time from the MIN_OFF that the eligibility used
  logic [MinOffW-1:0] min_off_q1;
  logic [MinOffW-1:0] min_off_q2;
  logic [ SinceW-1:0] off_required;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      min_off_q1 <= '0;
      min_off_q2 <= '0;
    end else begin
      min_off_q1 <= timing_cfg_i.min_off;
      min_off_q2 <= min_off_q1;
    end
  end

  assign off_required = SinceW'((min_off_q2 > OffFloor) ? min_off_q2 : OffFloor);

  // Keep last cycle's view
  logic                     request_past;
  logic                     pending_past;
  logic                     boost_past;
  logic                     running_past;
  logic                     stages_past;
  logic     [NumPhases-1:0] pickable_past;
  logic     [NumPhases-1:0] idle_active_past;
  logic     [NumPhases-1:0] wanted_past;
  logic     [NumPhases-1:0] busy_past;
  logic     [NumPhases-1:0] start_past;
  logic     [NumPhases-1:0] done_past;
  logic     [NumPhases-1:0] ps_en_past;
  logic     [NumPhases-1:0] fine_past;
  logic     [NumPhases-1:0] ready_past;
  logic     [NumPhases-1:0] held_past;
  logic     [NumPhases-1:0] held_past2;
  takeout_e [NumPhases-1:0] takeout_past;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_past     <= 1'b0;
      pending_past     <= 1'b0;
      boost_past       <= 1'b0;
      running_past     <= 1'b0;
      stages_past      <= 1'b0;
      pickable_past    <= '0;
      idle_active_past <= '0;
      wanted_past      <= '0;
      busy_past        <= '0;
      start_past       <= '0;
      done_past        <= '0;
      ps_en_past       <= '0;
      fine_past        <= '0;
      ready_past       <= '0;
      held_past        <= '0;
      held_past2       <= '0;
      for (int p = 0; p < NumPhases; p++) begin
        takeout_past[p] <= TAKEOUT_IN;
      end
    end else begin
      request_past     <= request;
      pending_past     <= seq_out_i.pending;
      boost_past       <= vloop_seq_i.boost;
      running_past     <= rail_running;
      stages_past      <= fault_ctrl_i.stages_enable;
      pickable_past    <= pickable_i;
      idle_active_past <= seq_out_i.active & ~ontime_out_i.busy & ~seq_out_i.start;
      wanted_past      <= wanted_i;
      busy_past        <= ontime_out_i.busy;
      start_past       <= seq_out_i.start;
      done_past        <= ontime_out_i.done;
      ps_en_past       <= ps_en_i;
      fine_past        <= fault_ctrl_i.fine_mode;
      ready_past       <= cal_ready_i.ready;
      held_past        <= isense_out_i.oc_phase_now | isense_out_i.ilim_phase_now;
      held_past2       <= held_past;
      takeout_past     <= seq_out_i.takeout;
    end
  end

  logic starting;
  logic pending_fell;

  assign starting = |seq_out_i.start;
  assign pending_fell = pending_past && !seq_out_i.pending;

  // Follow the boost flags from the starts seen at the outputs
  // boost_flag_past holds the flags of the cycle before, the one whose pick
  // the start strobe now shows.
  logic [NumPhases-1:0] boost_flag_past;
  logic [NumPhases-1:0] boost_flag_now;
  logic [NumPhases-1:0] boost_pick_past;

  assign boost_flag_now  = boost_past ? (boost_flag_past & ~seq_out_i.start) : '1;
  assign boost_pick_past = boost_past ? (pickable_past & boost_flag_past) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boost_flag_past <= '1;
    end else begin
      boost_flag_past <= boost_flag_now;
    end
  end

  // Start only on a request or by a boost pick
  a_start_needs_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      starting |-> (request_past || (|boost_pick_past)))
  else $error("start without a pending request, a trigger or a boost pick");

  // Start one phase at a time unless under boost
  a_single_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q) !$onehot0(
      seq_out_i.start
  ) |-> boost_past)
  else $error("several starts in one cycle without boost");

  // Serve a request at once when a phase is pickable
  a_request_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      (request && (|pickable_i)) |=> starting)
  else $error("request not served although a phase was pickable");

  // Keep a request that finds no pickable phase
  a_request_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      (request && !(|pickable_i) && rail_running) |=> seq_out_i.pending)
  else $error("request lost while no phase was pickable");

  // Start every pickable phase whose boost flag is set under boost
  a_boost_starts_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      (|boost_pick_past) |-> (seq_out_i.start == boost_pick_past))
  else $error("boost start %b, expected %b", seq_out_i.start, boost_pick_past);

  // Give no phase a second boost start in one boost episode
  a_boost_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      (boost_past && (|(seq_out_i.start & ~boost_flag_past))) |->
      (request_past && $onehot(seq_out_i.start)))
  else $error("second start under one boost episode that is not a request pick");

  // Clear the pending flag only by a start or a rail stop
  a_pending_cleared_by_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      pending_fell |-> (starting || !running_past))
  else $error("pending request cleared without a start");

  // Keep the stage enables off while the stages are disabled
  a_stages_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q) !stages_past |-> (ps_en_i == '0))
  else $error("stage enabled while the stages were disabled");

  // Allow a timing commit only between requests or with no phase in IN
  logic none_in;

  always_comb begin
    none_in = 1'b1;
    for (int p = 0; p < NumPhases; p++) begin
      if (seq_out_i.takeout[p] == TAKEOUT_IN) begin
        none_in = 1'b0;
      end
    end
  end

  a_timing_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      (timing_safe_i && rail_on) |-> ((!request || none_in) && !starting))
  else $error("timing safe point with a start, or with a request and a phase in IN");

  // Keep every phase inactive while the rail is not running
  a_active_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      (seq_out_i.active != '0) |-> running_past)
  else $error("phase active while the rail is not running");

  for (genvar p = 0; p < NumPhases; p++) begin : g_phase
    // Start only an active, idle phase not started the cycle before
    a_start_active_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        seq_out_i.start[p] |-> idle_active_past[p])
    else $error("start on phase %0d while inactive, busy or just started", p);

    // Start no phase picked in the cycle after its overcurrent or valley flag
    // The strobe at edge n+1 comes from the pick in cycle n, which may only
    // use flags that were low in cycle n-1.
    a_start_not_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        seq_out_i.start[p] |-> !held_past2[p])
    else $error("start on phase %0d picked after its overcurrent or valley flag", p);

    // Respect the minimum off-time after pulse-done
    a_min_off :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        seq_out_i.start[p] |-> (since_done_q[p] >= off_required - 1'b1))
    else $error("phase %0d started before its minimum off-time", p);

    // Stage enable follows the active flag
    a_ps_en_active :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q) ps_en_i[p] == seq_out_i.active[p])
    else $error("stage %0d enable differs from its active flag", p);

    // Enable the stage of every phase in rotation while the rail runs
    a_rotation_enabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        (running_past && ((seq_out_i.takeout[p] == TAKEOUT_IN) ||
                          (seq_out_i.takeout[p] == TAKEOUT_DRAIN))) |-> ps_en_i[p])
    else $error("phase %0d in rotation with its stage disabled", p);

    // Disable the stage of every phase out of rotation
    a_out_disabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        ((seq_out_i.takeout[p] == TAKEOUT_OUT) || (seq_out_i.takeout[p] == TAKEOUT_RECAL)) |->
        !ps_en_i[p])
    else $error("phase %0d out of rotation with its stage enabled", p);

    // Start only a phase in rotation that was not being taken out
    a_start_in_rotation :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        seq_out_i.start[p] |-> ((takeout_past[p] == TAKEOUT_IN) && wanted_past[p]))
    else $error("start on phase %0d, which is not in rotation", p);

    // Never drop a stage enable under a pulse while the rail runs
    a_stage_held_while_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        (ps_en_past[p] && !ps_en_i[p] && running_past) |->
        (!busy_past[p] && !start_past[p] && !ontime_out_i.busy[p]))
    else $error("stage %0d disabled under a pulse", p);

    // Request a recalibration only at the pulse-done of a draining phase or
    // when an idle phase is taken out
    a_recal_origin :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        seq_out_i.recal[p] |-> (running_past && !wanted_past[p] &&
                                (seq_out_i.takeout[p] == TAKEOUT_RECAL) &&
                                (((takeout_past[p] == TAKEOUT_DRAIN) && done_past[p]) ||
                                 ((takeout_past[p] == TAKEOUT_IN) && !busy_past[p] &&
                                  !start_past[p]))))
    else $error("recalibration request on phase %0d outside its two origins", p);

    // Cancel a drain without a strobe when the phase is wanted again
    a_drain_cancel :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        ((takeout_past[p] == TAKEOUT_DRAIN) && wanted_past[p]) |->
        ((seq_out_i.takeout[p] == TAKEOUT_IN) && !seq_out_i.recal[p] && !seq_out_i.shed[p] &&
         !seq_out_i.add[p]))
    else $error("phase %0d wanted while draining but not kept in rotation", p);

    // Return a fine-mode phase only with its line ready
    a_return_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        ((seq_out_i.takeout[p] == TAKEOUT_IN) &&
         ((takeout_past[p] == TAKEOUT_OUT) || (takeout_past[p] == TAKEOUT_RECAL))) |->
        (wanted_past[p] && (!fine_past[p] || ready_past[p])))
    else $error("phase %0d returned in fine mode without a ready line", p);

    // Strobe add only for a wanted phase out of rotation
    a_add_origin :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        seq_out_i.add[p] |-> (wanted_past[p] && ((takeout_past[p] == TAKEOUT_OUT) ||
                                                 (takeout_past[p] == TAKEOUT_RECAL))))
    else $error("add strobe on phase %0d outside a return", p);
  end

  // Follow PHASE_EN alone without shedding
  if (!ENABLE_SHEDDING) begin : g_no_shed
    a_wanted_enabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        wanted_i == timing_cfg_i.phase_en)
    else $error("a phase marked for shedding in a build without shedding");
  end

endmodule
