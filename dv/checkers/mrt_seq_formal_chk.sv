// Sequencer pick and take-out model checker

module mrt_seq_formal_chk
  import mrt_pkg::*;
(
    // A checker reads only the fields its properties need
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                        clk_i,
    input logic                        rst_ni,
    input timing_cfg_t                 timing_cfg_i,
    input vloop_seq_t                  vloop_seq_i,
    input ontime_out_t                 ontime_out_i,
    input cal_ready_t                  cal_ready_i,
    input fault_ctrl_t                 fault_ctrl_i,
    input isense_out_t                 isense_out_i,
    input logic                        timing_safe_i,
    input seq_out_t                    seq_out_i,
    input logic        [NumPhases-1:0] ps_en_i,
    input logic        [NumPhases-1:0] wanted_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef logic [NumPhases-1:0] phase_mask_t;

  logic                        rail_on;
  logic                        rail_running;
  logic                        request;
  logic                        none_in;
  phase_mask_t                 busy;
  phase_mask_t                 start;
  phase_mask_t                 in_rotation;
  phase_mask_t                 out_of_rotation;

  phase_mask_t                 model_pickable;
  phase_mask_t                 model_start_q;
  logic                        model_pending_q;
  takeout_e    [NumPhases-1:0] model_state_q;
  phase_mask_t                 model_leave_q;
  phase_mask_t                 model_add_q;
  phase_mask_t                 model_stage_q;

  assign rail_on = (fault_ctrl_i.rail_state == RAIL_SOFTSTART) ||
                   (fault_ctrl_i.rail_state == RAIL_REGULATE);
  assign rail_running = rail_on && fault_ctrl_i.stages_enable;
  assign request = seq_out_i.pending || vloop_seq_i.trigger;
  assign busy = ontime_out_i.busy;
  assign start = seq_out_i.start;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      in_rotation[p] = (seq_out_i.takeout[p] == TAKEOUT_IN) ||
                       (seq_out_i.takeout[p] == TAKEOUT_DRAIN);
      out_of_rotation[p] = (seq_out_i.takeout[p] == TAKEOUT_OUT) ||
                           (seq_out_i.takeout[p] == TAKEOUT_RECAL);
    end
  end

  always_comb begin
    none_in = 1'b1;
    for (int p = 0; p < NumPhases; p++) begin
      if (seq_out_i.takeout[p] == TAKEOUT_IN) begin
        none_in = 1'b0;
      end
    end
  end

  // Run the pick model
  mrt_seq_pick_model u_pick_model (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .running_i   (rail_running),
      .trigger_i   (vloop_seq_i.trigger),
      .boost_i     (vloop_seq_i.boost),
      .takeout_i   (seq_out_i.takeout),
      .wanted_i    (wanted_i),
      .over_limit_i(isense_out_i.oc_phase_now | isense_out_i.ilim_phase_now),
      .busy_i      (busy),
      .done_i      (ontime_out_i.done),
      .min_off_i   (timing_cfg_i.min_off),
      .pickable_o  (model_pickable),
      .request_o   (),
      .pick_o      (),
      .start_o     (model_start_q),
      .pending_o   (model_pending_q),
      .next_o      ()
  );

  // Run the take-out model
  mrt_seq_takeout_model u_takeout_model (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .running_i    (rail_running),
      .wanted_i     (wanted_i),
      .busy_i       (busy),
      .start_i      (start),
      .done_i       (ontime_out_i.done),
      .fine_i       (fault_ctrl_i.fine_mode),
      .ready_i      (cal_ready_i.ready),
      .calibrating_i(cal_ready_i.calibrating),
      .state_o      (model_state_q),
      .returning_o  (),
      .leave_o      (model_leave_q),
      .add_o        (model_add_q),
      .stage_o      (model_stage_q)
  );

  // Keep the previous cycle of the pulse protocol
  phase_mask_t busy_past;
  phase_mask_t start_past;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_past  <= '0;
      start_past <= '0;
    end else begin
      busy_past  <= busy;
      start_past <= start;
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  // Reset is asynchronous in the design and only disables the checks here
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // Check the pending request
  trigger_kept :
  assert property (vloop_seq_i.trigger && rail_running |=> (start != '0) || seq_out_i.pending)
  else $error("trigger neither served nor held");

  pending_kept :
  assert property (seq_out_i.pending && rail_running |=> (start != '0) || seq_out_i.pending)
  else $error("pending request dropped while the rail runs");

  pending_origin :
  assert property (!(request && rail_running) |=> !seq_out_i.pending)
  else $error("pending flag set without a request");

  start_single :
  assert property (!vloop_seq_i.boost |=> $onehot0(start))
  else $error("several starts for one request without boost");

  start_consumes_request :
  assert property (!vloop_seq_i.boost |=> (start == '0) || (!seq_out_i.pending && $past(
      request
  )))
  else $error("start without a request, or a request left pending after its start");

  request_served :
  assert property (request && (model_pickable != '0) |=> (start != '0) && !seq_out_i.pending)
  else $error("request not served at the next edge although a phase was pickable");

  pick_order :
  assert property (start == model_start_q)
  else $error("start %b, model picks %b", start, model_start_q);

  pending_flag :
  assert property (seq_out_i.pending == model_pending_q)
  else $error("pending flag %b, model expects %b", seq_out_i.pending, model_pending_q);

  // Check the timing safe point
  safe_no_start :
  assert property (timing_safe_i && rail_on |-> start == '0)
  else $error("timing safe point with a start strobe");

  safe_held :
  assert property (timing_safe_i && rail_on && request |->
                   none_in ##1 (none_in && (start == '0)) ##1 (start == '0))
  else $error("timing safe point with a held request while a phase could start");

  safe_empty :
  assert property (none_in ##1 none_in |-> $past(timing_safe_i))
  else $error("no timing safe point although no phase was in IN for two cycles");

  // Check the take-out states and the stage enables
  takeout_state :
  assert property (seq_out_i.takeout == model_state_q)
  else $error("take-out states %h, model expects %h", seq_out_i.takeout, model_state_q);

  takeout_leave_strobes :
  assert property ((seq_out_i.shed == model_leave_q) && (seq_out_i.recal == model_leave_q))
  else $error("shed %b and recal %b, model expects %b", seq_out_i.shed, seq_out_i.recal,
              model_leave_q);

  takeout_add_strobe :
  assert property (seq_out_i.add == model_add_q)
  else $error("add %b, model expects %b", seq_out_i.add, model_add_q);

  stage_in_rotation :
  assert property (rail_running |=> (in_rotation & ~ps_en_i) == '0)
  else $error("phase in rotation with its stage disabled while the rail runs");

  stage_out_of_rotation :
  assert property ((out_of_rotation & ps_en_i) == '0)
  else $error("phase out of rotation with its stage enabled");

  stage_rail_stopped :
  assert property (!rail_running |=> ps_en_i == '0)
  else $error("stage enabled after a cycle with the rail not running");

  stage_enable_model :
  assert property ((ps_en_i == model_stage_q) && (seq_out_i.active == ps_en_i))
  else $error("stage enables %b, model expects %b", ps_en_i, model_stage_q);

  for (genvar p = 0; p < NumPhases; p++) begin : g_phase
    drain_cancel :
    assert property ((seq_out_i.takeout[p] == TAKEOUT_DRAIN) && wanted_i[p] |=>
                     (seq_out_i.takeout[p] == TAKEOUT_IN) && !seq_out_i.shed[p] &&
                     !seq_out_i.recal[p] && !seq_out_i.add[p])
    else $error("phase %0d wanted while draining but not kept in rotation", p);

    start_in_rotation :
    assert property (!((seq_out_i.takeout[p] == TAKEOUT_IN) && wanted_i[p]) |=> !start[p])
    else $error("start on phase %0d after its take-out", p);
  end

  // Check the surroundings the proofs assume
  env_busy_after_start :
  assert property ((busy & ~busy_past & ~start_past) == '0)
  else $error("busy rose without a start");

  env_start_accepted :
  assert property ((start_past & ~busy) == '0)
  else $error("start not followed by busy");

  env_done_at_busy_fall :
  assert property (ontime_out_i.done == (busy_past & ~busy))
  else $error("pulse-done not in the cycle after busy fell");

endmodule
