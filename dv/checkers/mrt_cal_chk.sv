// Calibration engine checker

// verilator lint_off SYNCASYNCNET
// The assertions are disabled by the asynchronous reset of the design they watch.

module mrt_cal_chk
  import mrt_pkg::*;
#(
    parameter bit ENABLE_TRACKING = 1'b1
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // Bundles are bound whole, and only the fields under check are read.
    input cal_cfg_t                              cal_cfg_i,
    input seq_out_t                              seq_out_i,
    input ontime_out_t                           ontime_out_i,
    input fault_ctrl_t                           fault_ctrl_i,
    input logic        [NumLines-1:0][TrimW-1:0] dl_trim_o,
    input logic        [NumLines-1:0]            dl_ring_en_o,
    input cal_fault_t                            cal_fault_o,
    input cal_ready_t                            cal_ready_o,
    input cal_status_t                           cal_status_o,
    input fault_cal_t                            fault_cal_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                  window_start,
    input logic                                  track_active
);

  localparam int unsigned DevW = CountW + 2;
  localparam int unsigned MaxAttemptCycles = 41900;
  localparam int unsigned AgeW = $clog2(MaxAttemptCycles + 2);

  cal_entry_t [ NumLines-1:0]           chk_entry;
  logic       [ NumLines-1:0]           chk_busy_prev_q;
  logic                                 chk_track_prev_q;
  logic                                 chk_finished_q;
  logic       [ NumLines-1:0]           chk_fell;
  logic       [ NumLines-1:0]           chk_bracket;
  logic       [NumPhases-1:0]           chk_rotation;
  logic       [NumPhases-1:0]           chk_placed_q;
  logic                                 chk_calibrate;
  logic                                 chk_off_q;
  logic                                 chk_latched_q;
  logic                                 chk_halt_entry;
  logic                                 chk_leave_off;
  logic                                 chk_edge;
  logic                                 chk_calibrate_prev_q;
  logic       [ NumLines-1:0]           chk_fail_at_once_q;
  logic       [ NumLines-1:0]           chk_fail_off_q;
  logic       [ NumLines-1:0]           chk_failed;
  logic       [ NumLines-1:0]           chk_drop;
  logic                                 chk_fault_state;
  logic       [ NumLines-1:0]           chk_held_q;
  logic       [ NumLines-1:0]           chk_seen_q;
  logic       [ NumLines-1:0]           chk_due;
  logic       [NumPhases-1:0]           chk_launching_q;
  logic       [NumPhases-1:0]           chk_launch_pulse;
  logic       [ NumLines-1:0][AgeW-1:0] chk_age_q;

  // Unpack the table
  for (genvar line = 0; line < NumLines; line++) begin : g_entry
    assign chk_entry[line] = cal_entry_t'(cal_status_o.table_entries[line]);
  end

  // Keep the previous cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_busy_prev_q  <= '0;
      chk_track_prev_q <= 1'b0;
      chk_finished_q   <= 1'b0;
    end else begin
      chk_busy_prev_q  <= cal_status_o.busy;
      chk_track_prev_q <= track_active;
      chk_finished_q   <= chk_finished_q || (|chk_fell);
    end
  end

  assign chk_fell = chk_busy_prev_q & ~cal_status_o.busy;

  // Judge the bracket of each result
  always_comb begin
    for (int line = 0; line < NumLines; line++) begin
      logic signed [DevW-1:0] dev_k;
      logic signed [DevW-1:0] dev_k1;
      logic        [DevW-1:0] dist_k;
      logic        [DevW-1:0] dist_k1;
      dev_k = DevW'(chk_entry[line].count_k) - DevW'(cal_cfg_i.target_count);
      dev_k1 = DevW'(chk_entry[line].count_k1) - DevW'(cal_cfg_i.target_count);
      dist_k = dev_k[DevW-1] ? -dev_k : dev_k;
      dist_k1 = dev_k1[DevW-1] ? -dev_k1 : dev_k1;
      chk_bracket[line] = (dev_k >= -DevW'(1)) && (dev_k1 <= DevW'(0)) &&
          ((dist_k <= DevW'(cal_cfg_i.bracket_limit)) ||
           (dist_k1 <= DevW'(cal_cfg_i.bracket_limit)));
    end
  end

  // Follow each phase into rotation and to its first start there
  for (genvar phase = 0; phase < NumPhases; phase++) begin : g_rotation
    assign chk_rotation[phase] = seq_out_i.active[phase];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chk_placed_q[phase] <= 1'b0;
      end else if (!chk_rotation[phase]) begin
        chk_placed_q[phase] <= 1'b0;
      end else if (seq_out_i.start[phase]) begin
        chk_placed_q[phase] <= 1'b1;
      end
    end
  end

  // Note the pulses that launch their line, those started in fine mode, up to
  // their pulse-done or the stage disable that cuts them
  for (genvar phase = 0; phase < NumPhases; phase++) begin : g_launching
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chk_launching_q[phase] <= 1'b0;
      end else if (seq_out_i.start[phase] || !ontime_out_i.busy[phase] ||
                   !fault_ctrl_i.stages_enable) begin
        chk_launching_q[phase] <= seq_out_i.start[phase] && fault_ctrl_i.fine_mode[phase] &&
            fault_ctrl_i.stages_enable;
      end
    end

    assign chk_launch_pulse[phase] = (seq_out_i.start[phase] && fault_ctrl_i.fine_mode[phase]) ||
        (ontime_out_i.busy[phase] && !ontime_out_i.done[phase] && chk_launching_q[phase]);
  end

  // Check the phase trims
  // A phase back in rotation may take its restored trim and queued deltas
  // before its first start, so the one-LSB rule holds from that start.
  for (genvar phase = 0; phase < NumPhases; phase++) begin : g_phase
    trim_one_lsb_in_fine :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (fault_ctrl_i.fine_mode[phase] && chk_rotation[phase] && chk_placed_q[phase]) |=>
        ((dl_trim_o[phase] == $past(
        dl_trim_o[phase]
    )) || (dl_trim_o[phase] == $past(
        dl_trim_o[phase]
    ) + 1'b1) || (dl_trim_o[phase] == $past(
        dl_trim_o[phase]
    ) - 1'b1)))
    else $error("phase %0d: fine-mode trim moved by more than one LSB", phase);

    trim_still_in_pulse :
    assert property (@(posedge clk_i) disable iff (!rst_ni) chk_launch_pulse[phase] |=>
        (dl_trim_o[phase] == $past(
        dl_trim_o[phase]
    )))
    else
      $error(
          "phase %0d: trim changed between the start and pulse-done of a launching pulse", phase
      );

    no_sar_write_in_rotation :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (cal_status_o.busy[phase] && fault_ctrl_i.fine_mode[phase] && chk_rotation[phase]) |=>
        (dl_trim_o[phase] == $past(
        dl_trim_o[phase]
    )))
    else $error("phase %0d: attempt wrote the trim of a fine-mode phase in rotation", phase);

    fine_entry_line_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (fault_ctrl_i.fine_mode[phase] && chk_rotation[phase] && !$past(
        chk_rotation[phase]
    )) |-> (!$past(
        cal_status_o.busy[phase]
    ) && !cal_status_o.busy[phase]))
    else $error("phase %0d: entered rotation in fine mode while an attempt held its line", phase);

    ready_ring_off :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cal_ready_o.ready[phase] |-> (!dl_ring_en_o[phase] && !ontime_out_i.eop_level[phase]))
    else $error("phase %0d: ready with the ring on or end of pulse high", phase);

    calibrating_is_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cal_ready_o.calibrating[phase] == cal_status_o.busy[phase])
    else $error("phase %0d: calibrating differs from busy", phase);
  end

  // Check every line
  for (genvar line = 0; line < NumLines; line++) begin : g_line
    pass_brackets_target :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (cal_fault_o.result_valid[line] && (cal_fault_o.result_cause[line] == CAUSE_NONE)) |->
        (chk_bracket[line] && chk_entry[line].passed && !dl_ring_en_o[line] &&
         (dl_trim_o[line] == chk_entry[line].code)))
    else $error("line %0d: pass without a bracket of the target", line);

    fail_has_no_pass :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (cal_fault_o.result_valid[line] && (cal_fault_o.result_cause[line] != CAUSE_NONE)) |->
        (!chk_entry[line].passed && (chk_entry[line].last_cause == cal_fault_o.result_cause[line])))
    else $error("line %0d: failed result recorded as a pass", line);

    result_one_cycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cal_fault_o.result_valid[line] |=> !cal_fault_o.result_valid[line])
    else $error("line %0d: result strobe longer than one cycle", line);

    attempt_ends_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_fell[line] |-> (cal_fault_o.result_valid[line] != cal_fault_o.aborted[line]))
    else $error("line %0d: attempt ended without exactly one result or abort", line);

    abort_ends_attempt :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cal_fault_o.aborted[line] |-> ((chk_fell[line] && (line < NumPhases)) || chk_drop[line]))
    else $error("line %0d: abort outside an attempt or a held retry", line);
  end

  // Follow each retry from its answer to its launch
  // The rail state in the cycle before the registered result decides the rule.
  // A failure in CALIBRATE retries at once, any other is held to the second
  // window start after the answer. Entering OFF or LATCHED, leaving OFF, an
  // answer in LATCHED and an answer across an OFF boundary drop the retry.
  assign chk_calibrate = (fault_ctrl_i.rail_state == RAIL_CALIBRATE);
  assign chk_halt_entry = ((fault_ctrl_i.rail_state == RAIL_OFF) && !chk_off_q) ||
      ((fault_ctrl_i.rail_state == RAIL_LATCHED) && !chk_latched_q);
  assign chk_leave_off = (fault_ctrl_i.rail_state != RAIL_OFF) && chk_off_q;
  assign chk_edge = chk_halt_entry || chk_leave_off;
  assign chk_fault_state = (fault_ctrl_i.rail_state == RAIL_FAULT_OFF) ||
      (fault_ctrl_i.rail_state == RAIL_HICCUP_WAIT);

  for (genvar line = 0; line < NumLines; line++) begin : g_drop
    assign chk_failed[line] = cal_fault_o.result_valid[line] &&
        (cal_fault_o.result_cause[line] != CAUSE_NONE);
    assign chk_drop[line] = (chk_edge && (chk_held_q[line] || fault_cal_i.retry[line])) ||
        (fault_cal_i.retry[line] && ((fault_ctrl_i.rail_state == RAIL_LATCHED) ||
        (chk_fail_off_q[line] != (fault_ctrl_i.rail_state == RAIL_OFF))));
  end

  assign chk_due = chk_held_q & {NumLines{!chk_edge && window_start}} & chk_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_off_q            <= 1'b1;
      chk_latched_q        <= 1'b0;
      chk_calibrate_prev_q <= 1'b0;
      chk_fail_at_once_q   <= '0;
      chk_fail_off_q       <= '0;
      chk_held_q           <= '0;
      chk_seen_q           <= '0;
    end else begin
      chk_off_q            <= (fault_ctrl_i.rail_state == RAIL_OFF);
      chk_latched_q        <= (fault_ctrl_i.rail_state == RAIL_LATCHED);
      chk_calibrate_prev_q <= chk_calibrate;
      for (int line = 0; line < NumLines; line++) begin
        if (chk_failed[line]) begin
          chk_fail_at_once_q[line] <= chk_calibrate_prev_q;
          chk_fail_off_q[line]     <= chk_off_q;
        end
        if (chk_drop[line] || chk_due[line]) begin
          chk_held_q[line] <= 1'b0;
        end else if (fault_cal_i.retry[line] && !chk_fail_at_once_q[line]) begin
          chk_held_q[line] <= 1'b1;
          chk_seen_q[line] <= 1'b0;
        end else if (chk_held_q[line] && window_start) begin
          chk_seen_q[line] <= 1'b1;
        end
      end
    end
  end

  for (genvar line = 0; line < NumLines; line++) begin : g_retry
    retry_at_once_after_calibrate :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (fault_cal_i.retry[line] && chk_fail_at_once_q[line] && !chk_drop[line]) |=>
        cal_status_o.busy[line])
    else $error("line %0d: retry of a failure in CALIBRATE did not start at once", line);

    retry_held_not_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ((chk_held_q[line] && !chk_due[line]) ||
        (fault_cal_i.retry[line] && (!chk_fail_at_once_q[line] || chk_drop[line]))) |=>
        !cal_status_o.busy[line])
    else $error("line %0d: held retry started before its second window start", line);

    retry_starts_when_due :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_due[line] |=> cal_status_o.busy[line])
    else $error("line %0d: held retry did not start at its second window start", line);

    retry_ring_on_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_due[line] |-> ##[3:4] dl_ring_en_o[line])
    else $error("line %0d: held retry ring not enabled 3 or 4 edges after its window start", line);

    retry_dropped_at_halt :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_drop[line] |-> cal_fault_o.aborted[line])
    else $error("line %0d: retry not dropped across OFF or in LATCHED", line);

    retry_kept_in_fault_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (chk_fault_state && (chk_held_q[line] || fault_cal_i.retry[line])) |->
        !cal_fault_o.aborted[line])
    else $error("line %0d: held retry dropped in FAULT_OFF or HICCUP_WAIT", line);

    waiting_until_answered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (chk_failed[line] || chk_held_q[line]) |-> cal_status_o.waiting[line])
    else $error("line %0d: failed attempt or held retry not shown as waiting", line);

    retry_cover_held :
    cover property (@(posedge clk_i) disable iff (!rst_ni) chk_due[line] && !chk_calibrate);

    retry_cover_held_in_off :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        chk_due[line] && (fault_ctrl_i.rail_state == RAIL_OFF));

    // Time each attempt from its start to its result
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chk_age_q[line] <= '0;
      end else if (!cal_status_o.busy[line]) begin
        chk_age_q[line] <= '0;
      end else if (chk_age_q[line] <= AgeW'(MaxAttemptCycles)) begin
        chk_age_q[line] <= chk_age_q[line] + 1'b1;
      end
    end

    attempt_length :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_age_q[line] <= AgeW'(MaxAttemptCycles))
    else $error("line %0d: attempt longer than %0d cycles", line, MaxAttemptCycles);
  end

  // Cover a held retry whose window start falls in a pulse of its phase
  for (genvar phase = 0; phase < NumPhases; phase++) begin : g_retry_pulse
    retry_cover_in_pulse :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        chk_due[phase] && ontime_out_i.busy[phase] && !fault_ctrl_i.fine_mode[phase]);
  end

  // Check the ring enables and results against the previous cycle
  for (genvar line = 0; line < NumLines; line++) begin : g_ring
    if (line == ReplicaLine) begin : g_replica
      result_ends_attempt :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (cal_fault_o.result_valid[line] && !chk_fell[line]) |->
          (chk_track_prev_q && (cal_fault_o.result_cause[line] != CAUSE_NONE)))
      else $error("replica: result outside an attempt and outside tracking");

      ring_only_when_used :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          dl_ring_en_o[line] |-> (chk_busy_prev_q[line] || chk_track_prev_q))
      else $error("replica: ring on while neither calibrating nor tracking");
    end else begin : g_phase_line
      result_ends_attempt :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          cal_fault_o.result_valid[line] |-> chk_fell[line])
      else $error("line %0d: result outside an attempt", line);

      ring_only_when_used :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          dl_ring_en_o[line] |-> chk_busy_prev_q[line])
      else $error("line %0d: ring on while not calibrating", line);
    end
  end

  // Check the startup status
  all_done_after_attempt :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cal_status_o.all_done |-> (chk_finished_q || (|chk_fell)))
  else $error("all_done before any attempt has finished");

  all_done_rail_on :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cal_status_o.all_done |-> (fault_ctrl_i.rail_state != RAIL_OFF))
  else $error("all_done while the rail is off");

  // Check the idle replica of a build without tracking
  if (!ENABLE_TRACKING) begin : g_no_track
    replica_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (!dl_ring_en_o[ReplicaLine] && (dl_trim_o[ReplicaLine] == TrimMid) &&
         !cal_fault_o.result_valid[ReplicaLine] && !cal_status_o.busy[ReplicaLine] &&
         !cal_fault_o.replica_step))
    else $error("replica active in a build without tracking");
  end

endmodule
