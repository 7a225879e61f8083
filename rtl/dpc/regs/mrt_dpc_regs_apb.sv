// Register APB front end

module mrt_dpc_regs_apb
  import mrt_dpc_pkg::*;
  import mrt_dpc_regs_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [ApbAddrW-1:0] apb_paddr_i,
    input  logic [ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbStrbW-1:0] apb_pstrb_i,
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic                apb_pready_o,
    output logic                apb_pslverr_o,

    // Register side
    input  logic     [RegW-1:0] regs_apb_rdata_i,
    output reg_sel_t            apb_regs_sel_o,
    output logic                apb_regs_read_o,
    output logic                apb_regs_write_o,
    output logic     [RegW-1:0] apb_regs_wdata_o,
    output logic     [RegW-1:0] apb_regs_lanes_o
);

  logic                    apb_setup;
  logic                    apb_access_first;
  logic                    apb_access_last;
  reg_sel_t                apb_sel_d;
  logic                    apb_error_d;
  reg_sel_t                apb_sel_q1;
  logic                    apb_write_q1;
  logic                    apb_error_q1;
  logic                    apb_ready_q2;
  logic                    apb_slverr_q2;
  logic     [ApbDataW-1:0] apb_rdata_q2;
  logic                    apb_response_update;
  logic                    apb_slverr_d;
  logic     [ApbDataW-1:0] apb_rdata_d;

  // Classify the bus cycle
  assign apb_setup = apb_psel_i & ~apb_penable_i;
  assign apb_access_first = apb_psel_i & apb_penable_i & ~apb_ready_q2;
  assign apb_access_last = apb_psel_i & apb_penable_i & apb_ready_q2;

  // Decode in the setup cycle
  assign apb_sel_d = reg_decode(apb_paddr_i, NumDomains);
  assign apb_error_d = (apb_sel_d.id == REG_NONE) | (|apb_paddr_i[1:0]) |
      (apb_pwrite_i & reg_read_only(
      apb_sel_d.id
  ));

  // An access without a setup cycle answers with an error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_sel_q1   <= '{id: REG_NONE, domain: '0};
      apb_write_q1 <= 1'b0;
      apb_error_q1 <= 1'b1;
    end else if (apb_setup) begin
      apb_sel_q1   <= apb_sel_d;
      apb_write_q1 <= apb_pwrite_i;
      apb_error_q1 <= apb_error_d;
    end
  end

  // Register the response at the end of the first access cycle
  assign apb_response_update = apb_access_first | apb_ready_q2;
  assign apb_slverr_d = apb_access_first & apb_error_q1;
  assign apb_rdata_d = (apb_access_first & ~apb_error_q1 & ~apb_write_q1) ? regs_apb_rdata_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_ready_q2  <= 1'b0;
      apb_slverr_q2 <= 1'b0;
      apb_rdata_q2  <= '0;
    end else if (apb_response_update) begin
      apb_ready_q2  <= apb_access_first;
      apb_slverr_q2 <= apb_slverr_d;
      apb_rdata_q2  <= apb_rdata_d;
    end
  end

  assign apb_prdata_o  = apb_rdata_q2;
  assign apb_pready_o  = apb_ready_q2;
  assign apb_pslverr_o = apb_slverr_q2;

  // Expand the strobes to bit lanes
  for (genvar lane = 0; lane < ApbStrbW; lane++) begin : g_lane
    assign apb_regs_lanes_o[lane*8+:8] = {8{apb_pstrb_i[lane]}};
  end

  // Read in the first access cycle, write at the edge that ends the transfer
  assign apb_regs_sel_o   = apb_sel_q1;
  assign apb_regs_read_o  = apb_access_first & ~apb_error_q1 & ~apb_write_q1;
  assign apb_regs_write_o = apb_access_last & apb_write_q1 & ~apb_slverr_q2;
  assign apb_regs_wdata_o = apb_pwdata_i;

endmodule
