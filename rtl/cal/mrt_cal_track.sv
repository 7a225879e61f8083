// Replica tracking

module mrt_cal_track
  import mrt_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The bracket limit of the configuration is read by the attempt sequencer.
    input  cal_cfg_t              cal_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  enable_i,
    input  logic                  freeze_i,
    input  logic                  rail_off_i,
    input  logic                  sar_req_i,
    input  logic     [ TrimW-1:0] sar_code_i,
    input  logic                  pass_i,
    input  logic                  window_start_i,
    input  logic     [CountW-1:0] window_count_i,
    input  logic                  window_valid_i,
    input  logic                  stall_i,
    input  logic                  runaway_step_i,
    output logic     [ TrimW-1:0] trim_o,
    output logic                  ring_en_o,
    output logic                  watch_o,
    output logic                  tracking_o,
    output logic                  step_up_o,
    output logic                  step_down_o,
    output logic                  fail_o,
    output cause_e                fail_cause_o,
    output logic     [CountW-1:0] fail_count_first_o,
    output logic     [CountW-1:0] fail_count_second_o
);

  localparam int unsigned TimerW = 6;
  localparam logic [TimerW-1:0] RingSettleCycles = TimerW'(32);
  localparam logic [TimerW-1:0] TrimSettleCycles = TimerW'(8);
  localparam int unsigned DevW = CountW + 1;
  localparam int unsigned BandW = CountW + 2;
  localparam int unsigned CodeW = TrimW + 1;
  localparam int unsigned OffsetW = TrimW + 2;
  localparam logic [CodeW-1:0] CodeLowRail = '0;
  localparam logic [CodeW-1:0] CodeHighRail = CodeW'({TrimW{1'b1}});

  // Tracking states
  typedef enum logic [3:0] {
    TRACK_IDLE,
    TRACK_SETTLE,
    TRACK_WAIT,
    TRACK_MEASURE,
    TRACK_COMPARE,
    TRACK_AGREE,
    TRACK_OFFSET,
    TRACK_DRIFT,
    TRACK_FAIL
  } track_state_e;

  track_state_e               track_state_q;
  track_state_e               track_state_d;
  logic                       track_watching;
  logic                       track_fail;
  cause_e                     track_fail_cause;
  logic                       track_step;
  logic                       track_keep_pair;
  logic                       track_drop_pair;

  // Timers
  logic         [ TimerW-1:0] track_timer_q;
  logic         [ TimerW-1:0] track_trim_age_q;
  logic                       track_settle_end;
  logic                       track_trim_settled;

  // Trim and calibrated code
  logic         [  TrimW-1:0] track_trim_q;
  logic         [  TrimW-1:0] track_trim_d;
  logic                       track_trim_en;
  logic         [  TrimW-1:0] track_home_q;

  // Thresholds
  logic signed  [  BandW-1:0] track_upper_q;
  logic signed  [  BandW-1:0] track_lower_q;

  // Current window
  logic         [ CountW-1:0] track_count_q;
  logic                       track_low_q;
  logic                       track_high_q;
  logic                       track_above_q;
  logic                       track_below_q;
  logic signed  [   DevW-1:0] track_diff_up_q;
  logic signed  [   DevW-1:0] track_diff_down_q;
  logic signed  [   DevW-1:0] track_tolerance;
  logic                       track_glitch;

  // Previous window at the same code
  logic                       track_prev_valid_q;
  logic         [ CountW-1:0] track_prev_count_q;
  logic                       track_prev_above_q;
  logic                       track_prev_below_q;

  // Candidate step
  logic                       track_raise_q;
  logic         [  CodeW-1:0] track_candidate_q;
  logic signed  [OffsetW-1:0] track_offset_up_q;
  logic signed  [OffsetW-1:0] track_offset_down_q;
  logic signed  [OffsetW-1:0] track_bound;
  logic                       track_drift;

  // Code that the phases follow
  logic         [  TrimW-1:0] follow_code_q;
  logic                       follow_valid_q;
  logic                       follow_up;
  logic                       follow_down;

  // Outputs
  logic                       track_step_up_q;
  logic                       track_step_down_q;
  logic                       track_fail_q;
  cause_e                     track_fail_cause_q;
  logic         [ CountW-1:0] track_fail_first_q;
  logic         [ CountW-1:0] track_fail_second_q;

  // Decode the state
  assign track_watching = (track_state_q == TRACK_WAIT) || (track_state_q == TRACK_MEASURE) ||
      (track_state_q == TRACK_COMPARE) || (track_state_q == TRACK_AGREE) ||
      (track_state_q == TRACK_OFFSET) || (track_state_q == TRACK_DRIFT);
  assign track_settle_end = (track_state_q == TRACK_SETTLE) && (track_timer_q == RingSettleCycles);
  assign track_trim_settled = (track_trim_age_q == TrimSettleCycles);

  // Compare the pair and check the drift
  assign track_tolerance = signed'(DevW'(cal_cfg_i.glitch_tol));
  assign track_glitch = track_diff_up_q[DevW-1] ? (track_diff_down_q > track_tolerance) :
      (track_diff_up_q > track_tolerance);
  assign track_bound = signed'(OffsetW'(cal_cfg_i.drift_bound));
  assign track_drift = (track_offset_up_q > track_bound) || (track_offset_down_q > track_bound) ||
      (track_candidate_q == CodeLowRail) || (track_candidate_q >= CodeHighRail);

  always_comb begin
    track_state_d    = track_state_q;
    track_fail       = 1'b0;
    track_fail_cause = CAUSE_NONE;
    track_step       = 1'b0;
    track_keep_pair  = 1'b0;
    track_drop_pair  = 1'b0;

    case (track_state_q)
      TRACK_IDLE: begin
        track_drop_pair = 1'b1;
        if (enable_i) begin
          track_state_d = TRACK_SETTLE;
        end
      end

      TRACK_SETTLE: begin
        if (track_settle_end) begin
          track_state_d = TRACK_WAIT;
        end
      end

      TRACK_WAIT: begin
        if (window_start_i && track_trim_settled) begin
          track_state_d = TRACK_MEASURE;
        end
      end

      TRACK_MEASURE: begin
        if (window_valid_i) begin
          track_state_d = TRACK_COMPARE;
        end
      end

      TRACK_COMPARE: begin
        if (track_low_q) begin
          track_fail       = 1'b1;
          track_fail_cause = CAUSE_RING_STOPPED;
        end else if (track_high_q) begin
          track_fail       = 1'b1;
          track_fail_cause = CAUSE_RING_RUNAWAY;
        end else begin
          track_state_d = TRACK_AGREE;
        end
      end

      // Judge the pair, or keep this window as the first of the next one
      TRACK_AGREE: begin
        if (!track_prev_valid_q) begin
          track_keep_pair = 1'b1;
          track_state_d   = TRACK_WAIT;
        end else if (track_glitch) begin
          track_fail       = 1'b1;
          track_fail_cause = CAUSE_MEAS_GLITCH;
        end else if ((track_above_q && track_prev_above_q) ||
                     (track_below_q && track_prev_below_q)) begin
          track_state_d = TRACK_OFFSET;
        end else begin
          track_keep_pair = 1'b1;
          track_state_d   = TRACK_WAIT;
        end
      end

      TRACK_OFFSET: begin
        track_state_d = TRACK_DRIFT;
      end

      TRACK_DRIFT: begin
        if (track_drift) begin
          track_fail       = 1'b1;
          track_fail_cause = CAUSE_REPLICA_DRIFT;
        end else begin
          track_step      = 1'b1;
          track_drop_pair = 1'b1;
          track_state_d   = TRACK_WAIT;
        end
      end

      TRACK_FAIL: begin
        track_state_d = TRACK_IDLE;
      end

      default: begin
        track_state_d = TRACK_IDLE;
      end
    endcase

    // Stop on a ring fault between windows too
    if (track_watching && !track_fail && (stall_i || runaway_step_i)) begin
      track_fail       = 1'b1;
      track_fail_cause = stall_i ? CAUSE_RING_STOPPED : CAUSE_RING_RUNAWAY;
      track_step       = 1'b0;
    end

    if (track_fail) begin
      track_state_d = TRACK_FAIL;
    end

    // Leave at once when disabled, frozen or taken by an attempt
    if (!enable_i || freeze_i || sar_req_i) begin
      track_state_d = TRACK_IDLE;
      track_fail    = 1'b0;
      track_step    = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_state_q <= TRACK_IDLE;
    end else begin
      track_state_q <= track_state_d;
    end
  end

  // Time the ring start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_timer_q <= '0;
    end else if (track_state_q != TRACK_SETTLE) begin
      track_timer_q <= '0;
    end else if (!track_settle_end) begin
      track_timer_q <= track_timer_q + 1'b1;
    end
  end

  // Age the trim so a window starts only on a settled ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_trim_age_q <= '0;
    end else if (track_trim_en) begin
      track_trim_age_q <= '0;
    end else if (!track_trim_settled) begin
      track_trim_age_q <= track_trim_age_q + 1'b1;
    end
  end

  // Hold the replica trim
  assign track_trim_en = (sar_req_i && (track_trim_q != sar_code_i)) || track_step;
  assign track_trim_d  = sar_req_i ? sar_code_i : track_candidate_q[TrimW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_trim_q <= TrimMid;
    end else if (track_trim_en) begin
      track_trim_q <= track_trim_d;
    end
  end

  // Keep the calibrated code
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_home_q <= TrimMid;
    end else if (pass_i) begin
      track_home_q <= sar_code_i;
    end
  end

  // Place the tracking band around the target
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_upper_q <= '0;
      track_lower_q <= '0;
    end else begin
      track_upper_q <= BandW'(cal_cfg_i.target_count) + BandW'(cal_cfg_i.track_threshold);
      track_lower_q <= BandW'(cal_cfg_i.target_count) - BandW'(cal_cfg_i.track_threshold);
    end
  end

  // Compare the window as it arrives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_count_q <= '0;
      track_low_q   <= 1'b0;
      track_high_q  <= 1'b0;
      track_above_q <= 1'b0;
      track_below_q <= 1'b0;
    end else if ((track_state_q == TRACK_MEASURE) && window_valid_i) begin
      track_count_q <= window_count_i;
      track_low_q   <= (window_count_i < cal_cfg_i.min_count);
      track_high_q  <= (window_count_i > cal_cfg_i.max_count);
      track_above_q <= (signed'(BandW'(window_count_i)) > track_upper_q);
      track_below_q <= (signed'(BandW'(window_count_i)) < track_lower_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_diff_up_q   <= '0;
      track_diff_down_q <= '0;
    end else if (track_state_q == TRACK_COMPARE) begin
      track_diff_up_q   <= DevW'(track_count_q) - DevW'(track_prev_count_q);
      track_diff_down_q <= DevW'(track_prev_count_q) - DevW'(track_count_q);
    end
  end

  // Keep the partner window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_prev_valid_q <= 1'b0;
    end else if (track_keep_pair || track_drop_pair) begin
      track_prev_valid_q <= track_keep_pair;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_prev_count_q <= '0;
      track_prev_above_q <= 1'b0;
      track_prev_below_q <= 1'b0;
    end else if (track_keep_pair) begin
      track_prev_count_q <= track_count_q;
      track_prev_above_q <= track_above_q;
      track_prev_below_q <= track_below_q;
    end
  end

  // Form the candidate code and its offset from the calibrated code
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_raise_q     <= 1'b0;
      track_candidate_q <= CodeW'(TrimMid);
    end else if (track_state_q == TRACK_AGREE) begin
      track_raise_q <= track_above_q;
      track_candidate_q <= track_above_q ? CodeW'(track_trim_q) + 1'b1 : CodeW'(track_trim_q) - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_offset_up_q   <= '0;
      track_offset_down_q <= '0;
    end else if (track_state_q == TRACK_OFFSET) begin
      track_offset_up_q   <= OffsetW'(track_candidate_q) - OffsetW'(track_home_q);
      track_offset_down_q <= OffsetW'(track_home_q) - OffsetW'(track_candidate_q);
    end
  end

  // Catch the phases up with a pass that moved the replica's code
  // A retry after a tracking failure passes at a code that the phases never
  // followed, so the difference goes out one delta per cycle. The first pass
  // after OFF only sets the code, because every phase calibrates with it.
  assign follow_up = enable_i && !freeze_i && !sar_req_i && !track_step && follow_valid_q &&
      (follow_code_q < track_trim_q);
  assign follow_down = enable_i && !freeze_i && !sar_req_i && !track_step && follow_valid_q &&
      (follow_code_q > track_trim_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      follow_code_q  <= TrimMid;
      follow_valid_q <= 1'b0;
    end else begin
      if (pass_i && !follow_valid_q) begin
        follow_code_q <= sar_code_i;
      end else if ((track_step && track_raise_q) || follow_up) begin
        follow_code_q <= follow_code_q + 1'b1;
      end else if (track_step || follow_down) begin
        follow_code_q <= follow_code_q - 1'b1;
      end
      if (rail_off_i || pass_i) begin
        follow_valid_q <= !rail_off_i;
      end
    end
  end

  // Register the events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_step_up_q   <= 1'b0;
      track_step_down_q <= 1'b0;
      track_fail_q      <= 1'b0;
    end else begin
      track_step_up_q   <= (track_step && track_raise_q) || follow_up;
      track_step_down_q <= (track_step && !track_raise_q) || follow_down;
      track_fail_q      <= track_fail;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_fail_cause_q  <= CAUSE_NONE;
      track_fail_first_q  <= '0;
      track_fail_second_q <= '0;
    end else if (track_fail) begin
      track_fail_cause_q  <= track_fail_cause;
      track_fail_first_q  <= track_prev_count_q;
      track_fail_second_q <= track_count_q;
    end
  end

  assign trim_o = track_trim_q;
  assign ring_en_o = (track_state_q != TRACK_IDLE) && (track_state_q != TRACK_FAIL);
  assign watch_o = track_watching;
  assign tracking_o = (track_state_q != TRACK_IDLE);
  assign step_up_o = track_step_up_q;
  assign step_down_o = track_step_down_q;
  assign fail_o = track_fail_q;
  assign fail_cause_o = track_fail_cause_q;
  assign fail_count_first_o = track_fail_first_q;
  assign fail_count_second_o = track_fail_second_q;

endmodule
