// Calibration attempt cover points

module mrt_cal_sar_cover
  import mrt_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             abort_i,
    input logic             busy_i,
    input logic             result_valid_i,
    input logic             trial_i,
    input logic [TrimW-1:0] mask_i,
    input logic             aborted_i
);

  // An abort counts in the step whose trial bit is in use, and in verify
  // once the trial bits are done.
  logic abort_taken;

  assign abort_taken = abort_i && busy_i && !result_valid_i;

  // Abort in each step
  abort_sar_step_1 : cover property (@(posedge clk_i) disable iff (!rst_ni) abort_taken && trial_i && (mask_i == TrimW'(32)));
  abort_sar_step_2 : cover property (@(posedge clk_i) disable iff (!rst_ni) abort_taken && trial_i && (mask_i == TrimW'(16)));
  abort_sar_step_3 : cover property (@(posedge clk_i) disable iff (!rst_ni) abort_taken && trial_i && (mask_i == TrimW'(8)));
  abort_sar_step_4 : cover property (@(posedge clk_i) disable iff (!rst_ni) abort_taken && trial_i && (mask_i == TrimW'(4)));
  abort_sar_step_5 : cover property (@(posedge clk_i) disable iff (!rst_ni) abort_taken && trial_i && (mask_i == TrimW'(2)));
  abort_sar_step_6 : cover property (@(posedge clk_i) disable iff (!rst_ni) abort_taken && trial_i && (mask_i == TrimW'(1)));
  abort_verify : cover property (@(posedge clk_i) disable iff (!rst_ni) abort_taken && !trial_i);

  // Add-back abort reported
  add_back_abort : cover property (@(posedge clk_i) disable iff (!rst_ni) aborted_i);

endmodule
