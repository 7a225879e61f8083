// PI engine checker

module mrt_dpc_limit_pi_chk #(
    parameter int unsigned LoopW = 3,
    parameter int unsigned IntW  = 24,
    parameter int unsigned PropW = 32
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    valid_q4_o,
    input logic        [LoopW-1:0] loop_q4_o,
    input logic signed [PropW-1:0] prop_q4_o,
    input logic        [ IntW-1:0] icand_q4_o,
    input logic                    err_neg_q4_o,
    input logic                    err_pos_q4_o
);

  // Count clock edges in reset
  // The check waits for one edge in reset, because the flops take an
  // asynchronous reset only after the evaluation in which the reset falls, and
  // from a random start they take it at the first edge.
  logic [1:0] chk_reset_edges_q;

  initial chk_reset_edges_q = '0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      chk_reset_edges_q <= '0;
    end else if (chk_reset_edges_q != 2'd3) begin
      chk_reset_edges_q <= chk_reset_edges_q + 2'd1;
    end
  end

  // Engine idle in reset
  a_reset_idle :
  assert property (@(posedge clk_i) (!rst_ni && chk_reset_edges_q != '0) |->
      (!valid_q4_o && loop_q4_o == '0 && prop_q4_o == '0 && icand_q4_o == '0 &&
       !err_neg_q4_o && !err_pos_q4_o))
  else $error("PI engine output stage not clear in reset");

endmodule
