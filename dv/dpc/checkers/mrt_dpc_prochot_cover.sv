// PROCHOT cover points

module mrt_dpc_prochot_cover
  import mrt_dpc_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                      clk_i,
    input logic                      rst_ni,
    input dpc_glb_cfg_t              regs_thr_glb_i,
    input logic                      prochot_any,
    input logic                      prochot_nq,
    input logic         [CycleW-1:0] prochot_left_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Assertion, minimum time and release
  prochot_assert : cover property (@(posedge clk_i) disable iff (!rst_ni) regs_thr_glb_i.enable && prochot_any && prochot_nq);
  prochot_renewed : cover property (@(posedge clk_i) disable iff (!rst_ni) regs_thr_glb_i.enable && prochot_any && !prochot_nq && prochot_left_q < regs_thr_glb_i.prochot_min);
  prochot_min_time_hold : cover property (@(posedge clk_i) disable iff (!rst_ni) regs_thr_glb_i.enable && !prochot_any && !prochot_nq && prochot_left_q > 16'd1);
  prochot_release : cover property (@(posedge clk_i) disable iff (!rst_ni) regs_thr_glb_i.enable && !prochot_any && !prochot_nq && prochot_left_q <= 16'd1);
  prochot_release_disable : cover property (@(posedge clk_i) disable iff (!rst_ni) !regs_thr_glb_i.enable && !prochot_nq);

endmodule
