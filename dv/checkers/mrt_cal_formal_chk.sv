// SAR and trim hand-off checkers

// verilator lint_off SYNCASYNCNET
// The assertions are disabled by the asynchronous reset of the design they watch.
// verilator lint_off DECLFILENAME
// The SAR and hand-off checkers are kept together with one bind file for both.

module mrt_cal_sar_chk
  import mrt_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The settings are bound whole, and only the fields under check are read.
    input cal_cfg_t              cal_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                  start_i,
    input logic                  retry_i,
    input logic                  abort_i,
    input logic                  window_start_i,
    input logic     [CountW-1:0] window_count_i,
    input logic                  window_valid_i,
    input logic                  health_valid_i,
    input logic                  health_start_o,
    input logic     [ TrimW-1:0] trim_i,
    input logic                  ring_en_o,
    input logic                  trim_req_o,
    input logic     [ TrimW-1:0] trim_code_o,
    input logic                  busy_o,
    input logic                  result_valid_o,
    input cause_e                result_cause_o,
    input logic     [ TrimW-1:0] result_code_o,
    input logic     [CountW-1:0] result_count_k_o,
    input logic     [CountW-1:0] result_count_k1_o,
    input logic                  aborted_o
);

  localparam int unsigned DevW = CountW + 2;
  localparam logic signed [DevW-1:0] DevMinusOne = -DevW'(1);
  localparam logic signed [DevW-1:0] DevZero = '0;
  localparam logic [3:0] WindowBound = 4'd11;
  localparam logic [6:0] GapMin = 7'd16;
  // The line takes each requested code within two cycles, as the proof
  // assumes, in rotation too, because no attempt runs in a launching pulse.
  localparam int unsigned LineWaitW = 2;
  localparam logic [LineWaitW-1:0] LineWaitLimit = 2'd2;

  logic                                    launch;
  logic                                    pass;
  logic        [          1:0]             results_q;
  logic        [          3:0]             windows_q;
  logic                                    window_open_q;
  logic        [          6:0]             gap_q;
  logic                                    health_run_q;
  logic        [LineWaitW-1:0]             line_wait_q;

  // Window record, index 0 the newest
  logic                                    win_code_held_q;
  logic        [    TrimW-1:0]             win_code_q;
  logic        [          2:0]             hist_valid_q;
  logic        [          2:0]             hist_held_q;
  logic        [          2:0][ TrimW-1:0] hist_code_q;
  logic        [          2:0][CountW-1:0] hist_count_q;

  logic        [    TrimW-1:0]             pass_k;
  logic signed [     DevW-1:0]             pass_dev_k;
  logic signed [     DevW-1:0]             pass_dev_k1;
  logic signed [     DevW-1:0]             pass_dev_again;
  logic        [     DevW-1:0]             pass_dist_k;
  logic        [     DevW-1:0]             pass_dist_k1;
  logic        [     DevW-1:0]             pass_dist_again;
  logic        [    TrimW-1:0]             pass_nearer;
  logic        [     DevW-1:0]             pass_dist_final;

  assign launch = (start_i || retry_i) && !busy_o;
  assign pass   = result_valid_o && (result_cause_o == CAUSE_NONE);

  // Count results and windows from each start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      results_q <= '0;
      windows_q <= '0;
    end else if (launch) begin
      results_q <= '0;
      windows_q <= '0;
    end else begin
      if (result_valid_o && (results_q != 2'd3)) begin
        results_q <= results_q + 1'b1;
      end
      if (busy_o && window_valid_i && (windows_q != 4'd15)) begin
        windows_q <= windows_q + 1'b1;
      end
    end
  end

  // Follow the windows and the health check as the proof assumes them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_open_q <= 1'b1;
      gap_q         <= '0;
      health_run_q  <= 1'b0;
    end else begin
      if (window_start_i || window_valid_i) begin
        window_open_q <= window_start_i;
        gap_q         <= '0;
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end
      if (health_start_o || health_valid_i) begin
        health_run_q <= health_start_o;
      end
    end
  end

  // Time the line's move to each requested code
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_wait_q <= '0;
    end else if (!trim_req_o || (trim_i == trim_code_o)) begin
      line_wait_q <= '0;
    end else if (line_wait_q != '1) begin
      line_wait_q <= line_wait_q + 1'b1;
    end
  end

  // Record the last three windows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_code_q      <= '0;
      win_code_held_q <= 1'b0;
    end else if (window_start_i) begin
      win_code_q      <= trim_i;
      win_code_held_q <= 1'b1;
    end else if (trim_i != win_code_q) begin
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
      hist_held_q  <= {hist_held_q[1:0], win_code_held_q && (trim_i == win_code_q)};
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
  assign pass_dist_final = (result_code_o == pass_k) ? pass_dist_k : pass_dist_k1;

  // Check a pass
  pass_three_windows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass |-> ((hist_valid_q == 3'b111) && (hist_held_q == 3'b111)))
  else $error("SAR pass without three steady windows before it");

  pass_k_measured_twice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass |-> ((hist_code_q[2] == pass_k) && ({1'b0, hist_code_q[0]} == {1'b0, pass_k} + 1'b1)))
  else $error("SAR pass whose last windows were not at k, k and k + 1");

  pass_k_off_rails :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass |-> ((pass_k != '0) && (pass_k != '1)))
  else $error("SAR pass with k at %0d", pass_k);

  pass_reports_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass |-> ((result_count_k_o == hist_count_q[2]) && (result_count_k1_o == hist_count_q[0])))
  else $error("SAR pass reports counts other than those measured");

  pass_no_glitch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass |-> (pass_dist_again <= DevW'(cal_cfg_i.glitch_tol)))
  else $error("SAR pass with the two counts of k %0d apart", pass_dist_again);

  pass_brackets_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass |-> ((pass_dev_k >= DevMinusOne) && (pass_dev_k1 <= DevZero)))
  else $error("SAR pass without a bracket of the target");

  pass_takes_nearer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass |-> (result_code_o == pass_nearer))
  else $error("SAR pass at %0d, not the nearer code %0d", result_code_o, pass_nearer);

  pass_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass |-> (pass_dist_final <= DevW'(cal_cfg_i.bracket_limit)))
  else $error("SAR pass %0d counts from the target", pass_dist_final);

  pass_code_on_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass |-> (trim_i == result_code_o))
  else $error("SAR pass before its code is on the line");

  // Check every result and the end of every attempt
  result_known_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o |-> (result_cause_o <= CAUSE_BRACKET_FAIL))
  else $error("SAR result with cause %0d", result_cause_o);

  result_ring_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |-> !ring_en_o)
  else $error("SAR result with the ring on");

  ring_only_in_attempt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_en_o |-> busy_o)
  else $error("SAR ring on outside an attempt");

  attempt_from_launch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!busy_o && !launch) |=> !busy_o)
  else $error("SAR attempt without a start or retry");

  result_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o |-> (busy_o && (results_q == '0)))
  else $error("SAR second result in one attempt");

  attempt_ends_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      busy_o
  ) |-> ((results_q == 2'd1) != aborted_o))
  else $error("SAR attempt ended without exactly one result or abort");

  abort_ends_quietly :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (abort_i && busy_o && !result_valid_o) |=> (aborted_o && !busy_o && !result_valid_o))
  else $error("SAR abort did not end the attempt at once");

  abort_no_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aborted_o |-> ((results_q == '0) && $past(
      abort_i && busy_o && !result_valid_o
  )))
  else $error("SAR aborted flag without an abort, or after a result");

  // Check at the first edge out of reset rather than in reset, because a random
  // start state in simulation is only cleared at the first edge in reset
  reset_idle :
  assert property (@(posedge clk_i) (rst_ni && !$past(
      rst_ni
  )) |-> (!busy_o && !result_valid_o && !aborted_o && !ring_en_o && !trim_req_o && !health_start_o))
  else $error("SAR not idle out of reset");

  attempt_window_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> (windows_q <= WindowBound))
  else $error("SAR attempt still running after %0d windows", windows_q);

  // Count what the run reached
  reach_pass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pass);

  reach_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aborted_o);

  // Check the surroundings the proof assumes
  env_windows_alternate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(window_start_i && window_valid_i) && (!window_start_i || !window_open_q) &&
      (!window_valid_i || window_open_q))
  else $error("window start and end out of turn");

  env_gap_covers_settling :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_start_i |-> (gap_q >= GapMin - 1'b1))
  else $error("window gap of %0d cycles is shorter than the proof assumes", gap_q + 1'b1);

  env_health_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) health_valid_i |-> health_run_q)
  else $error("health count without a health check");

  env_line_follows_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trim_req_o |=> ((trim_i == $past(
      trim_i
  )) || (trim_i == $past(
      trim_code_o
  ))))
  else $error("line moved to a code other than the requested one");

  env_line_takes_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (trim_req_o && (trim_i != trim_code_o)) |-> (line_wait_q <= LineWaitLimit))
  else $error("line took more than two cycles to follow the requested code");

endmodule

module mrt_cal_handoff_chk
  import mrt_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             sar_launch_i,
    input logic             sar_req_i,
    input logic [TrimW-1:0] sar_code_i,
    input logic             pass_i,
    input logic             fail_i,
    input logic             abort_i,
    input logic             abort_keep_i,
    input logic             delta_up_i,
    input logic             delta_down_i,
    input logic             active_i,
    input logic             fine_i,
    input logic             start_i,
    input logic             busy_i,
    input logic             stages_enable_i,
    input logic             done_i,
    input logic             ring_en_i,
    input logic             eop_level_i,
    input logic [TrimW-1:0] trim_o,
    input logic             ready_o,
    input logic [TrimW-1:0] good_trim_i
);

  localparam int unsigned SumW = TrimW + 2;
  localparam logic signed [SumW-1:0] SumTop = SumW'((1 << TrimW) - 1);

  logic                    sum_valid_q;
  logic signed [ SumW-1:0] sum_q;
  logic signed [ SumW-1:0] sum_delta;
  logic signed [ SumW-1:0] sum_next;
  logic                    fine_active_q;
  logic        [TrimW-1:0] trim_prev_q;
  logic                    placed_q;
  logic                    launching_q;
  logic                    launch_pulse;

  // Sum the queued deltas from each pass, and stop checking once the sum
  // leaves the rails, where the unit clips
  assign sum_delta = delta_up_i ? SumW'(1) : (delta_down_i ? -SumW'(1) : '0);
  assign sum_next  = sum_q + sum_delta;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_q       <= '0;
    end else if (pass_i) begin
      sum_valid_q <= 1'b1;
      sum_q       <= signed'(SumW'(sar_code_i)) + sum_delta;
    end else if (fail_i || (abort_i && !abort_keep_i)) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_q <= sum_next;
      if (sum_next[SumW-1] || (sum_next > SumTop)) begin
        sum_valid_q <= 1'b0;
      end
    end
  end

  // Note a start since the phase entered rotation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_q <= 1'b0;
    end else if (start_i || !active_i) begin
      placed_q <= active_i;
    end
  end

  always_ff @(posedge clk_i) begin
    fine_active_q <= fine_i && active_i && placed_q;
    trim_prev_q   <= trim_o;
  end

  // Note a pulse started in fine mode, the only kind that launches the line,
  // until its pulse-done or until the stage disable cuts it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launching_q <= 1'b0;
    end else if (start_i || !busy_i || !stages_enable_i) begin
      launching_q <= start_i && fine_i && stages_enable_i;
    end
  end

  assign launch_pulse = (start_i && fine_i) || (busy_i && launching_q);

  // Check the line
  // A phase back in rotation takes its restore and deltas before its first
  // start, so the one-LSB rule holds from that start.
  fine_one_lsb :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fine_i && active_i && placed_q) |=> ((trim_o == $past(
      trim_o
  )) || ({1'b0, trim_o} == {1'b0, $past(
      trim_o
  )} + 1'b1) || ({1'b0, $past(
      trim_o
  )} == {1'b0, trim_o} + 1'b1)))
  else $error("fine-mode trim moved by more than one LSB");

  still_in_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) launch_pulse |=> (trim_o == $past(
      trim_o
  )))
  else $error("trim changed between the start and pulse-done of a launching pulse");

  sar_write_when_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (sar_req_i && !((!active_i || !fine_i) && !launch_pulse)) |=> (trim_o == $past(
      trim_o
  )))
  else $error("SAR code written to an active phase in fine mode or in a launching pulse");

  ready_ring_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o |-> (!ring_en_i && !eop_level_i))
  else $error("line ready with the ring on or end of pulse high");

  ready_line_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o |-> (!sar_req_i && !sar_launch_i))
  else $error("line ready while an attempt holds it");

  // A phase in rotation in fine mode carries its last good trim with the
  // deltas applied since, never a trial code or a trim awaiting its restore
  fine_rotation_good_trim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (active_i && fine_i && abort_keep_i) |-> (trim_o == good_trim_i))
  else
    $error(
        "fine-mode trim %0d in rotation differs from the last good trim %0d", trim_o, good_trim_i
    );

  drained_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ready_o && !active_i && !sar_req_i && sum_valid_q) |-> (trim_o == TrimW'(sum_q)))
  else $error("drained trim %0d differs from the pass code plus queued deltas %0d", trim_o, sum_q);

  // Count what the run reached
  reach_drained :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ready_o && !active_i && !sar_req_i && sum_valid_q);

  reach_fine_step :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fine_active_q && (trim_o != trim_prev_q));

  // Check the surroundings the proof assumes
  env_pass_on_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_i |-> (sar_req_i && (trim_o == sar_code_i) && !fail_i && !abort_i))
  else $error("pass reported before its code is on the line");

  env_attempt_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      sar_req_i
  ) |-> $past(
      pass_i || fail_i || abort_i
  ))
  else $error("SAR request dropped without a result or abort");

  env_done_after_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> (!busy_i && $past(busy_i)))
  else $error("pulse-done outside the cycle after the pulse");

  env_delta_when_fine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (delta_up_i || delta_down_i) |-> (abort_keep_i && fine_i && !(delta_up_i && delta_down_i)))
  else $error("delta queued for a phase that is not calibrated and in fine mode");

endmodule
