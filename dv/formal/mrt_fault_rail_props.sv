// Rail state machine proof harness

module mrt_fault_rail_props
  import mrt_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input limit_cfg_t                 limit_cfg_i,
    input logic                       rail_en_i,
    input logic                       fault_clear_i,
    input logic                       ss_done_i,
    input logic                       us_tick_i,
    input logic                       all_done_i,
    input logic                       sample_valid_i,
    input logic                       sample_negative_i,
    input logic                       ov_i,
    input logic                       uv_i,
    input logic       [NumPhases-1:0] oc_phase_i,
    input logic                       oc_total_i,
    input logic                       ot_i,
    input logic                       ot_clear_i
);

  localparam int unsigned NumRailSlots = 6;
  localparam int unsigned NumProt = 5;

  logic                                         init_q = 1'b1;

  rail_state_e                                  state;
  logic                                         stages_enable;
  logic                                         cal_done;
  logic        [ FaultCountW-1:0]               restarts;
  logic        [NumRailSlots-1:0]               rail_raise;
  cause_e      [NumRailSlots-1:0]               rail_cause;
  action_e     [NumRailSlots-1:0]               rail_action;
  logic        [NumRailSlots-1:0][LineIdxW-1:0] rail_index;

  mrt_fault_rail #(
      .NumRailSlots(NumRailSlots)
  ) u_rail (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .limit_cfg_i       (limit_cfg_i),
      .rail_en_i         (rail_en_i),
      .fault_clear_i     (fault_clear_i),
      .ss_done_i         (ss_done_i),
      .us_tick_i         (us_tick_i),
      .all_done_i        (all_done_i),
      .sample_valid_i    (sample_valid_i),
      .sample_negative_i (sample_negative_i),
      .ov_i              (ov_i),
      .uv_i              (uv_i),
      .oc_phase_i        (oc_phase_i),
      .oc_total_i        (oc_total_i),
      .ot_i              (ot_i),
      .ot_clear_i        (ot_clear_i),
      .rail_state_o      (state),
      .stages_enable_o   (stages_enable),
      .integ_hold_o      (),
      .ov_mask_o         (),
      .ss_restart_o      (),
      .pgood_o           (),
      .hiccup_count_o    (restarts),
      .cal_done_o        (cal_done),
      .fault_state_next_o(),
      .rail_raise_o      (rail_raise),
      .rail_cause_o      (rail_cause),
      .rail_action_o     (rail_action),
      .rail_index_o      (rail_index)
  );

  // Start in reset
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Sort the raised causes by their configured response
  response_e [NumProt-1:0] response;
  logic                    restart_raised;
  logic                    latch_raised;

  assign response[0] = limit_cfg_i.ov_response;
  assign response[1] = limit_cfg_i.uv_response;
  assign response[2] = limit_cfg_i.oc_phase_response;
  assign response[3] = limit_cfg_i.oc_total_response;
  assign response[4] = limit_cfg_i.ot_response;

  always_comb begin
    restart_raised = 1'b0;
    latch_raised   = 1'b0;
    for (int c = 0; c < NumProt; c++) begin
      if (rail_raise[c]) begin
        latch_raised = latch_raised || (response[c] == RESP_LATCH);
        restart_raised = restart_raised || (response[c] == RESP_SHUTDOWN) ||
                         (response[c] == RESP_HICCUP);
      end
    end
  end

  // Count the ticks spent in FAULT_OFF and in REGULATE
  logic [UsW-1:0] off_ticks_q;
  logic [UsW-1:0] regulate_ticks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      off_ticks_q <= '0;
    end else if (state != RAIL_FAULT_OFF) begin
      off_ticks_q <= '0;
    end else if (us_tick_i && (off_ticks_q != '1)) begin
      off_ticks_q <= off_ticks_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regulate_ticks_q <= '0;
    end else if (state != RAIL_REGULATE) begin
      regulate_ticks_q <= '0;
    end else if (us_tick_i && (regulate_ticks_q != '1)) begin
      regulate_ticks_q <= regulate_ticks_q + 1'b1;
    end
  end

  // Count the off periods since the last OFF, fault clear or full wait in
  // REGULATE, each of which ends in a restart unless the rail is turned off
  logic                 rail_on;
  logic                 off_entry;
  logic                 leave_off;
  logic                 off_forgotten;
  logic [FaultCountW:0] off_periods_q;

  assign rail_on = (state == RAIL_SOFTSTART) || (state == RAIL_REGULATE);
  assign off_entry = rail_on &&
                     ((u_rail.state_d == RAIL_FAULT_OFF) || (u_rail.state_d == RAIL_HICCUP_WAIT));
  assign leave_off = ((state == RAIL_FAULT_OFF) || (state == RAIL_HICCUP_WAIT)) &&
                     (u_rail.state_d == RAIL_SOFTSTART);
  assign off_forgotten = (state == RAIL_OFF) || fault_clear_i ||
                         ((state == RAIL_REGULATE) && (regulate_ticks_q >= limit_cfg_i.hiccup_wait_us));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      off_periods_q <= '0;
    end else if (off_entry) begin
      off_periods_q <= (off_periods_q == '1) ? off_periods_q : off_periods_q + 1'b1;
    end else if (off_forgotten) begin
      off_periods_q <= '0;
    end
  end

  // Keep the previous cycle
  logic [FaultCountW-1:0] held_max_q;
  logic                   obs_off_short_q;
  logic                   obs_spent_q;
  logic                   obs_counted_q;
  logic [FaultCountW-1:0] obs_restarts_q;
  logic [FaultCountW-1:0] obs_max_q;
  logic                   obs_cal_done_q;
  logic                   obs_calibrate_q;

  always_ff @(posedge clk_i) begin
    held_max_q <= limit_cfg_i.hiccup_max;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_off_short_q <= 1'b0;
      obs_spent_q     <= 1'b0;
      obs_counted_q   <= 1'b0;
      obs_restarts_q  <= '0;
      obs_max_q       <= '0;
      obs_cal_done_q  <= 1'b0;
      obs_calibrate_q <= 1'b0;
    end else begin
      obs_off_short_q <= (state == RAIL_FAULT_OFF) && (off_ticks_q < limit_cfg_i.hiccup_wait_us);
      obs_spent_q <= restart_raised && rail_en_i && (restarts >= limit_cfg_i.hiccup_max);
      obs_counted_q   <= restart_raised && !latch_raised && rail_en_i &&
                         (restarts < limit_cfg_i.hiccup_max);
      obs_restarts_q <= restarts;
      obs_max_q <= limit_cfg_i.hiccup_max;
      obs_cal_done_q <= cal_done;
      obs_calibrate_q <= state == RAIL_CALIBRATE;
    end
  end

`ifdef MRT_RAIL_STEP
  // Check each step against the rules, with the limits free to change
  always_comb begin
    if (rst_ni && !init_q) begin
      rail_off_time : assert (!obs_off_short_q || (state != RAIL_SOFTSTART));
      rail_bound_latches : assert (!obs_spent_q || (state == RAIL_LATCHED));
      rail_restart_counted :
      assert (!obs_counted_q ||
              (((state == RAIL_FAULT_OFF) || (state == RAIL_HICCUP_WAIT)) &&
               (restarts == obs_restarts_q + 1'b1)));
      rail_count_bound : assert ((restarts <= obs_restarts_q) || (restarts <= obs_max_q));
    end
  end

  // Hold the end of the startup calibration from the CALIBRATE exit to OFF
  always_comb begin
    if (rst_ni && !init_q) begin
      cal_done_off : assert ((state != RAIL_OFF) || !cal_done);
      cal_done_falls : assert (!obs_cal_done_q || cal_done || (state == RAIL_OFF));
      cal_done_rises :
      assert (obs_cal_done_q || !cal_done ||
              ((state == RAIL_CALIBRATE) && (u_rail.state_d == RAIL_SOFTSTART)));
      cal_done_at_exit : assert (!(obs_calibrate_q && (state == RAIL_SOFTSTART)) || obs_cal_done_q);
    end
  end

  // Induction lemma on the state timer. It names an internal register, so a
  // renamed one fails the proof loudly rather than weakening it.
  always_comb begin
    if (rst_ni && !init_q) begin
      lemma_off_timer : assert ((state != RAIL_FAULT_OFF) || (u_rail.timer_q == off_ticks_q));
    end
  end
`endif

`ifdef MRT_RAIL_BOUND
  // Hold the limits, as a persistent fault sees them
  always_comb begin
    if (!init_q) begin
      assume (limit_cfg_i.hiccup_max == held_max_q);
    end
  end

  // Restart at most MAX times between clears, whatever the faults do
  always_comb begin
    if (rst_ni && !init_q) begin
      rail_off_periods_bounded :
      assert (off_periods_q <= (FaultCountW + 1)'(limit_cfg_i.hiccup_max));
      rail_count_bounded : assert (restarts <= limit_cfg_i.hiccup_max);
    end
  end

  // Induction lemmas on the state timer and the restart count
  always_comb begin
    if (rst_ni && !init_q) begin
      lemma_regulate_timer :
      assert ((state != RAIL_REGULATE) || (u_rail.timer_q == regulate_ticks_q));
      lemma_off_periods : assert (off_periods_q == {1'b0, restarts});
    end
  end
`endif

`ifdef MRT_RAIL_REACH
  // A shutdown restart and then a latch at the bound with MAX at 1 can be
  // reached: the task expects the assertion to fail
  logic obs_restarted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_restarted_q <= 1'b0;
    end else if ((state == RAIL_FAULT_OFF) && leave_off) begin
      obs_restarted_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && !init_q) begin
      assume (limit_cfg_i.hiccup_max == FaultCountW'(1));
      assume (limit_cfg_i.ov_response == RESP_SHUTDOWN);
      assume (limit_cfg_i.uv_response == RESP_SHUTDOWN);
      assume (limit_cfg_i.oc_phase_response == RESP_SHUTDOWN);
      assume (limit_cfg_i.oc_total_response == RESP_SHUTDOWN);
      assume (limit_cfg_i.ot_response == RESP_SHUTDOWN);
      rail_shutdown_latch_reached : assert (!(obs_restarted_q && (state == RAIL_LATCHED)));
    end
  end
`endif

  // Leave the outputs that no property reads
  logic unused_outputs;
  assign unused_outputs = ^{stages_enable, rail_cause, rail_action, rail_index};

endmodule
