// Phase sequencer

module mrt_phase_seq
  import mrt_pkg::*;
#(
    parameter bit ENABLE_SHEDDING = 1'b1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  timing_cfg_t                 timing_cfg_i,
    input  limit_cfg_t                  limit_cfg_i,
    input  ref_out_t                    ref_out_i,
    input  vloop_seq_t                  vloop_seq_i,
    input  ontime_out_t                 ontime_out_i,
    input  cal_ready_t                  cal_ready_i,
    input  fault_ctrl_t                 fault_ctrl_i,
    input  isense_out_t                 isense_out_i,
    output logic                        timing_safe_o,
    output seq_out_t                    seq_out_o,
    output logic        [NumPhases-1:0] ps_en_o
);

  // A pulse-done strobe is registered at least this many edges before the
  // next start of its phase, whatever MIN_OFF says
  localparam logic [MinOffW-1:0] OffFloor = MinOffW'(4);

  typedef logic [NumPhases-1:0] phase_mask_t;
  typedef logic [PhaseIdxW-1:0] phase_index_t;

  // Rotate right, so that bit 0 of the result is bit amount of the value
  function automatic phase_mask_t rotate_right(phase_mask_t value, phase_index_t amount);
    phase_mask_t rotated;
    for (int p = 0; p < NumPhases; p++) begin
      rotated[p] = value[phase_index_t'(p)+amount];
    end
    return rotated;
  endfunction

  // Rotate left, undoing rotate_right by the same amount
  function automatic phase_mask_t rotate_left(phase_mask_t value, phase_index_t amount);
    phase_mask_t rotated;
    for (int p = 0; p < NumPhases; p++) begin
      rotated[p] = value[phase_index_t'(p)-amount];
    end
    return rotated;
  endfunction

  // Isolate the lowest set bit
  function automatic phase_mask_t lowest_one(phase_mask_t value);
    return value & (~value + phase_mask_t'(1));
  endfunction

  // Index of the highest set bit, 0 for none
  function automatic phase_index_t highest_index(phase_mask_t value);
    phase_index_t found;
    found = '0;
    for (int p = 0; p < NumPhases; p++) begin
      if (value[p]) begin
        found = phase_index_t'(p);
      end
    end
    return found;
  endfunction

  // Index of a one-hot bit
  function automatic phase_index_t onehot_index(phase_mask_t value);
    phase_index_t found;
    found = '0;
    for (int p = 0; p < NumPhases; p++) begin
      if (value[p]) begin
        found = found | phase_index_t'(p);
      end
    end
    return found;
  endfunction

  // Count the set bits
  function automatic logic [PhaseIdxW:0] count_ones(phase_mask_t value);
    logic [PhaseIdxW:0] sum;
    sum = '0;
    for (int p = 0; p < NumPhases; p++) begin
      sum = sum + (PhaseIdxW + 1)'(value[p]);
    end
    return sum;
  endfunction

  // Rail running
  logic rail_on;
  logic rail_running;
  assign rail_on = (fault_ctrl_i.rail_state == RAIL_SOFTSTART) ||
                   (fault_ctrl_i.rail_state == RAIL_REGULATE);
  assign rail_running = rail_on && fault_ctrl_i.stages_enable;

  // Registered sequencer state
  phase_mask_t                               active_q;
  logic         [  PhaseIdxW:0]              active_count_q;
  phase_mask_t                               eligible_q;
  phase_mask_t                               start_q;
  logic                                      pending_q;
  phase_index_t                              rotation_base_q;
  logic         [NumPhases-1:0][MinOffW-1:0] off_gap_q;
  phase_mask_t                               boost_flag_q;

  // Take phases out and back
  phase_mask_t                               shed_mark;
  phase_mask_t                               wanted;
  phase_mask_t                               in_next;
  phase_mask_t                               active_next;
  phase_mask_t                               settled;
  takeout_e     [NumPhases-1:0]              takeout;
  phase_mask_t                               takeout_in;
  phase_mask_t                               shed_event;
  phase_mask_t                               add_event;
  phase_mask_t                               recal_event;

  assign wanted = timing_cfg_i.phase_en & ~shed_mark;

  mrt_phase_seq_takeout u_takeout (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .running_i    (rail_running),
      .wanted_i     (wanted),
      .busy_i       (ontime_out_i.busy),
      .start_i      (start_q),
      .done_i       (ontime_out_i.done),
      .fine_i       (fault_ctrl_i.fine_mode),
      .ready_i      (cal_ready_i.ready),
      .calibrating_i(cal_ready_i.calibrating),
      .takeout_o    (takeout),
      .in_next_o    (in_next),
      .active_next_o(active_next),
      .settled_o    (settled),
      .shed_o       (shed_event),
      .add_o        (add_event),
      .recal_o      (recal_event)
  );

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      takeout_in[p] = takeout[p] == TAKEOUT_IN;
    end
  end

  // Mark phases for shedding
  if (ENABLE_SHEDDING) begin : g_shed
    mrt_phase_seq_shed u_shed (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .shed_en_i       (limit_cfg_i.shed_en),
        .shed_threshold_i(limit_cfg_i.shed_threshold),
        .add_threshold_i (limit_cfg_i.add_threshold),
        .dwell_us_i      (limit_cfg_i.shed_dwell_us),
        .min_phases_i    (limit_cfg_i.min_phases),
        .us_tick_i       (ref_out_i.us_tick),
        .boost_i         (vloop_seq_i.boost),
        .shed_cancel_i   (vloop_seq_i.shed_cancel),
        .running_i       (rail_running),
        .phase_en_i      (timing_cfg_i.phase_en),
        .takeout_in_i    (takeout_in),
        .settled_i       (settled),
        .active_count_i  (active_count_q),
        .total_i         (isense_out_i.total_filtered),
        .shed_mark_o     (shed_mark)
    );
  end else begin : g_no_shed
    assign shed_mark = '0;

    // Leave the shedding inputs unconnected in this build
    logic unused_shed_inputs;
    assign unused_shed_inputs = ^{
        limit_cfg_i.shed_en,
        limit_cfg_i.shed_threshold,
        limit_cfg_i.add_threshold,
        limit_cfg_i.shed_dwell_us,
        limit_cfg_i.min_phases,
        ref_out_i.us_tick,
        vloop_seq_i.shed_cancel,
        isense_out_i.total_filtered,
        takeout_in,
        settled
    };
  end

  // Form the next active set
  phase_mask_t active_d;
  assign active_d = {NumPhases{rail_running}} & active_next;

  // Track the off-time gap in edges after each pulse-done
  // off_gap_q in cycle t is the gap between the last pulse-done edge and a
  // start at edge t + 3, which is a start picked in cycle t + 1.
  logic        [NumPhases-1:0]              off_gap_en;
  logic        [NumPhases-1:0][MinOffW-1:0] off_gap_d;
  phase_mask_t                              off_time_met;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      off_gap_en[p] = ontime_out_i.done[p] || (off_gap_q[p] != '1);
      off_gap_d[p] = ontime_out_i.done[p] ? OffFloor : off_gap_q[p] + 1'b1;
      off_time_met[p] = !ontime_out_i.busy[p] && !start_q[p] && !ontime_out_i.done[p] &&
                        (off_gap_q[p] >= timing_cfg_i.min_off);
    end
  end

  // Register eligibility for the next cycle's pick
  phase_mask_t eligible_d;
  // Line readiness gates only a return to rotation, inside the take-out
  // states, so a coarse-only line retrying in the background still switches.
  assign eligible_d = {NumPhases{rail_running}} & in_next & ~isense_out_i.oc_phase_now &
                      ~isense_out_i.ilim_phase_now & off_time_met;

  // Pick in rotation order from the registered eligibility
  phase_mask_t  pickable;
  phase_mask_t  pickable_rotated;
  phase_mask_t  first_rotated;
  phase_mask_t  boost_pick;
  phase_mask_t  boost_pick_rotated;
  logic         boost_pick_any;
  logic         request;
  logic         pick_any;
  phase_mask_t  start_d;
  phase_index_t rotation_base_d;

  // Mask the phases taken out in this cycle, so none is started after its
  // PHASE_EN bit clears or its shed mark sets.
  assign pickable = eligible_q & ~ontime_out_i.busy & ~start_q & wanted;
  assign pickable_rotated = rotate_right(pickable, rotation_base_q);
  assign first_rotated = lowest_one(pickable_rotated);
  assign request = pending_q || vloop_seq_i.trigger;
  assign pick_any = |pickable;

  // Start each phase once per boost episode
  assign boost_pick = {NumPhases{vloop_seq_i.boost}} & pickable & boost_flag_q;
  assign boost_pick_rotated = rotate_right(boost_pick, rotation_base_q);
  assign boost_pick_any = |boost_pick;

  always_comb begin
    if (boost_pick_any) begin
      start_d = boost_pick;
      rotation_base_d = rotation_base_q + highest_index(boost_pick_rotated) + 1'b1;
    end else if (request) begin
      start_d = rotate_left(first_rotated, rotation_base_q);
      rotation_base_d = rotation_base_q + onehot_index(first_rotated) + 1'b1;
    end else begin
      start_d = '0;
      rotation_base_d = rotation_base_q;
    end
  end

  // Hold an unserved request, dropped when the rail stops running
  logic pending_d;
  assign pending_d = rail_running && request && !(|start_d);

  logic rotation_en;
  assign rotation_en = boost_pick_any || (request && pick_any);

  // Set the boost flags while boost is low and clear them on starts under boost
  logic        boost_flag_en;
  phase_mask_t boost_flag_d;
  assign boost_flag_en = !vloop_seq_i.boost || (|start_d);
  assign boost_flag_d  = vloop_seq_i.boost ? (boost_flag_q & ~start_d) : '1;

  // Register the sequencer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q        <= '0;
      active_count_q  <= '0;
      eligible_q      <= '0;
      start_q         <= '0;
      pending_q       <= 1'b0;
      rotation_base_q <= '0;
      off_gap_q       <= '1;
      boost_flag_q    <= '1;
    end else begin
      active_q       <= active_d;
      active_count_q <= count_ones(active_d);
      eligible_q     <= eligible_d;
      start_q        <= start_d;
      pending_q      <= pending_d;
      if (rotation_en) begin
        rotation_base_q <= rotation_base_d;
      end
      if (boost_flag_en) begin
        boost_flag_q <= boost_flag_d;
      end
      for (int p = 0; p < NumPhases; p++) begin
        if (off_gap_en[p]) begin
          off_gap_q[p] <= off_gap_d[p];
        end
      end
    end
  end

  // Allow a timing commit between requests, or while no phase can take a start
  // A request held with no phase in IN would otherwise block the PHASE_EN write
  // that brings phases back. No phase is in IN now or at the next edge, so the
  // first pick after the commit sees only the new settings.
  logic between_requests;
  logic rotation_empty;
  assign between_requests       = !pending_q && !vloop_seq_i.trigger && !(|start_q);
  assign rotation_empty         = !(|takeout_in) && !(|in_next);

  assign timing_safe_o          = !rail_on || between_requests || rotation_empty;

  // Drive the outputs
  // The stage enables share the active flops, because a phase is active only
  // while the stages are enabled.
  assign seq_out_o.start        = start_q;
  assign seq_out_o.active       = active_q;
  assign seq_out_o.shed         = shed_event;
  assign seq_out_o.add          = add_event;
  assign seq_out_o.recal        = recal_event;
  assign seq_out_o.takeout      = takeout;
  assign seq_out_o.active_count = active_count_q;
  assign seq_out_o.pending      = pending_q;
  assign ps_en_o                = active_q;

  // Leave the fields that the sequencer does not read
  logic unused_inputs;
  assign unused_inputs = ^{
      timing_cfg_i.tsw,
      timing_cfg_i.min_on,
      timing_cfg_i.ins_offset,
      limit_cfg_i.ov_threshold,
      limit_cfg_i.ov_count,
      limit_cfg_i.ov_response,
      limit_cfg_i.uv_threshold,
      limit_cfg_i.uv_count,
      limit_cfg_i.uv_response,
      limit_cfg_i.oc_phase_limit,
      limit_cfg_i.oc_phase_count,
      limit_cfg_i.oc_phase_response,
      limit_cfg_i.oc_total_limit,
      limit_cfg_i.oc_total_count,
      limit_cfg_i.oc_total_response,
      limit_cfg_i.ot_limit,
      limit_cfg_i.ot_hysteresis,
      limit_cfg_i.ot_response,
      limit_cfg_i.hiccup_wait_us,
      limit_cfg_i.hiccup_max,
      limit_cfg_i.ilim_limit,
      limit_cfg_i.ilim_en,
      ref_out_i.code,
      ref_out_i.ramping,
      ref_out_i.ss_done,
      vloop_seq_i.boost_armed,
      ontime_out_i.on,
      ontime_out_i.bad_missing,
      ontime_out_i.bad_early,
      ontime_out_i.base_ton,
      ontime_out_i.vin_avg,
      ontime_out_i.eop_level,
      fault_ctrl_i.integ_hold,
      fault_ctrl_i.ov_mask,
      fault_ctrl_i.ss_restart,
      fault_ctrl_i.pgood,
      isense_out_i.total_valid,
      isense_out_i.oc_phase,
      isense_out_i.oc_total,
      isense_out_i.ot,
      isense_out_i.ot_clear
  };

endmodule
