// On-time phase proof harness

module mrt_ontime_phase_props
  import mrt_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic [   TonW-1:0] base_i,
    input logic [CoarseW-1:0] min_on_i,
    input logic [   BalW-1:0] balance_i,
    input logic [   InsW-1:0] offset_i,
    input logic               start_i,
    input logic               fine_mode_i,
    input logic               stages_enable_i,
    input logic               eop_i
);

  localparam int unsigned AgeW = CoarseW + 1;

  logic                      init_q = 1'b1;

  logic                      pwm;
  logic        [   TapW-1:0] tap;
  logic                      launch;
  logic                      on;
  logic                      busy;
  logic                      done;
  logic                      bad_missing;
  logic                      bad_early;
  logic                      eop_level;
  logic                      armed;

  // Counts from the on-time formulas
  logic        [CoarseW-1:0] spec_fine_count_q;
  logic        [CoarseW-1:0] spec_coarse_count_q;

  // Pulse model
  logic                      start;
  logic                      model_busy_q;
  logic                      model_fine_q;
  logic        [CoarseW-1:0] model_count_q;
  logic        [   AgeW-1:0] model_age_q;
  logic        [   AgeW-1:0] model_clear_age;
  logic        [   AgeW-1:0] model_last_age;
  logic                      model_on_q;
  logic                      model_done_q;
  logic                      model_fine_clear;

  // Observers
  logic                      obs_start_q;
  logic                      obs_pulse_q;
  logic                      obs_armed_q;
  logic                      obs_fine_clear_q;

  mrt_ontime_phase u_phase (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .base_i         (base_i),
      .min_on_i       (min_on_i),
      .balance_i      (balance_i),
      .offset_i       (offset_i),
      .start_i        (start_i),
      .fine_mode_i    (fine_mode_i),
      .stages_enable_i(stages_enable_i),
      .eop_i          (eop_i),
      .pwm_o          (pwm),
      .tap_o          (tap),
      .launch_o       (launch),
      .on_o           (on),
      .busy_o         (busy),
      .done_o         (done),
      .bad_missing_o  (bad_missing),
      .bad_early_o    (bad_early),
      .eop_level_o    (eop_level)
  );

  assign armed = u_phase.armed_q;

  // Start in reset
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // Constrain reset, MIN_ON and the starts
  // The Ton stage floors MIN_ON at one cycle, and the sequencer starts only
  // an idle phase.
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    assume (min_on_i != '0);
    if (model_busy_q || !rst_ni) begin
      assume (!start_i);
    end
  end

  assign start = start_i && rst_ni;

  // Run the reference model
  mrt_ontime_phase_model u_model (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .base_i         (base_i),
      .min_on_i       (min_on_i),
      .balance_i      (balance_i),
      .offset_i       (offset_i),
      .start_i        (start),
      .fine_mode_i    (fine_mode_i),
      .stages_enable_i(stages_enable_i),
      .fine_count_o   (spec_fine_count_q),
      .coarse_count_o (spec_coarse_count_q),
      .busy_o         (model_busy_q),
      .fine_o         (model_fine_q),
      .count_o        (model_count_q),
      .age_o          (model_age_q),
      .clear_age_o    (model_clear_age),
      .last_age_o     (model_last_age),
      .on_o           (model_on_q),
      .done_o         (model_done_q),
      .fine_clear_o   (model_fine_clear)
  );

  // Keep the previous cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_start_q      <= 1'b0;
      obs_pulse_q      <= 1'b0;
      obs_armed_q      <= 1'b0;
      obs_fine_clear_q <= 1'b0;
    end else begin
      obs_start_q      <= start;
      obs_pulse_q      <= on;
      obs_armed_q      <= armed;
      obs_fine_clear_q <= model_fine_clear;
    end
  end

`ifdef MRT_PULSE_CHECK
  // Check the pulse against its count
  always_comb begin
    if (rst_ni) begin
      pulse_within_count :
      assert (!(on || pwm) || (model_busy_q && (model_age_q < model_clear_age)));
      pulse_follows_count : assert (on == model_on_q);
      busy_window : assert (busy == model_busy_q);
      done_at_count_plus_four : assert (done == model_done_q);
      launch_fine_only : assert (!launch || (model_busy_q && model_fine_q));
      launch_window :
      assert (!launch || ((model_age_q >= AgeW'(model_count_q)) &&
                          (model_age_q < model_clear_age)));
      armed_low_at_start : assert (!start || !armed);
      armed_low_after_start : assert (!obs_start_q || !armed);
      armed_after_pulse : assert (!(obs_armed_q && !armed) || !obs_pulse_q);
      armed_at_fine_clear : assert (!model_fine_clear || armed);
      armed_after_fine_clear : assert (!obs_fine_clear_q || armed);
    end
  end

  // Induction lemmas on the unit's counter, flags and on-time registers. They
  // name internal signals, so a renamed register fails the proof loudly
  // rather than weakening it.
  always_comb begin
    if (rst_ni) begin
      lemma_busy : assert (u_phase.busy_q == model_busy_q);
      lemma_fine : assert (u_phase.fine_q == model_fine_q);
      lemma_count : assert (model_count_q != '0);
      lemma_age : assert (!model_busy_q || (model_age_q <= model_last_age));
      lemma_left : assert (!model_busy_q || (u_phase.left_q == model_last_age - model_age_q));
      lemma_launch :
      assert (u_phase.launch_q == (model_on_q && model_fine_q &&
                                   (model_age_q >= AgeW'(model_count_q))));
      lemma_armed :
      assert (armed == (model_busy_q && model_fine_q && (model_age_q >= AgeW'(model_count_q))));
      lemma_done : assert (u_phase.done_q == model_done_q);
    end
    if (!init_q) begin
      lemma_fine_register :
      assert ((u_phase.ontime_fine_q8[TonW-1:TapW] == spec_fine_count_q) &&
              (spec_fine_count_q != '0));
      lemma_coarse_register :
      assert ((u_phase.ontime_coarse_q8 == spec_coarse_count_q) && (spec_coarse_count_q != '0));
    end
  end
`endif

`ifdef MRT_PULSE_REACH
  // Show that a fine pulse can clear at its count with end of pulse seen
  // and reach its pulse-done: the task expects the assertion to fail
  logic reach_cleared_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reach_cleared_q <= 1'b0;
    end else if (start) begin
      reach_cleared_q <= 1'b0;
    end else if (model_fine_clear && u_phase.eop_seen_q) begin
      reach_cleared_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      reach_done_after_fine_clear : assert (!(reach_cleared_q && done && (model_count_q > 2)));
    end
  end
`endif

endmodule
