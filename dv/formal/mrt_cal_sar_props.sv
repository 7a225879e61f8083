// SAR proof harness

module mrt_cal_sar_props
  import mrt_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input cal_cfg_t              cal_cfg_i,
    input logic                  start_i,
    input logic                  retry_i,
    input logic                  abort_i,
    input logic                  window_start_i,
    input logic                  window_valid_i,
    input logic     [CountW-1:0] window_count_i,
    input logic     [CountW-1:0] health_count_i,
    input logic                  stall_i,
    input logic                  runaway_step_i,
    input logic                  trim_take_i,
    input logic     [ TrimW-1:0] trim_free_i
);

  // The unit has no size parameter, so its surroundings are shortened
  // instead. A window lasts 1 to 4 cycles after its start (4,096 on silicon),
  // or 32 to 40 cycles where the progress bound is proved, and each gap
  // lasts 16 to 20 cycles (64). The health check lasts 8 cycles (256), and
  // the line takes a requested code within two cycles. Every gap still
  // covers the SAR's own trim settling, so each window after the first trial
  // is measured, as on silicon.
  localparam int unsigned EnvW = 6;
`ifdef MRT_SAR_LONG_WINDOWS
  localparam logic [EnvW-1:0] WindowMin = EnvW'(32);
  localparam logic [EnvW-1:0] WindowMax = EnvW'(40);
`else
  localparam logic [EnvW-1:0] WindowMin = EnvW'(1);
  localparam logic [EnvW-1:0] WindowMax = EnvW'(4);
`endif
  localparam logic [EnvW-1:0] GapMin = EnvW'(16);
  localparam logic [EnvW-1:0] GapMax = EnvW'(20);
  localparam int unsigned HealthW = 3;
  localparam logic [HealthW-1:0] HealthLast = HealthW'(7);
  localparam logic [1:0] TrimWaitMax = 2'd1;

  // Windows per attempt with long windows: the one open at the start, one
  // that opens during the health check, six trials and three verify windows
  localparam logic [3:0] WindowBound = 4'd11;

  localparam int unsigned DevW = CountW + 2;
  localparam logic signed [DevW-1:0] DevMinusOne = -DevW'(1);
  localparam logic signed [DevW-1:0] DevZero = '0;

  // Unit outputs
  logic                                  ring_en;
  logic                                  watch;
  logic                                  health_start;
  logic                                  trim_req;
  logic        [  TrimW-1:0]             trim_code;
  logic                                  busy;
  logic                                  result_valid;
  cause_e                                result_cause;
  logic        [  TrimW-1:0]             result_code;
  logic        [ CountW-1:0]             result_count_k;
  logic        [ CountW-1:0]             result_count_k1;
  logic                                  aborted;

  // Surroundings
  logic                                  init_q = 1'b1;
  cal_cfg_t                              cfg_held_q;
  logic                                  env_window_open_q;
  logic        [   EnvW-1:0]             env_since_q;
  logic                                  env_health_run_q;
  logic        [HealthW-1:0]             env_health_timer_q;
  logic                                  env_health_end;
  logic                                  env_health_valid_q;
  logic        [  TrimW-1:0]             env_trim_q;
  logic        [        1:0]             env_trim_wait_q;
  logic                                  env_trim_take;

  // Observers
  logic                                  launch;
  logic                                  pass;
  logic                                  obs_busy_prev_q;
  logic                                  obs_launch_prev_q;
  logic                                  obs_abort_prev_q;
  logic        [        1:0]             obs_results_q;
  logic        [        3:0]             obs_windows_q;

  // Window record: the line's code at the start, the count, and whether
  // the code held for the whole window; index 0 is the newest
  logic                                  win_code_held_q;
  logic        [  TrimW-1:0]             win_code_q;
  logic        [        2:0]             hist_valid_q;
  logic        [        2:0]             hist_held_q;
  logic        [        2:0][ TrimW-1:0] hist_code_q;
  logic        [        2:0][CountW-1:0] hist_count_q;

  // Judged pass
  logic        [  TrimW-1:0]             pass_k;
  logic signed [   DevW-1:0]             pass_dev_k;
  logic signed [   DevW-1:0]             pass_dev_k1;
  logic signed [   DevW-1:0]             pass_dev_again;
  logic        [   DevW-1:0]             pass_dist_k;
  logic        [   DevW-1:0]             pass_dist_k1;
  logic        [   DevW-1:0]             pass_dist_again;
  logic        [  TrimW-1:0]             pass_nearer;
  logic        [   DevW-1:0]             pass_dist_final;

  mrt_cal_sar u_sar (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cal_cfg_i        (cal_cfg_i),
      .start_i          (start_i),
      .retry_i          (retry_i),
      .abort_i          (abort_i),
      .window_start_i   (window_start_i),
      .window_count_i   (window_count_i),
      .window_valid_i   (window_valid_i),
      .health_count_i   (health_count_i),
      .health_valid_i   (env_health_valid_q),
      .stall_i          (stall_i),
      .runaway_step_i   (runaway_step_i),
      .trim_i           (env_trim_q),
      .ring_en_o        (ring_en),
      .watch_o          (watch),
      .health_start_o   (health_start),
      .trim_req_o       (trim_req),
      .trim_code_o      (trim_code),
      .busy_o           (busy),
      .result_valid_o   (result_valid),
      .result_cause_o   (result_cause),
      .result_code_o    (result_code),
      .result_count_k_o (result_count_k),
      .result_count_k1_o(result_count_k1),
      .aborted_o        (aborted)
  );

  // Start in reset and hold the settings
  always_ff @(posedge clk_i) begin
    init_q     <= 1'b0;
    cfg_held_q <= cal_cfg_i;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (cal_cfg_i == cfg_held_q);
    end
  end

  // Alternate window starts and ends
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_window_open_q <= 1'b1;
      env_since_q       <= '0;
    end else if (window_start_i || window_valid_i) begin
      env_window_open_q <= window_start_i;
      env_since_q       <= '0;
    end else if (env_since_q != '1) begin
      env_since_q <= env_since_q + 1'b1;
    end
  end

  always_comb begin
    assume (!(window_start_i && window_valid_i));
    if (!rst_ni) begin
      assume (!window_start_i && !window_valid_i);
    end
    if (window_start_i) begin
      assume (!env_window_open_q && (env_since_q >= GapMin - 1'b1));
    end
    if (window_valid_i) begin
      assume (env_window_open_q && (env_since_q >= WindowMin - 1'b1));
    end
    if (!env_window_open_q && (env_since_q == GapMax - 1'b1)) begin
      assume (window_start_i);
    end
    if (env_window_open_q && (env_since_q == WindowMax - 1'b1)) begin
      assume (window_valid_i);
    end
  end

  // Time the health check as the ring does
  assign env_health_end = env_health_run_q && (env_health_timer_q == HealthLast);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_health_run_q   <= 1'b0;
      env_health_timer_q <= '0;
      env_health_valid_q <= 1'b0;
    end else begin
      if (health_start || env_health_end) begin
        env_health_run_q <= health_start;
      end
      if (health_start) begin
        env_health_timer_q <= '0;
      end else if (env_health_run_q) begin
        env_health_timer_q <= env_health_timer_q + 1'b1;
      end
      env_health_valid_q <= env_health_end && !health_start;
    end
  end

  // Move the line only to the requested code during an attempt
  assign env_trim_take = trim_take_i || (env_trim_wait_q == TrimWaitMax);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_trim_q      <= TrimMid;
      env_trim_wait_q <= '0;
    end else if (!trim_req) begin
      env_trim_q      <= trim_free_i;
      env_trim_wait_q <= '0;
    end else if (env_trim_q != trim_code) begin
      if (env_trim_take) begin
        env_trim_q      <= trim_code;
        env_trim_wait_q <= '0;
      end else begin
        env_trim_wait_q <= env_trim_wait_q + 1'b1;
      end
    end else begin
      env_trim_wait_q <= '0;
    end
  end

  // Follow each attempt from its start
  assign launch = rst_ni && (start_i || retry_i) && !busy;
  assign pass   = result_valid && (result_cause == CAUSE_NONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_busy_prev_q   <= 1'b0;
      obs_launch_prev_q <= 1'b0;
      obs_abort_prev_q  <= 1'b0;
      obs_results_q     <= '0;
      obs_windows_q     <= '0;
    end else begin
      obs_busy_prev_q   <= busy;
      obs_launch_prev_q <= launch;
      obs_abort_prev_q  <= abort_i && busy && !result_valid;
      if (launch) begin
        obs_results_q <= '0;
        obs_windows_q <= '0;
      end else begin
        if (result_valid && (obs_results_q != 2'd3)) begin
          obs_results_q <= obs_results_q + 1'b1;
        end
        if (busy && window_valid_i && (obs_windows_q != 4'd15)) begin
          obs_windows_q <= obs_windows_q + 1'b1;
        end
      end
    end
  end

  // Record the last three windows of the attempt
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_code_q      <= '0;
      win_code_held_q <= 1'b0;
    end else if (window_start_i) begin
      win_code_q      <= env_trim_q;
      win_code_held_q <= 1'b1;
    end else if (env_trim_q != win_code_q) begin
      win_code_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= '0;
      hist_held_q  <= '0;
      hist_code_q  <= '0;
      hist_count_q <= '0;
    end else if (launch) begin
      hist_valid_q <= '0;
    end else if (window_valid_i) begin
      hist_valid_q <= {hist_valid_q[1:0], 1'b1};
      hist_held_q  <= {hist_held_q[1:0], win_code_held_q && (env_trim_q == win_code_q)};
      hist_code_q  <= {hist_code_q[1:0], win_code_q};
      hist_count_q <= {hist_count_q[1:0], window_count_i};
    end
  end

  // Judge a pass from the recorded windows: k, k again, then k + 1
  assign pass_k = hist_code_q[1];
  assign pass_dev_k = signed'(DevW'(hist_count_q[2])) - signed'(DevW'(cal_cfg_i.target_count));
  assign pass_dev_k1 = signed'(DevW'(hist_count_q[0])) - signed'(DevW'(cal_cfg_i.target_count));
  assign pass_dev_again = signed'(DevW'(hist_count_q[2])) - signed'(DevW'(hist_count_q[1]));
  assign pass_dist_k = pass_dev_k[DevW-1] ? DevW'(-pass_dev_k) : DevW'(pass_dev_k);
  assign pass_dist_k1 = pass_dev_k1[DevW-1] ? DevW'(-pass_dev_k1) : DevW'(pass_dev_k1);
  assign pass_dist_again = pass_dev_again[DevW-1] ? DevW'(-pass_dev_again) : DevW'(pass_dev_again);
  assign pass_nearer = (pass_dist_k1 < pass_dist_k) ? pass_k + 1'b1 : pass_k;
  assign pass_dist_final = (result_code == pass_k) ? pass_dist_k : pass_dist_k1;

`ifdef MRT_SAR_BRACKET
  // Check a pass
  always_comb begin
    if (rst_ni && pass) begin
      pass_three_windows : assert ((hist_valid_q == 3'b111) && (hist_held_q == 3'b111));
      pass_k_measured_twice :
      assert ((hist_code_q[2] == pass_k) && ({1'b0, hist_code_q[0]} == {1'b0, pass_k} + 1'b1));
      pass_k_off_rails : assert ((pass_k != '0) && (pass_k != '1));
      pass_reports_counts :
      assert ((result_count_k == hist_count_q[2]) && (result_count_k1 == hist_count_q[0]));
      pass_no_glitch : assert (pass_dist_again <= DevW'(cal_cfg_i.glitch_tol));
      pass_brackets_target : assert ((pass_dev_k >= DevMinusOne) && (pass_dev_k1 <= DevZero));
      pass_takes_nearer : assert (result_code == pass_nearer);
      pass_within_limit : assert (pass_dist_final <= DevW'(cal_cfg_i.bracket_limit));
    end
  end
`endif

`ifdef MRT_SAR_CONTROL
  // Check every result and the end of every attempt
  always_comb begin
    if (rst_ni) begin
      pass_code_on_line : assert (!pass || (env_trim_q == result_code));
      result_known_cause : assert (!result_valid || (result_cause <= CAUSE_BRACKET_FAIL));
      result_ring_off : assert (!result_valid || !ring_en);
      ring_only_in_attempt : assert (!ring_en || busy);
      attempt_from_launch : assert (!busy || obs_busy_prev_q || obs_launch_prev_q);
      result_once : assert (!result_valid || (busy && (obs_results_q == '0)));
      attempt_ends_once :
      assert (!(obs_busy_prev_q && !busy) || ((obs_results_q == 2'd1) != aborted));
      abort_ends_quietly : assert (aborted == obs_abort_prev_q);
      abort_no_result : assert (!aborted || (!busy && !result_valid && (obs_results_q == '0)));
    end else begin
      reset_idle :
      assert (!busy && !result_valid && !aborted && !ring_en && !trim_req && !health_start);
    end
  end
`endif


`ifdef MRT_SAR_LEMMAS
  // Induction lemmas on the unit's state, in its declaration order. They
  // name internal signals, so a renamed or reordered state fails the proof
  // loudly rather than weakening it.
  localparam logic [3:0] StIdle = 4'd0;
  localparam logic [3:0] StTrimMid = 4'd1;
  localparam logic [3:0] StSettle = 4'd2;
  localparam logic [3:0] StHealth = 4'd3;
  localparam logic [3:0] StHealthJudge = 4'd4;
  localparam logic [3:0] StWait = 4'd5;
  localparam logic [3:0] StMeasure = 4'd6;
  localparam logic [3:0] StDecide = 4'd7;
  localparam logic [3:0] StVerifyDiff = 4'd8;
  localparam logic [3:0] StVerifyAbs = 4'd9;
  localparam logic [3:0] StVerifyChoose = 4'd10;
  localparam logic [3:0] StVerifyLimit = 4'd11;
  localparam logic [3:0] StFinish = 4'd12;
  localparam logic [3:0] StReport = 4'd13;
  localparam logic [1:0] SlotTrial = 2'd0;
  localparam logic [1:0] SlotK = 2'd1;
  localparam logic [1:0] SlotKAgain = 2'd2;
  localparam logic [1:0] SlotK1 = 2'd3;

  logic [3:0] lem_state;
  logic [1:0] lem_slot;
  logic [TrimW-1:0] lem_code;
  logic [TrimW-1:0] lem_k;
  logic lem_cycle;
  logic lem_verify;
  logic lem_passing;
  logic lem_before_windows;
  logic lem_after_decide;

  assign lem_state = u_sar.sar_state_q;
  assign lem_slot = u_sar.sar_slot_q;
  assign lem_code = u_sar.sar_code_q;
  assign lem_k = u_sar.sar_k_q;
  assign lem_cycle = (lem_state == StWait) || (lem_state == StMeasure) || (lem_state == StDecide);
  assign lem_verify = (lem_state >= StVerifyDiff) && (lem_state <= StVerifyLimit);
  assign lem_passing = ((lem_state == StFinish) || (lem_state == StReport)) &&
      (u_sar.sar_cause_q == CAUSE_NONE);
  assign lem_before_windows = (lem_state >= StTrimMid) && (lem_state <= StHealthJudge);
  assign lem_after_decide = (lem_state == StWait) &&
      !((lem_slot == SlotTrial) && (u_sar.sar_mask_q == TrimMid));

  always_comb begin
    if (rst_ni) begin
      lemma_state_known : assert (lem_state <= StReport);
      lemma_trim_wait : assert (env_trim_wait_q <= TrimWaitMax);
      lemma_window_timed : assert (env_since_q <= (env_window_open_q ? WindowMax : GapMax) - 1'b1);
      lemma_trim_age : assert (u_sar.sar_trim_age_q <= 6'd8);
      lemma_settle_timer : assert (u_sar.sar_timer_q <= 6'd32);
      lemma_before_windows :
      assert (!lem_before_windows || ((lem_slot == SlotTrial) && (u_sar.sar_mask_q == TrimMid) &&
              (lem_code == TrimMid)));
      lemma_line_settling :
      assert (!(lem_before_windows && (lem_state != StTrimMid)) || (env_trim_q == lem_code));
      lemma_health_timed :
      assert (!(lem_state == StHealth) || env_health_run_q || env_health_valid_q);
      lemma_mask_one_hot :
      assert (!(lem_cycle && (lem_slot == SlotTrial)) || ((u_sar.sar_mask_q != '0) &&
              ((u_sar.sar_mask_q & (u_sar.sar_mask_q - 1'b1)) == '0)));
      lemma_mask_spent : assert ((lem_slot == SlotTrial) || (u_sar.sar_mask_q == '0));
      lemma_decide_fresh :
      assert (!(lem_state == StDecide) || (!env_window_open_q && (env_since_q == '0) &&
              (env_trim_q == lem_code)));
      lemma_wait_closed : assert (!lem_after_decide || !env_window_open_q);
      lemma_verify_closed : assert (!(lem_verify || lem_passing) || !env_window_open_q);
      lemma_no_cause_in_attempt :
      assert (!((lem_state >= StTrimMid) && (lem_state <= StVerifyLimit)) ||
              (u_sar.sar_cause_q == CAUSE_NONE));
      lemma_passing_slot : assert (!(lem_passing || lem_verify) || (lem_slot == SlotK1));
      lemma_measure_window :
      assert (!(lem_state == StMeasure) || (env_window_open_q && win_code_held_q &&
              (win_code_q == lem_code) && (env_trim_q == lem_code)));
      lemma_k_off_rails : assert ((lem_slot == SlotTrial) || ((lem_k != '0) && (lem_k != '1)));
      lemma_code_k :
      assert (!(lem_cycle && ((lem_slot == SlotK) || (lem_slot == SlotKAgain))) ||
              (lem_code == lem_k));
      lemma_code_k1 :
      assert (!((lem_cycle || lem_verify) && (lem_slot == SlotK1)) || (lem_code == lem_k + 1'b1));
      lemma_hist_k :
      assert (!(((lem_state == StWait || lem_state == StMeasure) && (lem_slot == SlotKAgain)) ||
                ((lem_state == StDecide) && (lem_slot == SlotK))) ||
              (hist_valid_q[0] && hist_held_q[0] && (hist_code_q[0] == lem_k) &&
               (hist_count_q[0] == u_sar.sar_count_k_q)));
      lemma_hist_again :
      assert (!(((lem_state == StWait || lem_state == StMeasure) && (lem_slot == SlotK1)) ||
                ((lem_state == StDecide) && (lem_slot == SlotKAgain))) ||
              ((hist_valid_q[1:0] == 2'b11) && (hist_held_q[1:0] == 2'b11) &&
               (hist_code_q[0] == lem_k) && (hist_code_q[1] == lem_k) &&
               (hist_count_q[0] == u_sar.sar_count_k_again_q) &&
               (hist_count_q[1] == u_sar.sar_count_k_q)));
      lemma_hist_k1 :
      assert (!(((lem_state == StDecide) && (lem_slot == SlotK1)) || lem_verify || lem_passing) ||
              ((hist_valid_q == 3'b111) && (hist_held_q == 3'b111) &&
               (hist_code_q[0] == lem_k + 1'b1) && (hist_code_q[1] == lem_k) &&
               (hist_code_q[2] == lem_k) && (hist_count_q[0] == u_sar.sar_count_k1_q) &&
               (hist_count_q[1] == u_sar.sar_count_k_again_q) &&
               (hist_count_q[2] == u_sar.sar_count_k_q)));
    end
  end

`ifdef MRT_SAR_PROGRESS
  // Count the windows each step has used: one per trial, then k, k again
  // and k + 1, and two for the start
  logic [3:0] lem_taken;
  logic [3:0] lem_seen;

  always_comb begin
    lem_taken = 4'd0;
    if (lem_slot != SlotTrial) begin
      lem_taken = 4'd5 + 4'(lem_slot);
    end else begin
      for (int bit_index = 0; bit_index < TrimW; bit_index++) begin
        if (u_sar.sar_mask_q[bit_index]) begin
          lem_taken = 4'(TrimW - 1 - bit_index);
        end
      end
    end
  end

  assign lem_seen = obs_windows_q + 4'(env_window_open_q);

  // Time each attempt from its start
  logic [EnvW-1:0] lem_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lem_age_q <= '0;
    end else if (launch) begin
      lem_age_q <= '0;
    end else if (busy && (lem_age_q != '1)) begin
      lem_age_q <= lem_age_q + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      lemma_age_trim_mid :
      assert (!(lem_state == StTrimMid) || ((lem_age_q <= EnvW'(2)) &&
              ((env_trim_q == lem_code) || (EnvW'(env_trim_wait_q) == lem_age_q))));
      lemma_age_settle :
      assert (!(lem_state == StSettle) || ((lem_age_q <= EnvW'(u_sar.sar_timer_q) + EnvW'(3)) &&
              ((u_sar.sar_trim_age_q >= 6'd8) || (u_sar.sar_trim_age_q >= u_sar.sar_timer_q))));
      lemma_age_health :
      assert (!(lem_state == StHealth) || (env_health_run_q ?
              (lem_age_q <= EnvW'(36) + EnvW'(env_health_timer_q)) : (lem_age_q <= EnvW'(44))));
      lemma_age_health_judge : assert (!(lem_state == StHealthJudge) || (lem_age_q <= EnvW'(45)));
      lemma_first_wait_settled :
      assert (!(((lem_state == StHealth) || (lem_state == StHealthJudge) ||
                 (lem_state == StWait)) && !lem_after_decide) ||
              (u_sar.sar_trim_age_q == 6'd8));
      lemma_windows_before :
      assert (!lem_before_windows || ((obs_windows_q <= 4'd1) && ((obs_windows_q == '0) ||
              (env_window_open_q ? (env_since_q + EnvW'(17) <= lem_age_q) :
                                   (env_since_q + EnvW'(1) <= lem_age_q)))));
      lemma_windows_first_wait :
      assert (!((lem_state == StWait) && !lem_after_decide) || (lem_seen <= 4'd2));
      lemma_windows_wait : assert (!lem_after_decide || (obs_windows_q <= 4'd2 + lem_taken));
      lemma_windows_measure :
      assert (!(lem_state == StMeasure) || (obs_windows_q <= 4'd2 + lem_taken));
      lemma_windows_decide :
      assert (!(lem_state == StDecide) || (obs_windows_q <= 4'd3 + lem_taken));
      lemma_windows_end :
      assert (!(lem_verify || (lem_state == StFinish) || (lem_state == StReport)) ||
              (lem_seen <= WindowBound));
    end
  end
`endif
`endif

`ifdef MRT_SAR_REACH
  // Show that a pass can be reached: the task expects the assertion to fail.
  // Fixed timing, one start and no faults keep the search short.
  always_comb begin
    assume (rst_ni || init_q);
    assume (!retry_i && !abort_i && !stall_i && !runaway_step_i && trim_take_i);
    if (busy) begin
      assume (!start_i);
    end
    if (window_valid_i || window_start_i) begin
      assume (env_since_q == (env_window_open_q ? WindowMin : GapMin) - 1'b1);
    end
  end

  always_comb begin
    if (rst_ni) begin
      reach_pass : assert (!pass);
    end
  end
`endif

`ifdef MRT_SAR_PROGRESS
  // Check the length of every attempt
  always_comb begin
    if (rst_ni) begin
      attempt_window_bound : assert (!busy || (obs_windows_q <= WindowBound));
    end
  end
`endif

endmodule
