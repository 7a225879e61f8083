// On-time pulse model checker

module mrt_ontime_formal_chk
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
    input logic               pwm_o,
    input logic               launch_o,
    input logic               on_o,
    input logic               busy_o,
    input logic               done_o,
    input logic               armed_i
);

  localparam int unsigned AgeW = CoarseW + 1;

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

  // Take a start only at an idle phase
  assign start = start_i && !model_busy_q;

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
      .fine_count_o   (),
      .coarse_count_o (),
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

  default clocking cb @(posedge clk_i);
  endclocking

  // Reset is asynchronous in the design and only disables the checks here
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // Check the pulse against its count
  pulse_within_count :
  assert property (on_o || pwm_o |-> model_busy_q && (model_age_q < model_clear_age))
  else $error("pulse past its count plus two cycles");

  pulse_follows_count :
  assert property (on_o == model_on_q)
  else $error("pulse flop differs from the count");

  busy_window :
  assert property (busy_o == model_busy_q)
  else $error("busy outside the edges S to S+C+4");

  done_at_count_plus_four :
  assert property (done_o == model_done_q)
  else $error("pulse-done away from S+C+4");

  launch_fine_only :
  assert property (launch_o |-> model_busy_q && model_fine_q)
  else $error("launch in coarse-only mode");

  launch_window :
  assert property (launch_o |-> (model_age_q >= AgeW'(model_count_q)) &&
                   (model_age_q < model_clear_age))
  else $error("launch outside the edges S+C to S+C+2");

  // Check armed around the pulse flop
  armed_low_at_start :
  assert property (start |-> !armed_i)
  else $error("armed high at a start");

  armed_low_after_start :
  assert property (start |=> !armed_i)
  else $error("armed high at the edge that sets the pulse flop");

  armed_after_pulse :
  assert property ($fell(armed_i) |-> !$past(on_o))
  else $error("armed fell while the pulse flop was set");

  armed_at_fine_clear :
  assert property (model_fine_clear |-> armed_i)
  else $error("armed low before the fine pulse flop clears");

  armed_after_fine_clear :
  assert property (model_fine_clear |=> armed_i)
  else $error("armed fell with the fine pulse flop");

  // Count what the run reached
  reach_fine_clear :
  cover property (model_fine_clear);

  reach_coarse_done :
  cover property (model_done_q && !model_fine_q);

  // Check the surroundings the proof assumes
  env_min_on :
  assert property (min_on_i != '0)
  else $error("MIN_ON of 0 at the phase");

  env_start_idle :
  assert property (start_i |-> !model_busy_q)
  else $error("start while the phase is busy");

endmodule
