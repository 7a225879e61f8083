// Interrupt status and enable

module mrt_regs_irq
  import mrt_pkg::*;
  import mrt_regs_layout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register writes
    input logic            regs_status_write_i,
    input logic            regs_enable_write_i,
    input logic [RegW-1:0] apb_regs_wdata_i,
    input logic [RegW-1:0] apb_regs_lanes_i,

    // Event sources
    input logic fault_regs_logged_i,
    input logic fault_regs_pgood_i,
    input logic commit_regs_done_i,
    input logic fault_regs_cal_done_i,
    input logic fault_regs_drop_i,

    // Register contents and interrupt
    output reg_irq_t irq_status_o,
    output reg_irq_t irq_enable_o,
    output logic     irq_o
);

  logic     irq_pgood_q;
  logic     irq_cal_done_q;
  reg_irq_t irq_event;
  reg_irq_t irq_clear;
  reg_irq_t irq_status_d;
  reg_irq_t irq_status_q;
  logic     irq_status_update;
  reg_irq_t irq_enable_d;
  reg_irq_t irq_enable_q;
  logic     irq_line_q;

  // Keep the previous levels for edge events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_pgood_q    <= 1'b0;
      irq_cal_done_q <= 1'b0;
    end else begin
      irq_pgood_q    <= fault_regs_pgood_i;
      irq_cal_done_q <= fault_regs_cal_done_i;
    end
  end

  // Collect events
  always_comb begin
    irq_event             = '0;
    irq_event.fault       = fault_regs_logged_i;
    irq_event.pgood_rise  = fault_regs_pgood_i & ~irq_pgood_q;
    irq_event.pgood_fall  = ~fault_regs_pgood_i & irq_pgood_q;
    irq_event.commit_done = commit_regs_done_i;
    irq_event.cal_done    = fault_regs_cal_done_i & ~irq_cal_done_q;
    irq_event.log_drop    = fault_regs_drop_i;
  end

  // Clear on write 1, an event in the same cycle wins
  assign irq_clear = regs_status_write_i ? (apb_regs_wdata_i & IrqFields) : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_status_update = regs_status_write_i | (|irq_event);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else if (irq_status_update) begin
      irq_status_q <= irq_status_d;
    end
  end

  // Enable
  assign irq_enable_d = reg_merge(irq_enable_q, apb_regs_wdata_i, apb_regs_lanes_i, IrqFields);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
    end else if (regs_enable_write_i) begin
      irq_enable_q <= irq_enable_d;
    end
  end

  // Register the line from the next state so it moves with IRQ_STATUS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_line_q <= 1'b0;
    end else begin
      irq_line_q <= |(irq_status_d & (regs_enable_write_i ? irq_enable_d : irq_enable_q));
    end
  end

  assign irq_status_o = irq_status_q;
  assign irq_enable_o = irq_enable_q;
  assign irq_o = irq_line_q;

endmodule
