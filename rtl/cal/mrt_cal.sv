// Calibration engine

module mrt_cal
  import mrt_pkg::*;
#(
    parameter bit ENABLE_TRACKING = 1'b1
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The replica ring clock is left unread in a build without tracking, and
    // the bundles below are shared with other units, which read the other fields.
    input  logic        [NumLines-1:0]            dl_ring_clk_i,
    input  cal_cfg_t                              cal_cfg_i,
    input  cmd_t                                  cmd_i,
    input  timing_cfg_t                           timing_cfg_i,
    input  seq_out_t                              seq_out_i,
    input  ontime_out_t                           ontime_out_i,
    input  fault_ctrl_t                           fault_ctrl_i,
    input  fault_cal_t                            fault_cal_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic        [NumLines-1:0][TrimW-1:0] dl_trim_o,
    output logic        [NumLines-1:0]            dl_ring_en_o,
    output cal_fault_t                            cal_fault_o,
    output cal_ready_t                            cal_ready_o,
    output cal_status_t                           cal_status_o
);

  localparam int unsigned NumBuilt = ENABLE_TRACKING ? NumLines : NumPhases;
  localparam logic [RetryW-1:0] RetryTop = RetryW'(MaxRetries);

  // Windows
  logic                                   ref_window_start;
  logic                                   ref_window_end;

  // Ring measurements
  logic       [ NumBuilt-1:0]             ring_window_valid;
  logic       [ NumBuilt-1:0][CountW-1:0] ring_window_count;
  logic       [ NumBuilt-1:0]             ring_health_valid;
  logic       [ NumBuilt-1:0][CountW-1:0] ring_health_count;
  logic       [ NumBuilt-1:0]             ring_stall;
  logic       [ NumBuilt-1:0]             ring_runaway;
  logic       [ NumBuilt-1:0]             ring_watch;
  logic       [ NumBuilt-1:0]             ring_en_d;
  logic       [ NumLines-1:0]             ring_en_q;

  // Attempt sequencers
  logic       [ NumBuilt-1:0]             sar_start;
  logic       [ NumBuilt-1:0]             sar_abort;
  logic       [ NumBuilt-1:0]             sar_ring_en;
  logic       [ NumBuilt-1:0]             sar_watch;
  logic       [ NumBuilt-1:0]             sar_health_start;
  logic       [ NumBuilt-1:0]             sar_trim_req;
  logic       [ NumBuilt-1:0][ TrimW-1:0] sar_trim_code;
  logic       [ NumBuilt-1:0]             sar_busy;
  logic       [ NumBuilt-1:0]             sar_result_valid;
  cause_e     [ NumBuilt-1:0]             sar_result_cause;
  logic       [ NumBuilt-1:0][ TrimW-1:0] sar_result_code;
  logic       [ NumBuilt-1:0][CountW-1:0] sar_result_count_k;
  logic       [ NumBuilt-1:0][CountW-1:0] sar_result_count_k1;
  logic       [ NumBuilt-1:0]             sar_aborted;
  logic       [ NumBuilt-1:0]             sar_pass;
  logic       [NumPhases-1:0]             sar_fail;

  // Replica tracker
  logic       [    TrimW-1:0]             track_trim;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker
  logic                                   track_active;
  // verilator lint_on UNUSEDSIGNAL
  logic                                   track_step_up;
  logic                                   track_step_down;
  logic                                   track_fail;
  cause_e                                 track_fail_cause;
  logic       [   CountW-1:0]             track_fail_first;
  logic       [   CountW-1:0]             track_fail_second;

  // Trims and readiness
  logic       [ NumLines-1:0][ TrimW-1:0] line_trim;
  logic       [NumPhases-1:0]             phase_delta_up;
  logic       [NumPhases-1:0]             phase_delta_down;
  logic       [NumPhases-1:0]             phase_ready;
  logic       [NumPhases-1:0]             phase_clip;
  logic       [NumPhases-1:0]             clip_logged_q;
  logic       [NumPhases-1:0]             trim_limit_q;

  // Control
  logic                                   ctrl_rail_off;
  logic                                   ctrl_rail_calibrate;
  logic                                   ctrl_rail_on;
  logic       [ NumBuilt-1:0]             ctrl_required;
  logic       [ NumBuilt-1:0]             ctrl_launched_q;
  logic       [ NumBuilt-1:0]             ctrl_startup;
  logic       [ NumBuilt-1:0]             ctrl_command;
  logic       [NumPhases-1:0]             ctrl_skip;
  logic       [NumPhases-1:0]             ctrl_in_rotation;
  logic       [NumPhases-1:0]             ctrl_kept;
  logic       [NumPhases-1:0]             ctrl_recal_pending_q;
  logic       [NumPhases-1:0]             ctrl_recal_go;
  logic       [NumPhases-1:0]             ctrl_abort;
  logic       [NumPhases-1:0]             ctrl_launch;
  logic       [ NumBuilt-1:0]             ctrl_accept;
  logic       [ NumBuilt-1:0]             ctrl_retry_accept;
  logic       [ NumBuilt-1:0]             ctrl_answer_wait_q;
  logic                                   ctrl_rail_latched;
  logic                                   ctrl_rail_off_q;
  logic                                   ctrl_rail_latched_q;
  logic                                   ctrl_rail_halt_entry;
  logic                                   ctrl_rail_leave_off;
  logic       [NumPhases-1:0]             ctrl_line_taken;

  // Retries held for the window grid
  logic       [ NumBuilt-1:0]             hold_q;
  logic       [ NumBuilt-1:0]             hold_window_seen_q;
  logic       [ NumBuilt-1:0]             hold_release;
  logic       [ NumBuilt-1:0]             hold_drop;
  logic       [ NumBuilt-1:0]             retry_launch;
  logic       [ NumBuilt-1:0]             fail_valid;
  logic       [ NumBuilt-1:0]             fail_calibrate_q;
  logic       [ NumBuilt-1:0]             fail_off_q;
  logic       [ NumBuilt-1:0]             answer_drop;

  // Results and table
  logic       [ NumLines-1:0]             line_busy;
  logic       [ NumBuilt-1:0]             line_waiting;
  logic       [ NumLines-1:0]             line_accept;
  logic       [ NumLines-1:0]             line_retry_accept;
  logic       [ NumLines-1:0]             line_pass;
  logic       [ NumLines-1:0]             result_valid;
  cause_e     [ NumLines-1:0]             result_cause;
  logic       [ NumLines-1:0][ TrimW-1:0] result_code;
  logic       [ NumLines-1:0][CountW-1:0] result_count_k;
  logic       [ NumLines-1:0][CountW-1:0] result_count_k1;
  logic       [ NumLines-1:0]             result_valid_q;
  cause_e     [ NumLines-1:0]             result_cause_q;
  cal_entry_t [ NumLines-1:0]             table_q;
  logic       [ NumLines-1:0]             table_passed;
  logic       [ NumLines-1:0]             table_gave_up;
  logic       [ NumLines-1:0]             first_done_q;
  logic                                   all_done;
  logic       [ NumLines-1:0]             skipped_q;

  // Time the windows
  mrt_cal_refcnt u_refcnt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .window_start_o(ref_window_start),
      .window_end_o  (ref_window_end)
  );

  // Build one ring and one attempt sequencer per line
  for (genvar line = 0; line < NumBuilt; line++) begin : g_line
    mrt_cal_ring u_ring (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .ring_clk_i    (dl_ring_clk_i[line]),
        .stall_limit_i (cal_cfg_i.stall_limit),
        .window_start_i(ref_window_start),
        .window_end_i  (ref_window_end),
        .watch_i       (ring_watch[line]),
        .health_start_i(sar_health_start[line]),
        .window_count_o(ring_window_count[line]),
        .window_valid_o(ring_window_valid[line]),
        .health_count_o(ring_health_count[line]),
        .health_valid_o(ring_health_valid[line]),
        .stall_o       (ring_stall[line]),
        .runaway_step_o(ring_runaway[line])
    );

    mrt_cal_sar u_sar (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .cal_cfg_i        (cal_cfg_i),
        .start_i          (sar_start[line]),
        .retry_i          (retry_launch[line]),
        .abort_i          (sar_abort[line]),
        .window_start_i   (ref_window_start),
        .window_count_i   (ring_window_count[line]),
        .window_valid_i   (ring_window_valid[line]),
        .health_count_i   (ring_health_count[line]),
        .health_valid_i   (ring_health_valid[line]),
        .stall_i          (ring_stall[line]),
        .runaway_step_i   (ring_runaway[line]),
        .trim_i           (line_trim[line]),
        .ring_en_o        (sar_ring_en[line]),
        .watch_o          (sar_watch[line]),
        .health_start_o   (sar_health_start[line]),
        .trim_req_o       (sar_trim_req[line]),
        .trim_code_o      (sar_trim_code[line]),
        .busy_o           (sar_busy[line]),
        .result_valid_o   (sar_result_valid[line]),
        .result_cause_o   (sar_result_cause[line]),
        .result_code_o    (sar_result_code[line]),
        .result_count_k_o (sar_result_count_k[line]),
        .result_count_k1_o(sar_result_count_k1[line]),
        .aborted_o        (sar_aborted[line])
    );

    assign sar_pass[line] = sar_result_valid[line] && (sar_result_cause[line] == CAUSE_NONE);
  end

  // Hand the trims to the phase lines
  for (genvar phase = 0; phase < NumPhases; phase++) begin : g_phase
    assign sar_fail[phase] = sar_result_valid[phase] && (sar_result_cause[phase] != CAUSE_NONE);

    mrt_cal_handoff u_handoff (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .sar_launch_i   (ctrl_launch[phase]),
        .sar_req_i      (sar_trim_req[phase]),
        .sar_code_i     (sar_trim_code[phase]),
        .pass_i         (sar_pass[phase]),
        .fail_i         (sar_fail[phase]),
        .abort_i        (ctrl_abort[phase]),
        .abort_keep_i   (table_passed[phase]),
        .delta_up_i     (phase_delta_up[phase]),
        .delta_down_i   (phase_delta_down[phase]),
        .active_i       (ctrl_in_rotation[phase]),
        .fine_i         (fault_ctrl_i.fine_mode[phase]),
        .start_i        (seq_out_i.start[phase]),
        .busy_i         (ontime_out_i.busy[phase]),
        .stages_enable_i(fault_ctrl_i.stages_enable),
        .done_i         (ontime_out_i.done[phase]),
        .ring_en_i      (ring_en_q[phase]),
        .eop_level_i    (ontime_out_i.eop_level[phase]),
        .trim_o         (line_trim[phase]),
        .ready_o        (phase_ready[phase]),
        .clip_o         (phase_clip[phase])
    );
  end

  // Report the first clipped delta of each phase after its last pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_logged_q <= '0;
      trim_limit_q  <= '0;
    end else begin
      clip_logged_q <= (clip_logged_q | phase_clip) & ~sar_pass[NumPhases-1:0];
      trim_limit_q  <= phase_clip & ~clip_logged_q;
    end
  end

  // Queue each replica step for the calibrated phases in fine mode
  assign phase_delta_up   = {NumPhases{track_step_up}} & table_passed[NumPhases-1:0] &
      fault_ctrl_i.fine_mode;
  assign phase_delta_down = {NumPhases{track_step_down}} & table_passed[NumPhases-1:0] &
      fault_ctrl_i.fine_mode;

  // Track the replica
  if (ENABLE_TRACKING) begin : g_track
    logic track_enable;
    logic track_ring_en;
    logic track_watch;

    assign track_enable = table_passed[ReplicaLine] && !table_gave_up[ReplicaLine] &&
        !sar_busy[ReplicaLine];

    mrt_cal_track u_track (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .cal_cfg_i          (cal_cfg_i),
        .enable_i           (track_enable),
        .freeze_i           (fault_cal_i.track_freeze),
        .rail_off_i         (ctrl_rail_off),
        .sar_req_i          (sar_trim_req[ReplicaLine]),
        .sar_code_i         (sar_trim_code[ReplicaLine]),
        .pass_i             (sar_pass[ReplicaLine]),
        .window_start_i     (ref_window_start),
        .window_count_i     (ring_window_count[ReplicaLine]),
        .window_valid_i     (ring_window_valid[ReplicaLine]),
        .stall_i            (ring_stall[ReplicaLine]),
        .runaway_step_i     (ring_runaway[ReplicaLine]),
        .trim_o             (track_trim),
        .ring_en_o          (track_ring_en),
        .watch_o            (track_watch),
        .tracking_o         (track_active),
        .step_up_o          (track_step_up),
        .step_down_o        (track_step_down),
        .fail_o             (track_fail),
        .fail_cause_o       (track_fail_cause),
        .fail_count_first_o (track_fail_first),
        .fail_count_second_o(track_fail_second)
    );

    assign ring_watch = sar_watch | {track_watch, {NumPhases{1'b0}}};
    assign ring_en_d  = sar_ring_en | {track_ring_en, {NumPhases{1'b0}}};
  end else begin : g_no_track
    assign track_trim        = TrimMid;
    assign track_active      = 1'b0;
    assign track_step_up     = 1'b0;
    assign track_step_down   = 1'b0;
    assign track_fail        = 1'b0;
    assign track_fail_cause  = CAUSE_NONE;
    assign track_fail_first  = '0;
    assign track_fail_second = '0;
    assign ring_watch        = sar_watch;
    assign ring_en_d         = sar_ring_en;
  end

  assign line_trim[ReplicaLine] = track_trim;

  // Drive the rings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_en_q <= '0;
    end else begin
      ring_en_q <= NumLines'(ring_en_d);
    end
  end

  // Start the lines for the rail
  // A line counts as launched once its attempt is accepted or a result comes
  // back, so a line that was already calibrating when the rail left OFF is
  // not started twice and a line enabled late in CALIBRATE still starts.
  assign ctrl_rail_off = (fault_ctrl_i.rail_state == RAIL_OFF);
  assign ctrl_rail_calibrate = (fault_ctrl_i.rail_state == RAIL_CALIBRATE);
  assign ctrl_rail_on        = (fault_ctrl_i.rail_state == RAIL_SOFTSTART) ||
      (fault_ctrl_i.rail_state == RAIL_REGULATE);
  assign ctrl_required = NumBuilt'({1'b1, timing_cfg_i.phase_en});
  assign ctrl_startup = {NumBuilt{ctrl_rail_calibrate}} & ctrl_required & ~ctrl_launched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_launched_q <= '0;
    end else if (ctrl_rail_off) begin
      ctrl_launched_q <= '0;
    end else begin
      ctrl_launched_q <= ctrl_launched_q | ctrl_accept | result_valid[NumBuilt-1:0];
    end
  end

  // Find the phases in rotation
  // The take-out state stays IN while the rail is off, so only active counts.
  assign ctrl_in_rotation = seq_out_i.active;

  // Start the lines of a command, skipping phases that run in fine mode
  // A phase left in rotation while the rail is not running becomes active,
  // with no ready check, as soon as the rail runs again, so it is skipped too.
  for (genvar phase = 0; phase < NumPhases; phase++) begin : g_kept
    assign ctrl_kept[phase] = ctrl_in_rotation[phase] ||
        (seq_out_i.takeout[phase] == TAKEOUT_IN) || (seq_out_i.takeout[phase] == TAKEOUT_DRAIN);
  end

  assign ctrl_skip    = {NumPhases{cmd_i.cal_start && !ctrl_rail_off}} &
      cmd_i.cal_mask[NumPhases-1:0] & ctrl_kept & fault_ctrl_i.fine_mode;
  assign ctrl_command = {NumBuilt{cmd_i.cal_start}} & cmd_i.cal_mask[NumBuilt-1:0] &
      ~NumBuilt'(ctrl_skip);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skipped_q <= '0;
    end else if (cmd_i.cal_start) begin
      skipped_q <= NumLines'(ctrl_skip);
    end
  end

  // Recalibrate a phase taken out of rotation once it is idle
  // The request waits for the phase to leave rotation with no pulse and for
  // its line to be free. It stays pending through the attempt and its retries
  // until the line passes or gives up, so a retry that the rail drops starts
  // the request again. It waits out LATCHED, where every answer is dropped and
  // a dead line would otherwise restart at once.
  assign ctrl_recal_go = ctrl_recal_pending_q & ~seq_out_i.add & ~ctrl_in_rotation &
      ~ontime_out_i.busy & ~seq_out_i.start & ~ctrl_line_taken & {NumPhases{!ctrl_rail_latched}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_recal_pending_q <= '0;
    end else begin
      ctrl_recal_pending_q <= (ctrl_recal_pending_q | seq_out_i.recal) & ~seq_out_i.add &
          ~sar_pass[NumPhases-1:0] & ~fault_cal_i.give_up[NumPhases-1:0];
    end
  end

  // Hold new starts off a line whose failed attempt awaits its answer
  // A start there, or while its retry is held, would reset the retry count
  // behind the fault manager's back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_answer_wait_q <= '0;
    end else begin
      for (int line = 0; line < NumBuilt; line++) begin
        if (fail_valid[line] || fault_cal_i.retry[line] || fault_cal_i.give_up[line]) begin
          ctrl_answer_wait_q[line] <= fail_valid[line];
        end
      end
    end
  end

  for (genvar line = 0; line < NumBuilt; line++) begin : g_fail
    assign fail_valid[line] = result_valid[line] && (result_cause[line] != CAUSE_NONE);
  end

  assign ctrl_line_taken = sar_busy[NumPhases-1:0] | ctrl_answer_wait_q[NumPhases-1:0] |
      hold_q[NumPhases-1:0];

  // Find the rail entering OFF or LATCHED
  // FAULT_OFF and HICCUP_WAIT keep a held retry. Both restart the rail by
  // themselves and their stages are disabled, so trial codes can go out at
  // any time and a degraded phase keeps recovering through them.
  assign ctrl_rail_latched = (fault_ctrl_i.rail_state == RAIL_LATCHED);

  // The rail leaves reset in OFF, which is no entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_rail_off_q     <= 1'b1;
      ctrl_rail_latched_q <= 1'b0;
    end else begin
      ctrl_rail_off_q     <= ctrl_rail_off;
      ctrl_rail_latched_q <= ctrl_rail_latched;
    end
  end

  assign ctrl_rail_halt_entry = (ctrl_rail_off && !ctrl_rail_off_q) ||
      (ctrl_rail_latched && !ctrl_rail_latched_q);
  assign ctrl_rail_leave_off = !ctrl_rail_off && ctrl_rail_off_q;

  // Note the rail state at each failed result
  // The rule for its retry follows the result, not the answer, so a failure
  // at the end of CALIBRATE still retries at once in SOFTSTART.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_calibrate_q <= '0;
      fail_off_q       <= '0;
    end else begin
      for (int line = 0; line < NumBuilt; line++) begin
        if (fail_valid[line]) begin
          fail_calibrate_q[line] <= ctrl_rail_calibrate;
          fail_off_q[line]       <= ctrl_rail_off;
        end
      end
    end
  end

  // Hold each background retry to the second window start after its answer
  // A stopped ring fails its retries in a few microseconds, so immediate
  // retries in operation would give up on an upset shorter than one window.
  // A failure in CALIBRATE retries at once to keep startup inside its budget.
  // A retry is dropped when the rail enters OFF or LATCHED, when it leaves
  // OFF, and when it is answered in LATCHED or on the other side of an OFF
  // boundary from its result. A held retry therefore never outlives OFF, and
  // the startup attempt calibrates the line from a retry count of 0.
  assign answer_drop = fault_cal_i.retry[NumBuilt-1:0] &
      ({NumBuilt{ctrl_rail_latched}} | (fail_off_q ^ {NumBuilt{ctrl_rail_off}}));
  assign hold_drop = ({NumBuilt{ctrl_rail_halt_entry || ctrl_rail_leave_off}} &
      (hold_q | fault_cal_i.retry[NumBuilt-1:0])) | answer_drop;
  assign hold_release = {NumBuilt{!ctrl_rail_halt_entry && !ctrl_rail_leave_off}} & hold_q &
      {NumBuilt{ref_window_start}} & hold_window_seen_q;
  assign retry_launch = hold_release |
      (fail_calibrate_q & fault_cal_i.retry[NumBuilt-1:0] & ~hold_drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q             <= '0;
      hold_window_seen_q <= '0;
    end else begin
      for (int line = 0; line < NumBuilt; line++) begin
        if (hold_drop[line] || hold_release[line]) begin
          hold_q[line] <= 1'b0;
        end else if (fault_cal_i.retry[line] && !fail_calibrate_q[line]) begin
          hold_q[line]             <= 1'b1;
          hold_window_seen_q[line] <= 1'b0;
        end else if (hold_q[line] && ref_window_start) begin
          hold_window_seen_q[line] <= 1'b1;
        end
      end
    end
  end

  // Issue starts, retries and aborts
  // Only a phase that returns in fine mode to a running rail aborts its
  // attempt. A coarse-only phase returns at once and its attempt runs on with
  // its retry count. An attempt is never aborted in CALIBRATE, where the
  // rail waits for its result.
  assign sar_start = (ctrl_startup | ctrl_command | NumBuilt'(ctrl_recal_go) |
      NumBuilt'(fault_cal_i.recover)) & ~ctrl_answer_wait_q & ~hold_q;
  assign ctrl_launch = sar_start[NumPhases-1:0] | retry_launch[NumPhases-1:0];
  assign ctrl_accept = sar_start & ~sar_busy;
  assign ctrl_retry_accept = retry_launch & ~sar_busy & ~sar_start;
  assign ctrl_abort = {NumPhases{ctrl_rail_on}} & seq_out_i.add & sar_busy[NumPhases-1:0] &
      ~sar_result_valid[NumPhases-1:0] & fault_ctrl_i.fine_mode;
  assign sar_abort = NumBuilt'(ctrl_abort);

  // Widen the line vectors to every line
  assign line_busy = NumLines'(sar_busy);
  assign line_waiting = fail_valid | ctrl_answer_wait_q | hold_q;
  assign line_accept = NumLines'(ctrl_accept);
  assign line_retry_accept = NumLines'(ctrl_retry_accept);
  assign line_pass = NumLines'(sar_pass);

  // Merge the replica tracker into the results of its line
  always_comb begin
    result_valid    = NumLines'(sar_result_valid);
    result_cause    = '0;
    result_code     = '0;
    result_count_k  = '0;
    result_count_k1 = '0;
    for (int line = 0; line < NumBuilt; line++) begin
      result_cause[line]    = sar_result_cause[line];
      result_code[line]     = sar_result_code[line];
      result_count_k[line]  = sar_result_count_k[line];
      result_count_k1[line] = sar_result_count_k1[line];
    end
    if (track_fail) begin
      result_valid[ReplicaLine]    = 1'b1;
      result_cause[ReplicaLine]    = track_fail_cause;
      result_code[ReplicaLine]     = track_trim;
      result_count_k[ReplicaLine]  = track_fail_first;
      result_count_k1[ReplicaLine] = track_fail_second;
    end
  end

  // Register the results for the fault manager
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= '0;
      result_cause_q <= '0;
    end else begin
      result_valid_q <= result_valid;
      result_cause_q <= result_cause;
    end
  end

  // Keep one table entry per line
  for (genvar line = 0; line < NumLines; line++) begin : g_table
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        table_q[line].code       <= TrimMid;
        table_q[line].count_k    <= '0;
        table_q[line].count_k1   <= '0;
        table_q[line].last_cause <= CAUSE_NONE;
        table_q[line].passed     <= 1'b0;
      end else if (result_valid[line]) begin
        table_q[line].code       <= result_code[line];
        table_q[line].count_k    <= result_count_k[line];
        table_q[line].count_k1   <= result_count_k1[line];
        table_q[line].last_cause <= result_cause[line];
        table_q[line].passed     <= (result_cause[line] == CAUSE_NONE);
      end
    end

    // Count retries from each fresh start, or from a tracking failure
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        table_q[line].retries <= '0;
      end else if (line_accept[line] || (track_fail && (line == ReplicaLine))) begin
        table_q[line].retries <= '0;
      end else if (line_retry_accept[line] && (table_q[line].retries != RetryTop)) begin
        table_q[line].retries <= table_q[line].retries + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        table_q[line].gave_up <= 1'b0;
      end else if ((fault_cal_i.give_up[line] && (line < NumBuilt)) || line_pass[line]) begin
        table_q[line].gave_up <= !line_pass[line];
      end
    end

    assign table_passed[line]  = table_q[line].passed;
    assign table_gave_up[line] = table_q[line].gave_up;
  end

  // Count first results since the rail left OFF
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_done_q <= '0;
    end else if (ctrl_rail_off) begin
      first_done_q <= '0;
    end else begin
      first_done_q <= first_done_q | result_valid;
    end
  end

  // Release soft-start once every required line has a result
  assign all_done = !ctrl_rail_off && ((first_done_q[NumBuilt-1:0] | ~ctrl_required) == '1);

  // Drive the outputs
  assign dl_trim_o = line_trim;
  assign dl_ring_en_o = ring_en_q;

  assign cal_fault_o.result_valid = result_valid_q;
  assign cal_fault_o.result_cause = result_cause_q;
  assign cal_fault_o.aborted = NumLines'(sar_aborted | hold_drop);
  assign cal_fault_o.replica_step = track_step_up || track_step_down;
  assign cal_fault_o.trim_limit = trim_limit_q;

  assign cal_ready_o.ready = phase_ready;
  assign cal_ready_o.calibrating = sar_busy[NumPhases-1:0];

  assign cal_status_o.busy = line_busy;
  assign cal_status_o.waiting = NumLines'(line_waiting);
  assign cal_status_o.passed = table_passed;
  assign cal_status_o.failed = table_gave_up;
  assign cal_status_o.skipped = skipped_q;
  assign cal_status_o.all_done = all_done;

  for (genvar line = 0; line < NumLines; line++) begin : g_entry
    assign cal_status_o.table_entries[line] = table_q[line];
  end

endmodule
