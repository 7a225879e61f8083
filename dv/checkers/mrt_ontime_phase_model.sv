// On-time pulse reference model

module mrt_ontime_phase_model
  import mrt_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [   TonW-1:0]   base_i,
    input  logic [CoarseW-1:0]   min_on_i,
    input  logic [   BalW-1:0]   balance_i,
    input  logic [   InsW-1:0]   offset_i,
    input  logic                 start_i,
    input  logic                 fine_mode_i,
    input  logic                 stages_enable_i,
    output logic [CoarseW-1:0]   fine_count_o,
    output logic [CoarseW-1:0]   coarse_count_o,
    output logic                 busy_o,
    output logic                 fine_o,
    output logic [CoarseW-1:0]   count_o,
    output logic [  CoarseW:0]   age_o,
    output logic [  CoarseW:0]   clear_age_o,
    output logic [  CoarseW:0]   last_age_o,
    output logic                 on_o,
    output logic                 done_o,
    output logic                 fine_clear_o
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

  logic                      busy_q;
  logic                      fine_q;
  logic        [CoarseW-1:0] count_q;
  logic        [   AgeW-1:0] age_q;
  logic        [   AgeW-1:0] clear_age;
  logic        [   AgeW-1:0] last_age;
  logic                      on_q;
  logic                      done_q;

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
  assign clear_age = AgeW'(count_q) + (fine_q ? AgeW'(2) : AgeW'(0));
  assign last_age = AgeW'(count_q) + AgeW'(3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      fine_q  <= 1'b0;
      count_q <= CoarseW'(1);
      age_q   <= '0;
      on_q    <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      done_q <= busy_q && (age_q == last_age);
      if (start_i) begin
        busy_q  <= 1'b1;
        fine_q  <= fine_mode_i;
        count_q <= fine_mode_i ? spec_fine_count_q : spec_coarse_count_q;
        age_q   <= '0;
        on_q    <= stages_enable_i;
      end else if (busy_q) begin
        busy_q <= (age_q != last_age);
        age_q  <= age_q + 1'b1;
        if (!stages_enable_i || (age_q + 1'b1 == clear_age)) begin
          on_q <= 1'b0;
        end
      end
    end
  end

  // Drive the outputs
  assign fine_count_o   = spec_fine_count_q;
  assign coarse_count_o = spec_coarse_count_q;
  assign busy_o         = busy_q;
  assign fine_o         = fine_q;
  assign count_o        = count_q;
  assign age_o          = age_q;
  assign clear_age_o    = clear_age;
  assign last_age_o     = last_age;
  assign on_o           = on_q;
  assign done_o         = done_q;
  assign fine_clear_o   = on_q && fine_q && stages_enable_i && (age_q + 1'b1 == clear_age);

endmodule
