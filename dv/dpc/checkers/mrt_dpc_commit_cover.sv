// Shadow group commit cover points

module mrt_dpc_commit_cover
  import mrt_dpc_pkg::*;
  import mrt_dpc_regs_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   glb_enable_i,
    input logic                   lim_regs_apply_i,
    input reg_groups_t            regs_commit_i,
    input reg_groups_t            commit_safe,
    input reg_groups_t            commit_apply,
    input reg_groups_t            commit_pending_q,
    input reg_groups_t            commit_force_q,
    input logic  [NumDomains-1:0] regs_droop_close_o
);

  // Sort the pending groups by what their safe point does
  /* verilator lint_off UNUSEDSIGNAL */
  reg_groups_t pending_safe;
  reg_groups_t pending_waits;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pending_safe  = commit_pending_q & commit_safe & ~commit_force_q;
  assign pending_waits = commit_pending_q & ~commit_safe & ~commit_force_q;

  // Detector group
  commit_det_safe : cover property (@(posedge clk_i) disable iff (!rst_ni) pending_safe.det != '0);
  commit_det_waited : cover property (@(posedge clk_i) disable iff (!rst_ni) pending_waits.det != '0);
  commit_det_forced : cover property (@(posedge clk_i) disable iff (!rst_ni) commit_force_q.det != '0);
  commit_det_forced_close : cover property (@(posedge clk_i) disable iff (!rst_ni) regs_droop_close_o != '0);

  // Throttle group
  commit_thr_safe : cover property (@(posedge clk_i) disable iff (!rst_ni) pending_safe.thr != '0);
  commit_thr_waited : cover property (@(posedge clk_i) disable iff (!rst_ni) pending_waits.thr != '0);
  commit_thr_forced : cover property (@(posedge clk_i) disable iff (!rst_ni) commit_force_q.thr != '0);

  // Limiter groups, at a control tick or while disabled
  commit_lim_dom_tick : cover property (@(posedge clk_i) disable iff (!rst_ni) glb_enable_i && lim_regs_apply_i && commit_pending_q.lim_dom != '0);
  commit_lim_dom_disabled : cover property (@(posedge clk_i) disable iff (!rst_ni) !glb_enable_i && commit_pending_q.lim_dom != '0);
  commit_lim_dom_waited : cover property (@(posedge clk_i) disable iff (!rst_ni) pending_waits.lim_dom != '0);
  commit_lim_pkg_tick : cover property (@(posedge clk_i) disable iff (!rst_ni) glb_enable_i && lim_regs_apply_i && commit_pending_q.lim_pkg);
  commit_lim_pkg_disabled : cover property (@(posedge clk_i) disable iff (!rst_ni) !glb_enable_i && commit_pending_q.lim_pkg);
  commit_lim_pkg_waited : cover property (@(posedge clk_i) disable iff (!rst_ni) pending_waits.lim_pkg);

  // Commit written at the edge of an apply of the same group
  commit_kept_pending : cover property (@(posedge clk_i) disable iff (!rst_ni) (regs_commit_i & commit_apply) != '0);

endmodule
