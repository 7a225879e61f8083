// Carry-save adder

module mrt_vloop_csa #(
    parameter int unsigned Width = 8
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic [Width-1:0] c_i,
    input  logic             carry_i,
    output logic [Width-1:0] sum_o,
    output logic [Width-1:0] carry_o
);

  logic [Width-2:0] majority;

  // Add each bit column
  assign sum_o = a_i ^ b_i ^ c_i;
  assign majority = (a_i[Width-2:0] & b_i[Width-2:0]) |
                    (a_i[Width-2:0] & c_i[Width-2:0]) |
                    (b_i[Width-2:0] & c_i[Width-2:0]);

  // Shift the carries up and put the carry in at the free bit
  assign carry_o = {majority, carry_i};

endmodule
