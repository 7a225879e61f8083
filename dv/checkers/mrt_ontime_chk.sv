// On-time phase checker

module mrt_ontime_chk
  import mrt_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               start_i,
    input logic               fine_mode_i,
    input logic               stages_enable_i,
    input logic [CoarseW-1:0] fine_count_i,
    input logic [CoarseW-1:0] coarse_count_i,
    input logic               pulse_i,
    input logic               launch_i,
    input logic               armed_i,
    input logic               busy_i,
    input logic               fine_i,
    input logic [   TapW-1:0] tap_i,
    input logic               done_i,
    input logic               bad_missing_i,
    input logic               bad_early_i
);

  localparam int unsigned AgeW = CoarseW + 1;
  localparam logic [CoarseW-1:0] CoarseMin = CoarseW'(1);

  // Own record of the pulse, kept apart from the design's counter
  logic               model_busy_q;
  logic               model_fine_q;
  logic [CoarseW-1:0] model_coarse_q;
  logic [   AgeW-1:0] model_age_q;

  logic [   AgeW-1:0] model_launch_age;
  logic [   AgeW-1:0] model_clear_age;
  logic [   AgeW-1:0] model_due_age;
  logic               model_due;

  assign model_launch_age = AgeW'(model_coarse_q);
  assign model_clear_age = model_launch_age + (model_fine_q ? AgeW'(2'd2) : '0);
  assign model_due_age = model_launch_age + AgeW'(2'd3);
  assign model_due = model_busy_q && (model_age_q == model_due_age);

  // Latch the count at each start and age the pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_fine_q   <= 1'b0;
      model_coarse_q <= CoarseMin;
    end else if (start_i && !model_busy_q) begin
      model_fine_q   <= fine_mode_i;
      model_coarse_q <= fine_mode_i ? fine_count_i : coarse_count_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_busy_q <= 1'b0;
    end else if ((start_i && !model_busy_q) || model_due) begin
      model_busy_q <= !model_due;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_age_q <= '0;
    end else if (start_i && !model_busy_q) begin
      model_age_q <= '0;
    end else if (model_busy_q) begin
      model_age_q <= model_age_q + AgeW'(1'b1);
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  // Reset is asynchronous in the design and only disables the checks here
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // Check the on-time registers
  ontime_floor_a :
  assert property (fine_count_i >= CoarseMin && coarse_count_i >= CoarseMin)
  else $error("on-time count below one cycle");

  // Check the start
  start_idle_a :
  assert property (start_i |-> !busy_i)
  else $error("start while busy");

  armed_low_at_start_a :
  assert property (start_i |-> !armed_i ##1 !armed_i)
  else $error("armed high at a start");

  busy_window_a :
  assert property (busy_i == model_busy_q)
  else $error("busy outside the edges S to S+C+4");

  // Check the pulse flop and the stage cut
  pulse_length_a :
  assert property (pulse_i |-> model_busy_q && model_age_q < model_clear_age)
  else $error("pulse longer than its count allows");

  stages_cut_a :
  assert property (!stages_enable_i |=> !pulse_i && !launch_i)
  else $error("pulse or launch kept after the stages were disabled");

  // Check launch and armed
  // The mode is latched at each start, so a coarse-only phase is judged by
  // the mode that its pulse started in, not by a change during the pulse.
  launch_fine_only_a :
  assert property (launch_i |-> fine_i && model_fine_q)
  else $error("launch in coarse-only mode");

  launch_window_a :
  assert property (launch_i |-> model_busy_q && model_age_q >= model_launch_age &&
                   model_age_q < model_clear_age)
  else $error("launch outside the edges S+C to S+C+2");

  armed_window_a :
  assert property (armed_i |-> model_busy_q && model_fine_q && model_age_q >= model_launch_age)
  else $error("armed outside the edges S+C to S+C+4");

  armed_at_fine_clear_a :
  assert property (pulse_i && model_busy_q && model_fine_q &&
                   model_age_q == model_clear_age - AgeW'(1'b1) |-> armed_i)
  else $error("armed low when the fine pulse flop clears");

  armed_over_pulse_a :
  assert property (pulse_i && armed_i |=> armed_i)
  else $error("armed fell while the pulse flop was set");

  // Check the tap
  tap_stable_a :
  assert property ($changed(tap_i) |-> $past(start_i))
  else $error("tap changed without a start");

  // Check pulse-done and the verdict
  done_due_a :
  assert property (model_due |=> done_i)
  else $error("no pulse-done at S+C+4");

  done_once_a :
  assert property (done_i |-> $past(model_due))
  else $error("pulse-done without a start C+4 before");

  bad_with_done_a :
  assert property (bad_missing_i || bad_early_i |-> done_i && model_fine_q)
  else $error("bad-pulse strobe away from a fine pulse-done");

  bad_one_kind_a :
  assert property (!(bad_missing_i && bad_early_i))
  else $error("missing and early at once");

endmodule
