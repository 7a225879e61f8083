// Reset synchronizer

module mrt_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic rst_meta_q1;
  logic rst_out_q2;

  // Assert at once, release on the second edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_meta_q1 <= 1'b0;
      rst_out_q2  <= 1'b0;
    end else begin
      rst_meta_q1 <= 1'b1;
      rst_out_q2  <= rst_meta_q1;
    end
  end

  assign rst_no = rst_out_q2;

endmodule
