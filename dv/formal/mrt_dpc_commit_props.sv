// Shadow commit proof harness

module mrt_dpc_commit_props
  import mrt_dpc_pkg::*;
  import mrt_dpc_regs_pkg::*;
#(
    parameter int unsigned Domains = 2
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input reg_groups_t                                commit_i,
    input reg_groups_t                                force_i,
    input logic                                       enable_i,
    input logic             [Domains-1:0]             open_i,
    input logic             [Domains-1:0][LevelW-1:0] level_i,
    input logic                                       apply_i,
    input dpc_det_cfg_t     [Domains-1:0]             det_shadow_i,
    input dpc_thr_cfg_t     [Domains-1:0]             thr_shadow_i,
    input dpc_lim_dom_cfg_t [Domains-1:0]             lim_dom_shadow_i,
    input dpc_lim_pkg_cfg_t                           lim_pkg_shadow_i
);

  logic                           init_q = 1'b1;

  dpc_det_cfg_t     [Domains-1:0] det_live;
  dpc_thr_cfg_t     [Domains-1:0] thr_live;
  dpc_lim_dom_cfg_t [Domains-1:0] lim_dom_live;
  dpc_lim_pkg_cfg_t               lim_pkg_live;
  reg_groups_t                    pending;
  logic             [Domains-1:0] close;

  mrt_dpc_regs_commit #(
      .NumDomains(Domains)
  ) u_commit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .regs_commit_i     (commit_i),
      .regs_force_i      (force_i),
      .glb_enable_i      (enable_i),
      .droop_regs_open_i (open_i),
      .thr_regs_level_i  (level_i),
      .lim_regs_apply_i  (apply_i),
      .det_shadow_i      (det_shadow_i),
      .thr_shadow_i      (thr_shadow_i),
      .lim_dom_shadow_i  (lim_dom_shadow_i),
      .lim_pkg_shadow_i  (lim_pkg_shadow_i),
      .regs_det_cfg_o    (det_live),
      .regs_thr_cfg_o    (thr_live),
      .regs_lim_dom_cfg_o(lim_dom_live),
      .regs_lim_pkg_cfg_o(lim_pkg_live),
      .commit_pending_o  (pending),
      .regs_droop_close_o(close)
  );

  // Start in reset
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Raise commits only for the groups of the build, and no forced limiter commit
  always_comb begin
    assume (!force_i.lim_pkg);
    assume (force_i.lim_dom == '0);
    for (int d = Domains; d < MaxDomains; d++) begin
      assume (!commit_i.det[d] && !commit_i.thr[d] && !commit_i.lim_dom[d]);
      assume (!force_i.det[d] && !force_i.thr[d]);
    end
  end

  // Model the pending flags and the applies from the safe points
  reg_groups_t model_pending_q;
  reg_groups_t model_force_q;
  reg_groups_t model_safe;
  reg_groups_t model_apply;

  always_comb begin
    model_safe = '0;
    model_safe.lim_pkg = apply_i || !enable_i;
    for (int d = 0; d < Domains; d++) begin
      model_safe.det[d] = !open_i[d];
      model_safe.thr[d] = level_i[d] == '0;
      model_safe.lim_dom[d] = apply_i || !enable_i;
    end
  end

  assign model_apply = (model_pending_q & model_safe) | model_force_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_pending_q <= '0;
      model_force_q   <= '0;
    end else begin
      model_pending_q <= (model_pending_q & ~model_apply) | commit_i;
      model_force_q   <= force_i;
    end
  end

  // Keep the previous cycle's shadows, live copies and applies
  reg_groups_t                    prev_apply_q;
  dpc_det_cfg_t     [Domains-1:0] prev_det_shadow_q;
  dpc_thr_cfg_t     [Domains-1:0] prev_thr_shadow_q;
  dpc_lim_dom_cfg_t [Domains-1:0] prev_lim_dom_shadow_q;
  dpc_lim_pkg_cfg_t               prev_lim_pkg_shadow_q;
  dpc_det_cfg_t     [Domains-1:0] prev_det_live_q;
  dpc_thr_cfg_t     [Domains-1:0] prev_thr_live_q;
  dpc_lim_dom_cfg_t [Domains-1:0] prev_lim_dom_live_q;
  dpc_lim_pkg_cfg_t               prev_lim_pkg_live_q;

  always_ff @(posedge clk_i) begin
    prev_apply_q          <= model_apply;
    prev_det_shadow_q     <= det_shadow_i;
    prev_thr_shadow_q     <= thr_shadow_i;
    prev_lim_dom_shadow_q <= lim_dom_shadow_i;
    prev_lim_pkg_shadow_q <= lim_pkg_shadow_i;
    prev_det_live_q       <= det_live;
    prev_thr_live_q       <= thr_live;
    prev_lim_dom_live_q   <= lim_dom_live;
    prev_lim_pkg_live_q   <= lim_pkg_live;
  end

  logic prev_reset_q;

  always_ff @(posedge clk_i) begin
    prev_reset_q <= !rst_ni;
  end

  // Check the pending flags, the applies and the event close
  always_comb begin
    if (!init_q && rst_ni) begin
      commit_pending_det : assert (pending.det[Domains-1:0] == model_pending_q.det[Domains-1:0]);
      commit_pending_thr : assert (pending.thr[Domains-1:0] == model_pending_q.thr[Domains-1:0]);
      commit_pending_lim_dom :
      assert (pending.lim_dom[Domains-1:0] == model_pending_q.lim_dom[Domains-1:0]);
      commit_pending_lim_pkg : assert (pending.lim_pkg == model_pending_q.lim_pkg);
      commit_close : assert (close == (model_force_q.det[Domains-1:0] & open_i));
    end
    if (!init_q && rst_ni && !prev_reset_q) begin
      commit_lim_pkg_applied :
      assert (!prev_apply_q.lim_pkg || (lim_pkg_live == prev_lim_pkg_shadow_q));
      commit_lim_pkg_held : assert (prev_apply_q.lim_pkg || (lim_pkg_live == prev_lim_pkg_live_q));
    end
  end

  for (genvar d = 0; d < Domains; d++) begin : g_domain
    always_comb begin
      if (!init_q && rst_ni && !prev_reset_q) begin
        commit_det_applied : assert (!prev_apply_q.det[d] || (det_live[d] == prev_det_shadow_q[d]));
        commit_det_held : assert (prev_apply_q.det[d] || (det_live[d] == prev_det_live_q[d]));
        commit_thr_applied : assert (!prev_apply_q.thr[d] || (thr_live[d] == prev_thr_shadow_q[d]));
        commit_thr_held : assert (prev_apply_q.thr[d] || (thr_live[d] == prev_thr_live_q[d]));
        commit_lim_dom_applied :
        assert (!prev_apply_q.lim_dom[d] || (lim_dom_live[d] == prev_lim_dom_shadow_q[d]));
        commit_lim_dom_held :
        assert (prev_apply_q.lim_dom[d] || (lim_dom_live[d] == prev_lim_dom_live_q[d]));
      end
    end
  end

`ifdef MRT_DPC_COMMIT_REACH
  // Show a throttle group that waits for its safe point and then applies, and
  // a commit that lands on an apply of its group: the task expects the
  // assertion to fail
  logic reach_wait_q;
  logic reach_applied_q;
  logic reach_again_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reach_wait_q    <= 1'b0;
      reach_applied_q <= 1'b0;
      reach_again_q   <= 1'b0;
    end else begin
      reach_wait_q <= reach_wait_q || (model_pending_q.thr[0] && !model_safe.thr[0] &&
                                       !model_force_q.thr[0]);
      reach_applied_q <= reach_applied_q || (reach_wait_q && model_apply.thr[0] &&
                                             !model_force_q.thr[0] && (thr_shadow_i[0] != thr_live[0]));
      reach_again_q <= reach_again_q || (model_apply.thr[0] && commit_i.thr[0]);
    end
  end

  always_comb begin
    if (!init_q && rst_ni) begin
      reach_commit_paths : assert (!(reach_applied_q && reach_again_q));
    end
  end
`endif

endmodule
