// Register file cover points

module mrt_regs_cover
  import mrt_regs_layout_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          apb_psel_i,
    input logic          apb_penable_i,
    input logic          apb_pready_i,
    input logic          apb_pslverr_i,
    input shadow_group_t commit_pending_i,
    input shadow_group_t commit_apply_i
);

  // Find a group that waited for its safe point
  // The limits group applies at once, so its bit is never read.
  /* verilator lint_off UNUSEDSIGNAL */
  shadow_group_t waited_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      waited_q <= commit_pending_i & ~commit_apply_i;
    end
  end

  // Commit per group
  commit_loop : cover property (@(posedge clk_i) disable iff (!rst_ni) commit_apply_i.loop);
  commit_timing : cover property (@(posedge clk_i) disable iff (!rst_ni) commit_apply_i.timing);
  commit_isense : cover property (@(posedge clk_i) disable iff (!rst_ni) commit_apply_i.isense);
  commit_limits : cover property (@(posedge clk_i) disable iff (!rst_ni) commit_apply_i.limits);
  commit_loop_waited : cover property (@(posedge clk_i) disable iff (!rst_ni) commit_apply_i.loop && waited_q.loop);
  commit_timing_waited : cover property (@(posedge clk_i) disable iff (!rst_ni) commit_apply_i.timing && waited_q.timing);
  commit_isense_waited : cover property (@(posedge clk_i) disable iff (!rst_ni) commit_apply_i.isense && waited_q.isense);

  // Error response
  apb_slave_error : cover property (@(posedge clk_i) disable iff (!rst_ni) apb_psel_i && apb_penable_i && apb_pready_i && apb_pslverr_i);

endmodule
