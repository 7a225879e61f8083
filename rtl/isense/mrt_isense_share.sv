// Current sharing loop

module mrt_isense_share
  import mrt_pkg::*;
  import mrt_isense_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Average and sharing products from the multiplier
    input logic signed [MulPW-1:0] mul_product_i,
    input mul_tag_t                mul_tag_i,

    // Set and configuration
    input logic [NumPhases-1:0] seq_active_i,
    input logic [   BalW-2:0] share_clamp_i,

    // Average for the sharing requests
    output logic signed [AvgW-1:0] share_average_o,
    output logic                   share_average_valid_o,
    output logic                   share_last_o,

    // Balance correction in fine LSBs
    output balance_t balance_o
);

  localparam logic [PhaseIdxW-1:0] LastPhase = PhaseIdxW'(NumPhases - 1);

  logic signed [      AvgW-1:0]                average_q3;
  logic                                        average_valid_q3;
  logic                                        average_hit;
  logic                                        share_hit;
  logic signed [ ShareIntW-1:0]                share_read;
  logic signed [ShareProdW-1:0]                share_product;
  logic signed [ ShareSumW-1:0]                share_sum_d;
  logic signed [ ShareSumW-1:0]                share_sum_q3;
  phase_tag_t                                  share_tag_d;
  phase_tag_t                                  share_tag_q3;
  logic signed [ ShareSumW-1:0]                share_limit;
  logic signed [ ShareIntW-1:0]                share_next;
  logic signed [ NumPhases-1:0][ShareIntW-1:0] share_int_q4;
  logic signed [      BalW-1:0]                balance_limit;
  logic        [ NumPhases-1:0][     BalW-1:0] balance_d;
  logic        [ NumPhases-1:0][     BalW-1:0] balance_q5;
  logic                                        unused_product;

  // Route the product, both kinds fit below bit RecipFracW + AvgW and the rest repeats the sign
  assign average_hit = mul_tag_i.valid & (mul_tag_i.op == MUL_AVERAGE);
  assign share_hit = mul_tag_i.valid & (mul_tag_i.op == MUL_SHARE);
  assign unused_product = ^mul_product_i[MulPW-1:RecipFracW+AvgW];

  // Average of the active phases, total times 1/n
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      average_q3 <= '0;
    end else if (average_hit) begin
      average_q3 <= mul_product_i[RecipFracW+:AvgW];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      average_valid_q3 <= 1'b0;
    end else begin
      average_valid_q3 <= average_hit;
    end
  end

  // Add GAIN x (average - F) to the integrator
  assign share_read = share_int_q4[mul_tag_i.phase];
  assign share_product = mul_product_i[ShareProdW-1:0];
  assign share_sum_d = ShareSumW'(share_read) + ShareSumW'(share_product);

  always_comb begin
    share_tag_d.valid = share_hit;
    share_tag_d.phase = mul_tag_i.phase;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_sum_q3 <= '0;
    end else if (share_hit) begin
      share_sum_q3 <= share_sum_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_tag_q3 <= '0;
    end else begin
      share_tag_q3 <= share_tag_d;
    end
  end

  // Clamp the integrator to CLAMP in integer balance LSBs, an inactive phase restarts at 0
  assign share_limit = ShareSumW'({share_clamp_i, ShareFracW'(0)});

  always_comb begin
    if (!seq_active_i[share_tag_q3.phase]) begin
      share_next = '0;
    end else if (share_sum_q3 > share_limit) begin
      share_next = ShareIntW'(share_limit);
    end else if (share_sum_q3 < -share_limit) begin
      share_next = ShareIntW'(-share_limit);
    end else begin
      share_next = ShareIntW'(share_sum_q3);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_int_q4 <= '0;
    end else begin
      for (int unsigned phase = 0; phase < NumPhases; phase++) begin
        if (share_tag_q3.valid && share_tag_q3.phase == PhaseIdxW'(phase)) begin
          share_int_q4[phase] <= share_next;
        end
      end
    end
  end

  // Balance is the integrator in fine LSBs, clamped again so a smaller CLAMP acts at once
  assign balance_limit = {1'b0, share_clamp_i};

  always_comb begin
    logic signed [BalW-1:0] whole;
    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      whole = share_int_q4[phase][ShareIntW-1-:BalW];
      if (whole > balance_limit) begin
        balance_d[phase] = balance_limit;
      end else if (whole < -balance_limit) begin
        balance_d[phase] = -balance_limit;
      end else begin
        balance_d[phase] = whole;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      balance_q5 <= '0;
    end else begin
      balance_q5 <= balance_d;
    end
  end

  assign share_average_o = average_q3;
  assign share_average_valid_o = average_valid_q3;
  assign share_last_o = share_tag_q3.valid & (share_tag_q3.phase == LastPhase);
  assign balance_o.correction = balance_q5;

endmodule
