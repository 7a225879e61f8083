// Retry counters and timing mode

module mrt_fault_mode
  import mrt_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic       [ NumLines-1:0]              result_valid_i,
    input  cause_e     [ NumLines-1:0]              result_cause_i,
    input  logic       [ NumLines-1:0]              aborted_i,
    input  logic       [NumPhases-1:0]              trim_limit_i,
    input  logic                                    rail_off_i,
    input  logic       [NumPhases-1:0]              ready_i,
    input  logic       [NumPhases-1:0]              busy_i,
    input  logic       [NumPhases-1:0]              done_i,
    input  logic       [NumPhases-1:0]              bad_missing_i,
    input  logic       [NumPhases-1:0]              bad_early_i,
    output fault_cal_t                              fault_cal_o,
    output logic       [NumPhases-1:0]              fine_mode_o,
    output logic       [ NumLines-1:0]              line_raise_o,
    output cause_e     [ NumLines-1:0]              line_cause_o,
    output action_e    [ NumLines-1:0]              line_action_o,
    output logic       [ NumLines-1:0][RepeatW-1:0] line_repeats_o,
    output logic       [NumPhases-1:0]              phase_raise_o,
    output cause_e     [NumPhases-1:0]              phase_cause_o,
    output action_e    [NumPhases-1:0]              phase_action_o,
    output logic       [NumPhases-1:0][RepeatW-1:0] phase_repeats_o
);

  localparam logic [RetryW-1:0] RetryLimit = RetryW'(MaxRetries);

  // Length of a run of bad pulses, saturating at two
  typedef enum logic [1:0] {
    RUN_CLEAN  = 2'd0,
    RUN_FIRST  = 2'd1,
    RUN_SECOND = 2'd2
  } bad_run_e;

  // Sort attempt results
  logic [NumLines-1:0] attempt_pass;
  logic [NumLines-1:0] attempt_fail;

  always_comb begin
    for (int l = 0; l < NumLines; l++) begin
      attempt_pass[l] = result_valid_i[l] && (result_cause_i[l] == CAUSE_NONE);
      attempt_fail[l] = result_valid_i[l] && (result_cause_i[l] != CAUSE_NONE);
    end
  end

  // Answer each failed attempt with a retry or a give-up
  logic [NumLines-1:0][RetryW-1:0] retries_q;
  logic [NumLines-1:0][RetryW-1:0] retries_d;
  logic [NumLines-1:0]             retries_en;
  logic [NumLines-1:0]             retry_d;
  logic [NumLines-1:0]             give_up_d;
  logic [NumLines-1:0]             retry_q;
  logic [NumLines-1:0]             give_up_q;
  logic [NumLines-1:0]             gave_up_q;

  always_comb begin
    for (int l = 0; l < NumLines; l++) begin
      retry_d[l]        = attempt_fail[l] && (retries_q[l] < RetryLimit);
      give_up_d[l]      = attempt_fail[l] && (retries_q[l] >= RetryLimit);
      // A dropped retry or an aborted attempt also starts the count again
      retries_en[l]     = result_valid_i[l] || aborted_i[l];
      retries_d[l]      = retry_d[l] ? retries_q[l] + 1'b1 : '0;

      line_raise_o[l]   = attempt_fail[l] && !gave_up_q[l];
      line_cause_o[l]   = result_cause_i[l];
      line_repeats_o[l] = RepeatW'(retries_q[l]) + 1'b1;
      if (retry_d[l]) begin
        line_action_o[l] = ACT_RETRY;
      end else if (l == ReplicaLine) begin
        line_action_o[l] = ACT_TRACK_FREEZE;
      end else begin
        line_action_o[l] = ACT_COARSE_ONLY;
      end
    end

    // Log a phase trim held at 0 or 63 against its line
    // A clipped delta never meets a failed result of its line, because a
    // failure empties the queue and leaves the phase coarse-only.
    for (int p = 0; p < NumPhases; p++) begin
      if (trim_limit_i[p] && !attempt_fail[p]) begin
        line_raise_o[p]   = 1'b1;
        line_cause_o[p]   = CAUSE_TRIM_LIMIT;
        line_action_o[p]  = ACT_LOGGED;
        line_repeats_o[p] = RepeatW'(1);
      end
    end
  end

  // Keep a line that gave up out of the log until it passes or the rail is off
  // Each take-out of its phase starts a fresh attempt, so a dead line would
  // otherwise log four entries at every shed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gave_up_q <= '0;
    end else if (rail_off_i) begin
      gave_up_q <= '0;
    end else begin
      gave_up_q <= (gave_up_q | give_up_d) & ~attempt_pass;
    end
  end

  // Freeze tracking from a replica give-up to its next pass
  logic track_freeze_q;
  logic track_freeze_en;
  logic [NumPhases-1:0] recover_q;
  assign track_freeze_en = give_up_d[ReplicaLine] || attempt_pass[ReplicaLine];

  // Follow each phase through its runs of bad pulses
  bad_run_e [NumPhases-1:0] bad_run_q;
  bad_run_e [NumPhases-1:0] bad_run_d;
  logic     [NumPhases-1:0] bad_run_en;
  logic     [NumPhases-1:0] bad_pulse;
  logic     [NumPhases-1:0] bad_second;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      bad_pulse[p]  = bad_missing_i[p] || bad_early_i[p];
      bad_second[p] = bad_pulse[p] && (bad_run_q[p] == RUN_FIRST);
      bad_run_en[p] = bad_pulse[p] || done_i[p];
      if (!bad_pulse[p]) begin
        bad_run_d[p] = RUN_CLEAN;
      end else if (bad_run_q[p] == RUN_CLEAN) begin
        bad_run_d[p] = RUN_FIRST;
      end else begin
        bad_run_d[p] = RUN_SECOND;
      end

      phase_raise_o[p] = bad_pulse[p] && (bad_run_q[p] != RUN_SECOND);
      phase_cause_o[p] = bad_early_i[p] ? CAUSE_EOP_EARLY : CAUSE_EOP_MISSING;
      if (bad_second[p]) begin
        phase_action_o[p]  = ACT_COARSE_ONLY;
        phase_repeats_o[p] = RepeatW'(2);
      end else begin
        phase_action_o[p]  = ACT_LOGGED;
        phase_repeats_o[p] = RepeatW'(1);
      end
    end
  end

  // Move each phase between coarse-only and fine mode
  // A pass arms fine mode, which takes effect once the line reports ready and
  // the phase has no pulse in progress, so a switching phase changes at a
  // pulse-done.
  timing_mode_e [NumPhases-1:0] mode_q;
  timing_mode_e [NumPhases-1:0] mode_d;
  logic         [NumPhases-1:0] mode_en;
  logic         [NumPhases-1:0] fine_armed_q;
  logic         [NumPhases-1:0] fine_armed_d;
  logic         [NumPhases-1:0] fine_armed_en;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      mode_en[p]       = 1'b0;
      mode_d[p]        = mode_q[p];
      fine_armed_en[p] = 1'b0;
      fine_armed_d[p]  = fine_armed_q[p];
      if (attempt_fail[p] || bad_second[p]) begin
        mode_en[p]       = 1'b1;
        mode_d[p]        = MODE_COARSE;
        fine_armed_en[p] = 1'b1;
        fine_armed_d[p]  = 1'b0;
      end else if ((attempt_pass[p] || fine_armed_q[p]) && ready_i[p] && !busy_i[p]) begin
        mode_en[p]       = 1'b1;
        mode_d[p]        = MODE_FINE;
        fine_armed_en[p] = 1'b1;
        fine_armed_d[p]  = 1'b0;
      end else if (attempt_pass[p]) begin
        fine_armed_en[p] = 1'b1;
        fine_armed_d[p]  = 1'b1;
      end
    end
  end

  // Register counters, modes and answers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retries_q      <= '0;
      retry_q        <= '0;
      give_up_q      <= '0;
      track_freeze_q <= 1'b0;
      fine_armed_q   <= '0;
      recover_q      <= '0;
      for (int p = 0; p < NumPhases; p++) begin
        bad_run_q[p] <= RUN_CLEAN;
        mode_q[p]    <= MODE_COARSE;
      end
    end else begin
      retry_q   <= retry_d;
      give_up_q <= give_up_d;
      recover_q <= bad_second;
      if (track_freeze_en) begin
        track_freeze_q <= give_up_d[ReplicaLine];
      end
      for (int l = 0; l < NumLines; l++) begin
        if (retries_en[l]) begin
          retries_q[l] <= retries_d[l];
        end
      end
      for (int p = 0; p < NumPhases; p++) begin
        if (bad_run_en[p]) begin
          bad_run_q[p] <= bad_run_d[p];
        end
        if (mode_en[p]) begin
          mode_q[p] <= mode_d[p];
        end
        if (fine_armed_en[p]) begin
          fine_armed_q[p] <= fine_armed_d[p];
        end
      end
    end
  end

  // Drive the outputs
  assign fault_cal_o.recover      = recover_q;
  assign fault_cal_o.retry        = retry_q;
  assign fault_cal_o.give_up      = give_up_q;
  assign fault_cal_o.track_freeze = track_freeze_q;

  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      fine_mode_o[p] = mode_q[p] == MODE_FINE;
    end
  end

endmodule
