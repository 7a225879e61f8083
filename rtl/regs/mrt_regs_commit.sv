// Shadow group commit

module mrt_regs_commit
  import mrt_pkg::*;
  import mrt_regs_layout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Commit request and safe points
    input logic  regs_commit_write_i,
    input safe_t unit_regs_safe_i,

    // Shadow copies
    input loop_cfg_t   loop_shadow_i,
    input timing_cfg_t timing_shadow_i,
    input isense_cfg_t isense_shadow_i,
    input limit_cfg_t  limit_shadow_i,

    // Live copies
    output loop_cfg_t   loop_cfg_o,
    output timing_cfg_t timing_cfg_o,
    output isense_cfg_t isense_cfg_o,
    output limit_cfg_t  limit_cfg_o,

    // Commit state
    output shadow_group_t commit_pending_o,
    output shadow_group_t commit_apply_o,
    output logic commit_done_o
);

  shadow_group_t commit_safe;
  shadow_group_t commit_apply;
  shadow_group_t commit_pending_d;
  shadow_group_t commit_pending_q;
  logic          commit_pending_update;
  loop_cfg_t     loop_live_q;
  timing_cfg_t   timing_live_q;
  isense_cfg_t   isense_live_q;
  limit_cfg_t    limit_live_q;

  // Apply each pending group at its safe point
  always_comb begin
    commit_safe.loop   = unit_regs_safe_i.loop_safe;
    commit_safe.timing = unit_regs_safe_i.timing_safe;
    commit_safe.isense = unit_regs_safe_i.isense_safe;
    commit_safe.limits = 1'b1;
  end

  assign commit_apply = commit_pending_q & commit_safe;

  // Mark every group on commit, which wins over an apply in the same cycle
  assign commit_pending_d = regs_commit_write_i ? '1 : commit_pending_q & ~commit_apply;
  assign commit_pending_update = regs_commit_write_i | (|commit_apply);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q <= '0;
    end else if (commit_pending_update) begin
      commit_pending_q <= commit_pending_d;
    end
  end

  // Copy shadow to live
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_live_q <= loop_view(LoopRegsReset);
    end else if (commit_apply.loop) begin
      loop_live_q <= loop_shadow_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_live_q <= timing_view(TimingRegsReset);
    end else if (commit_apply.timing) begin
      timing_live_q <= timing_shadow_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      isense_live_q <= isense_view(IsenseRegsReset);
    end else if (commit_apply.isense) begin
      isense_live_q <= isense_shadow_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_live_q <= limit_view(LimitRegsReset);
    end else if (commit_apply.limits) begin
      limit_live_q <= limit_shadow_i;
    end
  end

  assign loop_cfg_o = loop_live_q;
  assign timing_cfg_o = timing_live_q;
  assign isense_cfg_o = isense_live_q;
  assign limit_cfg_o = limit_live_q;

  assign commit_pending_o = commit_pending_q;
  assign commit_apply_o = commit_apply;
  assign commit_done_o = (|commit_pending_q) & ~(|commit_pending_d);

endmodule
