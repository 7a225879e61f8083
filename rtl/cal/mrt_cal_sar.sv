// Calibration attempt sequencer

module mrt_cal_sar
  import mrt_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The tracking fields of the configuration are read by the replica tracker.
    input  cal_cfg_t              cal_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                  start_i,
    input  logic                  retry_i,
    input  logic                  abort_i,
    input  logic                  window_start_i,
    input  logic     [CountW-1:0] window_count_i,
    input  logic                  window_valid_i,
    input  logic     [CountW-1:0] health_count_i,
    input  logic                  health_valid_i,
    input  logic                  stall_i,
    input  logic                  runaway_step_i,
    input  logic     [ TrimW-1:0] trim_i,
    output logic                  ring_en_o,
    output logic                  watch_o,
    output logic                  health_start_o,
    output logic                  trim_req_o,
    output logic     [ TrimW-1:0] trim_code_o,
    output logic                  busy_o,
    output logic                  result_valid_o,
    output cause_e                result_cause_o,
    output logic     [ TrimW-1:0] result_code_o,
    output logic     [CountW-1:0] result_count_k_o,
    output logic     [CountW-1:0] result_count_k1_o,
    output logic                  aborted_o
);

  localparam int unsigned TimerW = 6;
  localparam logic [TimerW-1:0] RingSettleCycles = TimerW'(32);
  localparam logic [TimerW-1:0] TrimSettleCycles = TimerW'(8);
  localparam int unsigned DevW = CountW + 1;
  localparam logic [TrimW-1:0] TrimFirstBit = TrimW'(1) << (TrimW - 1);
  localparam logic [TrimW-1:0] TrimLowRail = '0;
  localparam logic [TrimW-1:0] TrimHighRail = '1;
  localparam logic signed [DevW-1:0] BracketSlack = -DevW'(1);

  // Attempt states
  typedef enum logic [3:0] {
    SAR_IDLE,
    SAR_TRIM_MID,
    SAR_SETTLE,
    SAR_HEALTH,
    SAR_HEALTH_JUDGE,
    SAR_WAIT,
    SAR_MEASURE,
    SAR_DECIDE,
    SAR_VERIFY_DIFF,
    SAR_VERIFY_ABS,
    SAR_VERIFY_CHOOSE,
    SAR_VERIFY_LIMIT,
    SAR_FINISH,
    SAR_REPORT
  } sar_state_e;

  // Window in use
  typedef enum logic [1:0] {
    SLOT_TRIAL,
    SLOT_K,
    SLOT_K_AGAIN,
    SLOT_K1
  } sar_slot_e;

  sar_state_e               sar_state_q;
  sar_state_e               sar_state_d;
  sar_slot_e                sar_slot_q;
  sar_slot_e                sar_slot_d;
  logic                     sar_slot_en;
  logic                     sar_launch;
  logic                     sar_in_attempt;
  logic                     sar_watching;
  logic                     sar_fail;
  cause_e                   sar_fail_cause;

  // Timers
  logic        [TimerW-1:0] sar_timer_q;
  logic        [TimerW-1:0] sar_trim_age_q;
  logic                     sar_trim_settled;
  logic                     sar_settle_end;

  // Codes
  logic        [ TrimW-1:0] sar_code_q;
  logic        [ TrimW-1:0] sar_code_d;
  logic                     sar_code_en;
  logic        [ TrimW-1:0] sar_mask_q;
  logic        [ TrimW-1:0] sar_mask_d;
  logic                     sar_mask_en;
  logic        [ TrimW-1:0] sar_code_keep;
  logic        [ TrimW-1:0] sar_k_q;
  logic                     sar_k_en;
  logic        [ TrimW-1:0] sar_final_q;

  // Counts and their flags
  logic        [CountW-1:0] sar_health_floor;
  logic        [CountW-1:0] sar_health_ceiling;
  logic                     sar_low_q;
  logic                     sar_high_q;
  logic                     sar_meets_q;
  logic                     sar_count_low;
  logic                     sar_count_high;
  logic                     sar_capture;
  logic        [CountW-1:0] sar_count_k_q;
  logic        [CountW-1:0] sar_count_k_again_q;
  logic        [CountW-1:0] sar_count_k1_q;

  // Verify arithmetic
  logic signed [  DevW-1:0] sar_glitch_up_q;
  logic signed [  DevW-1:0] sar_glitch_down_q;
  logic signed [  DevW-1:0] sar_k_above_q;
  logic signed [  DevW-1:0] sar_k_below_q;
  logic signed [  DevW-1:0] sar_k1_above_q;
  logic signed [  DevW-1:0] sar_k1_below_q;
  logic signed [  DevW-1:0] sar_tolerance;
  logic                     sar_glitch_q;
  logic                     sar_bracket_q;
  logic        [  DevW-1:0] sar_dist_k_q;
  logic        [  DevW-1:0] sar_dist_k1_q;
  logic        [  DevW-1:0] sar_dist_final_q;

  // Result
  cause_e                   sar_cause_q;
  logic                     sar_aborted_q;

  // Decode the state
  assign sar_in_attempt = (sar_state_q != SAR_IDLE) && (sar_state_q != SAR_REPORT);
  assign sar_watching = (sar_state_q == SAR_HEALTH) || (sar_state_q == SAR_HEALTH_JUDGE) ||
      (sar_state_q == SAR_WAIT) || (sar_state_q == SAR_MEASURE) || (sar_state_q == SAR_DECIDE);
  assign sar_launch = (start_i || retry_i) && (sar_state_q == SAR_IDLE);
  assign sar_settle_end = (sar_state_q == SAR_SETTLE) && (sar_timer_q == RingSettleCycles);
  assign sar_trim_settled = (sar_trim_age_q == TrimSettleCycles);

  // Scale the limits to the health check
  assign sar_health_floor = cal_cfg_i.min_count >> 4;
  assign sar_health_ceiling = cal_cfg_i.max_count >> 4;

  assign sar_tolerance = signed'(DevW'(cal_cfg_i.glitch_tol));

  // Keep or drop the trial bit
  assign sar_code_keep = sar_meets_q ? sar_code_q : (sar_code_q & ~sar_mask_q);

  // Judge ring checks and step the attempt
  always_comb begin
    sar_state_d    = sar_state_q;
    sar_slot_d     = sar_slot_q;
    sar_slot_en    = 1'b0;
    sar_code_d     = sar_code_q;
    sar_code_en    = 1'b0;
    sar_mask_d     = sar_mask_q;
    sar_mask_en    = 1'b0;
    sar_k_en       = 1'b0;
    sar_fail       = 1'b0;
    sar_fail_cause = CAUSE_NONE;

    case (sar_state_q)
      SAR_IDLE: begin
        if (sar_launch) begin
          sar_state_d = SAR_TRIM_MID;
          sar_slot_d  = SLOT_TRIAL;
          sar_slot_en = 1'b1;
          sar_code_d  = TrimMid;
          sar_code_en = 1'b1;
          sar_mask_d  = TrimFirstBit;
          sar_mask_en = 1'b1;
        end
      end

      SAR_TRIM_MID: begin
        if (trim_i == sar_code_q) begin
          sar_state_d = SAR_SETTLE;
        end
      end

      SAR_SETTLE: begin
        if (sar_settle_end) begin
          sar_state_d = SAR_HEALTH;
        end
      end

      SAR_HEALTH: begin
        if (stall_i) begin
          sar_fail       = 1'b1;
          sar_fail_cause = CAUSE_RING_STOPPED;
        end else if (runaway_step_i) begin
          sar_fail       = 1'b1;
          sar_fail_cause = CAUSE_RING_RUNAWAY;
        end else if (health_valid_i) begin
          sar_state_d = SAR_HEALTH_JUDGE;
        end
      end

      SAR_HEALTH_JUDGE: begin
        if (sar_low_q || stall_i) begin
          sar_fail       = 1'b1;
          sar_fail_cause = CAUSE_RING_STOPPED;
        end else if (sar_high_q || runaway_step_i) begin
          sar_fail       = 1'b1;
          sar_fail_cause = CAUSE_RING_RUNAWAY;
        end else begin
          sar_state_d = SAR_WAIT;
        end
      end

      SAR_WAIT: begin
        if (stall_i) begin
          sar_fail       = 1'b1;
          sar_fail_cause = CAUSE_RING_STOPPED;
        end else if (runaway_step_i) begin
          sar_fail       = 1'b1;
          sar_fail_cause = CAUSE_RING_RUNAWAY;
        end else if (window_start_i && sar_trim_settled) begin
          sar_state_d = SAR_MEASURE;
        end
      end

      SAR_MEASURE: begin
        if (stall_i) begin
          sar_fail       = 1'b1;
          sar_fail_cause = CAUSE_RING_STOPPED;
        end else if (runaway_step_i) begin
          sar_fail       = 1'b1;
          sar_fail_cause = CAUSE_RING_RUNAWAY;
        end else if (window_valid_i) begin
          sar_state_d = SAR_DECIDE;
        end
      end

      SAR_DECIDE: begin
        if (sar_low_q || stall_i) begin
          sar_fail       = 1'b1;
          sar_fail_cause = CAUSE_RING_STOPPED;
        end else if (sar_high_q || runaway_step_i) begin
          sar_fail       = 1'b1;
          sar_fail_cause = CAUSE_RING_RUNAWAY;
        end else begin
          case (sar_slot_q)
            SLOT_TRIAL: begin
              sar_state_d = SAR_WAIT;
              sar_code_en = 1'b1;
              sar_mask_d  = sar_mask_q >> 1;
              sar_mask_en = 1'b1;
              if (sar_mask_q[0]) begin
                sar_code_d = sar_code_keep;
                sar_k_en   = 1'b1;
                if ((sar_code_keep == TrimLowRail) || (sar_code_keep == TrimHighRail)) begin
                  sar_fail       = 1'b1;
                  sar_fail_cause = CAUSE_SAR_RAIL;
                end else begin
                  sar_slot_d  = SLOT_K;
                  sar_slot_en = 1'b1;
                end
              end else begin
                sar_code_d = sar_code_keep | (sar_mask_q >> 1);
              end
            end
            SLOT_K: begin
              sar_state_d = SAR_WAIT;
              sar_slot_d  = SLOT_K_AGAIN;
              sar_slot_en = 1'b1;
            end
            SLOT_K_AGAIN: begin
              sar_state_d = SAR_WAIT;
              sar_slot_d  = SLOT_K1;
              sar_slot_en = 1'b1;
              sar_code_d  = sar_k_q + 1'b1;
              sar_code_en = 1'b1;
            end
            default: begin
              sar_state_d = SAR_VERIFY_DIFF;
            end
          endcase
        end
      end

      SAR_VERIFY_DIFF: begin
        sar_state_d = SAR_VERIFY_ABS;
      end

      SAR_VERIFY_ABS: begin
        sar_state_d = SAR_VERIFY_CHOOSE;
      end

      SAR_VERIFY_CHOOSE: begin
        if (sar_glitch_q) begin
          sar_fail       = 1'b1;
          sar_fail_cause = CAUSE_MEAS_GLITCH;
        end else if (!sar_bracket_q) begin
          sar_fail       = 1'b1;
          sar_fail_cause = CAUSE_BRACKET_FAIL;
        end else begin
          sar_state_d = SAR_VERIFY_LIMIT;
        end
      end

      SAR_VERIFY_LIMIT: begin
        if (sar_dist_final_q > DevW'(cal_cfg_i.bracket_limit)) begin
          sar_fail       = 1'b1;
          sar_fail_cause = CAUSE_BRACKET_FAIL;
        end else begin
          sar_state_d = SAR_FINISH;
          sar_code_d  = sar_final_q;
          sar_code_en = 1'b1;
        end
      end

      // Report a pass only once its code is on the line
      SAR_FINISH: begin
        if ((sar_cause_q != CAUSE_NONE) || (trim_i == sar_code_q)) begin
          sar_state_d = SAR_REPORT;
        end
      end

      SAR_REPORT: begin
        sar_state_d = SAR_IDLE;
      end

      default: begin
        sar_state_d = SAR_IDLE;
      end
    endcase

    // Fail at the first check, leaving the code where it stands
    if (sar_fail) begin
      sar_state_d = SAR_FINISH;
    end

    // Abort from anywhere in the attempt
    if (abort_i && sar_in_attempt) begin
      sar_state_d = SAR_IDLE;
      sar_code_en = 1'b0;
      sar_mask_en = 1'b0;
      sar_slot_en = 1'b0;
      sar_k_en    = 1'b0;
      sar_fail    = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sar_state_q <= SAR_IDLE;
    end else begin
      sar_state_q <= sar_state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sar_slot_q <= SLOT_TRIAL;
    end else if (sar_slot_en) begin
      sar_slot_q <= sar_slot_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sar_code_q <= TrimMid;
    end else if (sar_code_en) begin
      sar_code_q <= sar_code_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sar_mask_q <= TrimFirstBit;
    end else if (sar_mask_en) begin
      sar_mask_q <= sar_mask_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sar_k_q <= TrimMid;
    end else if (sar_k_en) begin
      sar_k_q <= sar_code_keep;
    end
  end

  // Time the ring start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sar_timer_q <= '0;
    end else if (sar_state_q != SAR_SETTLE) begin
      sar_timer_q <= '0;
    end else if (!sar_settle_end) begin
      sar_timer_q <= sar_timer_q + 1'b1;
    end
  end

  // Age the trim so a window starts only on a settled ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sar_trim_age_q <= '0;
    end else if (trim_i != sar_code_q) begin
      sar_trim_age_q <= '0;
    end else if (!sar_trim_settled) begin
      sar_trim_age_q <= sar_trim_age_q + 1'b1;
    end
  end

  // Compare each count as it arrives
  assign sar_capture = ((sar_state_q == SAR_HEALTH) && health_valid_i) ||
      ((sar_state_q == SAR_MEASURE) && window_valid_i);
  assign sar_count_low = (sar_state_q == SAR_HEALTH) ? (health_count_i < sar_health_floor) :
      (window_count_i < cal_cfg_i.min_count);
  assign sar_count_high = (sar_state_q == SAR_HEALTH) ? (health_count_i > sar_health_ceiling) :
      (window_count_i > cal_cfg_i.max_count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sar_low_q   <= 1'b0;
      sar_high_q  <= 1'b0;
      sar_meets_q <= 1'b0;
    end else if (sar_capture) begin
      sar_low_q   <= sar_count_low;
      sar_high_q  <= sar_count_high;
      sar_meets_q <= (window_count_i >= cal_cfg_i.target_count);
    end
  end

  // Keep the verify counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sar_count_k_q <= '0;
    end else if (sar_launch) begin
      sar_count_k_q <= '0;
    end else if ((sar_state_q == SAR_MEASURE) && window_valid_i && (sar_slot_q == SLOT_K)) begin
      sar_count_k_q <= window_count_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sar_count_k_again_q <= '0;
    end else if (sar_launch) begin
      sar_count_k_again_q <= '0;
    end else if ((sar_state_q == SAR_MEASURE) && window_valid_i && (sar_slot_q == SLOT_K_AGAIN))
    begin
      sar_count_k_again_q <= window_count_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sar_count_k1_q <= '0;
    end else if (sar_launch) begin
      sar_count_k1_q <= '0;
    end else if ((sar_state_q == SAR_MEASURE) && window_valid_i && (sar_slot_q == SLOT_K1)) begin
      sar_count_k1_q <= window_count_i;
    end
  end

  // Verify stage one: differences
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sar_glitch_up_q   <= '0;
      sar_glitch_down_q <= '0;
      sar_k_above_q     <= '0;
      sar_k_below_q     <= '0;
      sar_k1_above_q    <= '0;
      sar_k1_below_q    <= '0;
    end else if (sar_state_q == SAR_VERIFY_DIFF) begin
      sar_glitch_up_q   <= DevW'(sar_count_k_q) - DevW'(sar_count_k_again_q);
      sar_glitch_down_q <= DevW'(sar_count_k_again_q) - DevW'(sar_count_k_q);
      sar_k_above_q     <= DevW'(sar_count_k_q) - DevW'(cal_cfg_i.target_count);
      sar_k_below_q     <= DevW'(cal_cfg_i.target_count) - DevW'(sar_count_k_q);
      sar_k1_above_q    <= DevW'(sar_count_k1_q) - DevW'(cal_cfg_i.target_count);
      sar_k1_below_q    <= DevW'(cal_cfg_i.target_count) - DevW'(sar_count_k1_q);
    end
  end

  // Verify stage two: magnitudes, glitch and bracket
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sar_glitch_q  <= 1'b0;
      sar_bracket_q <= 1'b0;
      sar_dist_k_q  <= '0;
      sar_dist_k1_q <= '0;
    end else if (sar_state_q == SAR_VERIFY_ABS) begin
      if (sar_glitch_up_q[DevW-1]) begin
        sar_glitch_q <= (sar_glitch_down_q > sar_tolerance);
      end else begin
        sar_glitch_q <= (sar_glitch_up_q > sar_tolerance);
      end
      sar_bracket_q <= (sar_k_above_q >= BracketSlack) && !sar_k1_below_q[DevW-1];
      sar_dist_k_q  <= sar_k_above_q[DevW-1] ? sar_k_below_q : sar_k_above_q;
      sar_dist_k1_q <= sar_k1_below_q[DevW-1] ? sar_k1_above_q : sar_k1_below_q;
    end
  end

  // Verify stage three: the nearer code, k on a tie
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sar_final_q      <= TrimMid;
      sar_dist_final_q <= '0;
    end else if (sar_state_q == SAR_VERIFY_CHOOSE) begin
      if (sar_dist_k1_q < sar_dist_k_q) begin
        sar_final_q      <= sar_k_q + 1'b1;
        sar_dist_final_q <= sar_dist_k1_q;
      end else begin
        sar_final_q      <= sar_k_q;
        sar_dist_final_q <= sar_dist_k_q;
      end
    end
  end

  // Hold the cause of the attempt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sar_cause_q <= CAUSE_NONE;
    end else if (sar_launch || sar_fail) begin
      sar_cause_q <= sar_launch ? CAUSE_NONE : sar_fail_cause;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sar_aborted_q <= 1'b0;
    end else begin
      sar_aborted_q <= abort_i && sar_in_attempt;
    end
  end

  // Drive the ring, the trim and the result
  assign ring_en_o = sar_watching || (sar_state_q == SAR_SETTLE);
  assign watch_o = sar_watching;
  assign health_start_o = sar_settle_end && !(abort_i && sar_in_attempt);
  assign trim_req_o = busy_o;
  assign trim_code_o = sar_code_q;
  assign busy_o = (sar_state_q != SAR_IDLE);
  assign result_valid_o = (sar_state_q == SAR_REPORT);
  assign result_cause_o = sar_cause_q;
  // Report k for a failure in verify, next to its two counts
  assign result_code_o = ((sar_cause_q != CAUSE_NONE) && (sar_slot_q != SLOT_TRIAL)) ? sar_k_q :
      sar_code_q;
  assign result_count_k_o = sar_count_k_q;
  assign result_count_k1_o = sar_count_k1_q;
  assign aborted_o = sar_aborted_q;

endmodule
