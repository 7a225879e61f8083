// Two-flop synchronizer

module mrt_sync #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  logic [Width-1:0] sync_meta_q1;
  logic [Width-1:0] sync_out_q2;

  // Sample and resolve
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_meta_q1 <= ResetValue;
      sync_out_q2  <= ResetValue;
    end else begin
      sync_meta_q1 <= data_i;
      sync_out_q2  <= sync_meta_q1;
    end
  end

  assign data_o = sync_out_q2;

endmodule
