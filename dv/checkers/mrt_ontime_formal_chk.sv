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

  localparam int unsigned SpecW = TonW + 3;
  localparam int unsigned AgeW = CoarseW + 1;
  localparam logic signed [SpecW-1:0] SpecTop = SpecW'(TonMax);
  localparam logic [CoarseW:0] CoarseTop = {1'b0, {CoarseW{1'b1}}};

  logic signed [  SpecW-1:0] spec_floor;
  logic signed [  SpecW-1:0] spec_fine_sum;
  logic signed [  SpecW-1:0] spec_coarse_sum;
  // The fine count takes only the coarse bits of the clamped on-time
  // verilator lint_off UNUSEDSIGNAL
  logic signed [  SpecW-1:0] spec_fine_ton;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [  SpecW-1:0] spec_coarse_ton;
  logic        [  CoarseW:0] spec_coarse_round;
  logic        [CoarseW-1:0] spec_fine_count;
  logic        [CoarseW-1:0] spec_coarse_count;
  logic        [CoarseW-1:0] spec_fine_count_q;
  logic        [CoarseW-1:0] spec_coarse_count_q;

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

  // Form both counts as the interface specification gives them
  assign spec_floor = SpecW'({min_on_i, TapW'(0)});
  assign spec_fine_sum = SpecW'(base_i) + SpecW'(signed'(balance_i)) - SpecW'(offset_i);
  assign spec_coarse_sum = SpecW'(base_i) + SpecW'(signed'(balance_i));

  always_comb begin
    spec_fine_ton = spec_fine_sum;
    if (spec_fine_sum < spec_floor) begin
      spec_fine_ton = spec_floor;
    end else if (spec_fine_sum > SpecTop) begin
      spec_fine_ton = SpecTop;
    end
    spec_coarse_ton = spec_coarse_sum;
    if (spec_coarse_sum < spec_floor) begin
      spec_coarse_ton = spec_floor;
    end else if (spec_coarse_sum > SpecTop) begin
      spec_coarse_ton = SpecTop;
    end
  end

  assign spec_fine_count = spec_fine_ton[TonW-1:TapW];
  assign spec_coarse_round = (CoarseW + 1)'((spec_coarse_ton + SpecW'(8)) >>> TapW);
  assign spec_coarse_count = (spec_coarse_round > CoarseTop) ? CoarseTop[CoarseW-1:0] :
      spec_coarse_round[CoarseW-1:0];

  // Take the counts from the cycle before the start
  always_ff @(posedge clk_i) begin
    spec_fine_count_q   <= spec_fine_count;
    spec_coarse_count_q <= spec_coarse_count;
  end

  // Age each pulse from the edge that sets its flop
  assign start = start_i && !model_busy_q;
  assign model_clear_age = AgeW'(model_count_q) + (model_fine_q ? AgeW'(2) : AgeW'(0));
  assign model_last_age = AgeW'(model_count_q) + AgeW'(3);
  assign model_fine_clear = model_on_q && model_fine_q && stages_enable_i &&
      (model_age_q + 1'b1 == model_clear_age);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_busy_q  <= 1'b0;
      model_fine_q  <= 1'b0;
      model_count_q <= CoarseW'(1);
      model_age_q   <= '0;
      model_on_q    <= 1'b0;
      model_done_q  <= 1'b0;
    end else begin
      model_done_q <= model_busy_q && (model_age_q == model_last_age);
      if (start) begin
        model_busy_q  <= 1'b1;
        model_fine_q  <= fine_mode_i;
        model_count_q <= fine_mode_i ? spec_fine_count_q : spec_coarse_count_q;
        model_age_q   <= '0;
        model_on_q    <= stages_enable_i;
      end else if (model_busy_q) begin
        model_busy_q <= (model_age_q != model_last_age);
        model_age_q  <= model_age_q + 1'b1;
        if (!stages_enable_i || (model_age_q + 1'b1 == model_clear_age)) begin
          model_on_q <= 1'b0;
        end
      end
    end
  end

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
