// Trim hand-off proof harness

module mrt_cal_handoff_props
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
    input logic             delta_up_i,
    input logic             delta_down_i,
    input logic             active_i,
    input logic             fine_i,
    input logic             start_i,
    input logic             busy_i,
    input logic             stages_enable_i,
    input logic             ring_en_i,
    input logic             eop_level_i
);

  localparam int unsigned SumW = TrimW + 2;
  localparam logic signed [SumW-1:0] SumTop = SumW'((1 << TrimW) - 1);

  logic                    init_q = 1'b1;
  logic        [TrimW-1:0] trim;
  logic                    ready;

  // Surroundings
  logic                    env_passed_q;
  logic                    env_busy_prev_q;
  logic                    env_start_prev_q;
  logic                    env_end_prev_q;
  logic                    env_req_prev_q;
  logic                    env_placed_q;
  logic                    env_launching_q;
  logic                    env_launch_pulse;
  logic                    done;

  // Observers
  logic                    obs_live_q;
  logic        [TrimW-1:0] obs_trim_prev_q;
  logic                    obs_fine_active_q;
  logic                    obs_in_pulse_q;
  logic                    obs_any_pulse_q;
  logic                    obs_sar_req_q;
  logic                    obs_write_allowed_q;
  logic                    obs_moved;
  logic                    obs_one_step;

  // Expected trim: the code of the last pass plus every delta queued since
  logic                    sum_valid_q;
  logic signed [ SumW-1:0] sum_q;
  logic signed [ SumW-1:0] sum_delta;

  mrt_cal_handoff u_handoff (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sar_launch_i   (sar_launch_i),
      .sar_req_i      (sar_req_i),
      .sar_code_i     (sar_code_i),
      .pass_i         (pass_i),
      .fail_i         (fail_i),
      .abort_i        (abort_i),
      .abort_keep_i   (env_passed_q),
      .delta_up_i     (delta_up_i),
      .delta_down_i   (delta_down_i),
      .active_i       (active_i),
      .fine_i         (fine_i),
      .start_i        (start_i),
      .busy_i         (busy_i),
      .stages_enable_i(stages_enable_i),
      .done_i         (done),
      .ring_en_i      (ring_en_i),
      .eop_level_i    (eop_level_i),
      .trim_o         (trim),
      .ready_o        (ready),
      .clip_o         ()
  );

  // Start in reset
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Keep the table's pass flag, the pulse of the previous cycle and whether
  // the phase has started since it entered rotation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_passed_q     <= 1'b0;
      env_busy_prev_q  <= 1'b0;
      env_start_prev_q <= 1'b0;
      env_end_prev_q   <= 1'b0;
      env_req_prev_q   <= 1'b0;
      env_placed_q     <= 1'b0;
    end else begin
      if (start_i || !active_i) begin
        env_placed_q <= active_i;
      end
      if (pass_i || fail_i) begin
        env_passed_q <= pass_i;
      end
      env_busy_prev_q  <= busy_i;
      env_start_prev_q <= start_i;
      env_end_prev_q   <= pass_i || fail_i || abort_i;
      env_req_prev_q   <= sar_req_i;
    end
  end

  // Strobe pulse-done in the cycle after the last busy one
  assign done = env_busy_prev_q && !busy_i;

  // Note a pulse started in fine mode, the only kind that launches the line,
  // until its pulse-done or the stage disable that cuts it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_launching_q <= 1'b0;
    end else if (start_i || !busy_i || !stages_enable_i) begin
      env_launching_q <= start_i && fine_i && stages_enable_i;
    end
  end

  assign env_launch_pulse = (start_i && fine_i) || (busy_i && env_launching_q);

  // Constrain the attempt, the pulses and the deltas
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (!rst_ni) begin
      assume (!sar_req_i && !pass_i && !fail_i && !abort_i && !busy_i);
      assume (!delta_up_i && !delta_down_i);
    end
    if (pass_i) begin
      assume (sar_req_i && (trim == sar_code_i) && !fail_i && !abort_i);
    end
    if (fail_i) begin
      assume (sar_req_i && !abort_i);
    end
    if (abort_i) begin
      assume (sar_req_i);
    end
    if (env_end_prev_q) begin
      assume (!sar_req_i);
    end
    if (env_req_prev_q && !sar_req_i) begin
      assume (env_end_prev_q || !rst_ni);
    end
    if (busy_i) begin
      assume (env_busy_prev_q || env_start_prev_q);
    end
    if (env_start_prev_q && !env_busy_prev_q) begin
      assume (busy_i);
    end
    assume (!(delta_up_i && delta_down_i));
    if (delta_up_i || delta_down_i) begin
      assume (env_passed_q && fine_i);
    end
  end

  // Sum the queued deltas from each pass
  assign sum_delta = delta_up_i ? SumW'(1) : (delta_down_i ? -SumW'(1) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_q       <= '0;
    end else if (pass_i) begin
      sum_valid_q <= 1'b1;
      sum_q       <= signed'(SumW'(sar_code_i)) + sum_delta;
    end else if (fail_i || (abort_i && !env_passed_q)) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_q <= sum_q + sum_delta;
    end
  end

  // Keep the sum between the rails, where no delta is clipped
  always_comb begin
    if (sum_valid_q) begin
      assume (!sum_q[SumW-1] && (sum_q <= SumTop));
    end
  end

  // Keep the previous cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_live_q          <= 1'b0;
      obs_trim_prev_q     <= '0;
      obs_fine_active_q   <= 1'b0;
      obs_in_pulse_q      <= 1'b0;
      obs_any_pulse_q     <= 1'b0;
      obs_sar_req_q       <= 1'b0;
      obs_write_allowed_q <= 1'b0;
    end else begin
      obs_live_q          <= 1'b1;
      obs_trim_prev_q     <= trim;
      obs_fine_active_q   <= fine_i && active_i && env_placed_q;
      obs_in_pulse_q      <= env_launch_pulse;
      obs_any_pulse_q     <= (start_i || busy_i) && !sar_req_i;
      obs_sar_req_q       <= sar_req_i;
      obs_write_allowed_q <= (!active_i || !fine_i) && !env_launch_pulse;
    end
  end

  assign obs_moved = (trim != obs_trim_prev_q);
  assign obs_one_step = ({1'b0, trim} == {1'b0, obs_trim_prev_q} + 1'b1) ||
      ({1'b0, obs_trim_prev_q} == {1'b0, trim} + 1'b1);

`ifdef MRT_HANDOFF_CHECK
  // Check the line
  always_comb begin
    if (rst_ni && obs_live_q) begin
      fine_one_lsb : assert (!obs_fine_active_q || !obs_moved || obs_one_step);
      still_in_pulse : assert (!obs_in_pulse_q || !obs_moved);
      no_delta_in_pulse : assert (!obs_any_pulse_q || !obs_moved);
      sar_write_when_allowed : assert (!obs_sar_req_q || !obs_moved || obs_write_allowed_q);
    end
    if (rst_ni) begin
      ready_ring_off : assert (!ready || (!ring_en_i && !eop_level_i));
      ready_line_free : assert (!ready || (!sar_req_i && !sar_launch_i));
      ready_on_sum : assert (!(ready && sum_valid_q) || (trim == TrimW'(sum_q)));
      drained_sum :
      assert (!(ready && !active_i && !sar_req_i && sum_valid_q) || (trim == TrimW'(sum_q)));
    end
  end

  // Induction lemmas on the unit's queue, last good trim and restore flag.
  // They name internal signals, so a renamed register fails the proof
  // loudly rather than weakening it.
  always_comb begin
    if (rst_ni) begin
      lemma_sum_follows_pass : assert (sum_valid_q == env_passed_q);
      lemma_sum_split :
      assert (!sum_valid_q || (sum_q == signed'(SumW'(u_handoff.good_trim_q)) + u_handoff.queue_q));
      lemma_placed : assert (env_placed_q == u_handoff.placed_q);
      lemma_launching : assert (env_launching_q == u_handoff.launching_q);
      lemma_line_at_good :
      assert (!sum_valid_q || (trim == u_handoff.good_trim_q) || u_handoff.restore_pending_q ||
              env_req_prev_q);
    end
  end
`endif

`ifdef MRT_HANDOFF_REACH
  // Show that a drained line can be reached after a pass, a delta, a
  // recalibration that wrote the line and its abort: the task expects the
  // assertion to fail
  logic             reach_restored_q;
  logic [TrimW-1:0] reach_pass_code_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reach_restored_q  <= 1'b0;
      reach_pass_code_q <= '0;
    end else if (pass_i) begin
      reach_restored_q  <= 1'b0;
      reach_pass_code_q <= sar_code_i;
    end else if (abort_i && env_passed_q && (trim != reach_pass_code_q)) begin
      reach_restored_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      reach_drained_after_abort :
      assert (!(ready && !active_i && !sar_req_i && sum_valid_q && reach_restored_q &&
                (trim != reach_pass_code_q)));
    end
  end
`endif

endmodule
