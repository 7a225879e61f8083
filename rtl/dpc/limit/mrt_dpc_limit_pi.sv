// Shared PI engine

module mrt_dpc_limit_pi
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned LoopW = 3,
    parameter int unsigned IntW  = 24,
    parameter int unsigned PropW = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    // Loop issued this cycle
    input logic             issue_i,
    input logic [LoopW-1:0] issue_loop_i,

    // Operands of every loop slot
    input logic       [(1<<LoopW)-1:0][PkgPowW-1:0] limit_i,
    input logic       [(1<<LoopW)-1:0][PkgPowW-1:0] average_i,
    input dpc_gains_t [(1<<LoopW)-1:0]              gains_i,
    input logic       [(1<<LoopW)-1:0][   IntW-1:0] integrator_i,

    // Stage 4 results
    output logic                    valid_q4_o,
    output logic        [LoopW-1:0] loop_q4_o,
    output logic signed [PropW-1:0] prop_q4_o,
    output logic        [ IntW-1:0] icand_q4_o,
    output logic                    err_neg_q4_o,
    output logic                    err_pos_q4_o
);

  localparam int unsigned DiffW = PkgPowW + 1;
  localparam int unsigned ErrW = CoefW;
  localparam int unsigned SumW = PropW + 1;
  localparam logic signed [DiffW-1:0] ErrMax = DiffW'((1 << (ErrW - 1)) - 1);
  localparam logic signed [DiffW-1:0] ErrMin = DiffW'(-(1 << (ErrW - 1)));
  localparam logic signed [SumW-1:0] IntMax = SumW'((1 << IntW) - 1);

  // Shift and clip the error
  logic signed [DiffW-1:0] diff;
  logic signed [DiffW-1:0] diff_shifted;
  logic signed [ ErrW-1:0] err;

  assign diff = $signed({1'b0, limit_i[issue_loop_i]}) - $signed({1'b0, average_i[issue_loop_i]});
  assign diff_shifted = diff >>> gains_i[issue_loop_i].err_shift;

  always_comb begin
    if (diff_shifted > ErrMax) begin
      err = ErrMax[ErrW-1:0];
    end else if (diff_shifted < ErrMin) begin
      err = ErrMin[ErrW-1:0];
    end else begin
      err = diff_shifted[ErrW-1:0];
    end
  end

  logic                    valid_q1;
  logic        [LoopW-1:0] loop_q1;
  logic signed [ ErrW-1:0] err_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
      loop_q1  <= '0;
      err_q1   <= '0;
    end else if (clear_i) begin
      valid_q1 <= 1'b0;
      loop_q1  <= '0;
      err_q1   <= '0;
    end else begin
      valid_q1 <= issue_i;
      if (issue_i) begin
        loop_q1 <= issue_loop_i;
        err_q1  <= err;
      end
    end
  end

  // Multiply the error by kp
  logic signed [PropW-1:0] prop;

  // The product of an unsigned 16-bit gain and a signed 16-bit error fits in 32 bits
  assign prop = PropW'($signed({1'b0, gains_i[loop_q1].kp}) * $signed({err_q1[ErrW-1], err_q1}));

  logic                    valid_q2;
  logic        [LoopW-1:0] loop_q2;
  logic signed [ ErrW-1:0] err_q2;
  logic signed [PropW-1:0] prop_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q2 <= 1'b0;
      loop_q2  <= '0;
      err_q2   <= '0;
      prop_q2  <= '0;
    end else if (clear_i) begin
      valid_q2 <= 1'b0;
      loop_q2  <= '0;
      err_q2   <= '0;
      prop_q2  <= '0;
    end else begin
      valid_q2 <= valid_q1;
      if (valid_q1) begin
        loop_q2 <= loop_q1;
        err_q2  <= err_q1;
        prop_q2 <= prop;
      end
    end
  end

  // Multiply the error by ki
  logic signed [PropW-1:0] integ;

  assign integ = PropW'($signed({1'b0, gains_i[loop_q2].ki}) * $signed({err_q2[ErrW-1], err_q2}));

  logic                    valid_q3;
  logic        [LoopW-1:0] loop_q3;
  logic signed [ ErrW-1:0] err_q3;
  logic signed [PropW-1:0] prop_q3;
  logic signed [PropW-1:0] integ_q3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q3 <= 1'b0;
      loop_q3  <= '0;
      err_q3   <= '0;
      prop_q3  <= '0;
      integ_q3 <= '0;
    end else if (clear_i) begin
      valid_q3 <= 1'b0;
      loop_q3  <= '0;
      err_q3   <= '0;
      prop_q3  <= '0;
      integ_q3 <= '0;
    end else begin
      valid_q3 <= valid_q2;
      if (valid_q2) begin
        loop_q3  <= loop_q2;
        err_q3   <= err_q2;
        prop_q3  <= prop_q2;
        integ_q3 <= integ;
      end
    end
  end

  // Add to the integrator and clip to its range
  logic signed [SumW-1:0] icand_sum;
  logic        [IntW-1:0] icand;

  assign icand_sum = $signed(
      {{(SumW - IntW) {1'b0}}, integrator_i[loop_q3]}
  ) + $signed(
      {integ_q3[PropW-1], integ_q3}
  );

  always_comb begin
    if (icand_sum < 0) begin
      icand = '0;
    end else if (icand_sum > IntMax) begin
      icand = IntMax[IntW-1:0];
    end else begin
      icand = icand_sum[IntW-1:0];
    end
  end

  logic                    valid_q4;
  logic        [LoopW-1:0] loop_q4;
  logic signed [PropW-1:0] prop_q4;
  logic        [ IntW-1:0] icand_q4;
  logic                    err_neg_q4;
  logic                    err_pos_q4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q4   <= 1'b0;
      loop_q4    <= '0;
      prop_q4    <= '0;
      icand_q4   <= '0;
      err_neg_q4 <= 1'b0;
      err_pos_q4 <= 1'b0;
    end else if (clear_i) begin
      valid_q4   <= 1'b0;
      loop_q4    <= '0;
      prop_q4    <= '0;
      icand_q4   <= '0;
      err_neg_q4 <= 1'b0;
      err_pos_q4 <= 1'b0;
    end else begin
      valid_q4 <= valid_q3;
      if (valid_q3) begin
        loop_q4    <= loop_q3;
        prop_q4    <= prop_q3;
        icand_q4   <= icand;
        err_neg_q4 <= err_q3 < 0;
        err_pos_q4 <= err_q3 > 0;
      end
    end
  end

  assign valid_q4_o   = valid_q4;
  assign loop_q4_o    = loop_q4;
  assign prop_q4_o    = prop_q4;
  assign icand_q4_o   = icand_q4;
  assign err_neg_q4_o = err_neg_q4;
  assign err_pos_q4_o = err_pos_q4;

endmodule
