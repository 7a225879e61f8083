// Current sense shared multiplier

module mrt_isense_mul
  import mrt_isense_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Operands and their tag
    input logic signed [MulAW-1:0] mul_a_i,
    input logic        [MulBW-1:0] mul_b_i,
    input mul_tag_t                mul_tag_i,

    // Product two cycles later
    output logic signed [MulPW-1:0] mul_product_o,
    output mul_tag_t                mul_tag_o
);

  logic signed [MulAW-1:0] mul_a_q1;
  logic        [MulBW-1:0] mul_b_q1;
  mul_tag_t                mul_tag_q1;
  logic signed [MulPW-1:0] mul_product_d;
  logic signed [MulPW-1:0] mul_product_q2;
  mul_tag_t                mul_tag_q2;

  // Register the operands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_a_q1 <= '0;
      mul_b_q1 <= '0;
    end else if (mul_tag_i.valid) begin
      mul_a_q1 <= mul_a_i;
      mul_b_q1 <= mul_b_i;
    end
  end

  // Multiply, B is unsigned so it gets a zero sign bit
  assign mul_product_d = MulPW'(mul_a_q1 * $signed({1'b0, mul_b_q1}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_product_q2 <= '0;
    end else if (mul_tag_q1.valid) begin
      mul_product_q2 <= mul_product_d;
    end
  end

  // Move the tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_tag_q1 <= '0;
      mul_tag_q2 <= '0;
    end else begin
      mul_tag_q1 <= mul_tag_i;
      mul_tag_q2 <= mul_tag_q1;
    end
  end

  assign mul_product_o = mul_product_q2;
  assign mul_tag_o = mul_tag_q2;

endmodule
