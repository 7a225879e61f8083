// Shadow commit proof properties

module mrt_dpc_commit_formal_chk
  import mrt_dpc_pkg::*;
  import mrt_dpc_regs_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input reg_groups_t                                   regs_commit_i,
    input reg_groups_t                                   regs_force_i,
    input logic                                          glb_enable_i,
    input logic             [NumDomains-1:0]             droop_regs_open_i,
    input logic             [NumDomains-1:0][LevelW-1:0] thr_regs_level_i,
    input logic                                          lim_regs_apply_i,
    input dpc_det_cfg_t     [NumDomains-1:0]             det_shadow_i,
    input dpc_thr_cfg_t     [NumDomains-1:0]             thr_shadow_i,
    input dpc_lim_dom_cfg_t [NumDomains-1:0]             lim_dom_shadow_i,
    input dpc_lim_pkg_cfg_t                              lim_pkg_shadow_i,
    input dpc_det_cfg_t     [NumDomains-1:0]             regs_det_cfg_o,
    input dpc_thr_cfg_t     [NumDomains-1:0]             regs_thr_cfg_o,
    input dpc_lim_dom_cfg_t [NumDomains-1:0]             regs_lim_dom_cfg_o,
    input dpc_lim_pkg_cfg_t                              regs_lim_pkg_cfg_o,
    input reg_groups_t                                   commit_pending_o,
    input logic             [NumDomains-1:0]             regs_droop_close_o
);

  default clocking cb @(posedge clk_i);
  endclocking

  // Reset is asynchronous in the design and only disables the checks here
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // Model the pending flags and the applies from the safe points
  reg_groups_t model_pending_q;
  reg_groups_t model_force_q;
  reg_groups_t model_safe;
  reg_groups_t model_apply;

  always_comb begin
    model_safe = '0;
    model_safe.lim_pkg = lim_regs_apply_i || !glb_enable_i;
    for (int d = 0; d < NumDomains; d++) begin
      model_safe.det[d] = !droop_regs_open_i[d];
      model_safe.thr[d] = thr_regs_level_i[d] == '0;
      model_safe.lim_dom[d] = lim_regs_apply_i || !glb_enable_i;
    end
  end

  assign model_apply = (model_pending_q & model_safe) | model_force_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_pending_q <= '0;
      model_force_q   <= '0;
    end else begin
      model_pending_q <= (model_pending_q & ~model_apply) | regs_commit_i;
      model_force_q   <= regs_force_i;
    end
  end

  // Check the pending flags, the applies and the event close
  commit_pending_det :
  assert property (commit_pending_o.det[NumDomains-1:0] == model_pending_q.det[NumDomains-1:0])
  else
    $error(
        "detector pending flags %b, model expects %b", commit_pending_o.det, model_pending_q.det
    );

  commit_pending_thr :
  assert property (commit_pending_o.thr[NumDomains-1:0] == model_pending_q.thr[NumDomains-1:0])
  else
    $error(
        "throttle pending flags %b, model expects %b", commit_pending_o.thr, model_pending_q.thr
    );

  commit_pending_lim_dom :
  assert property (commit_pending_o.lim_dom[NumDomains-1:0] ==
                   model_pending_q.lim_dom[NumDomains-1:0])
  else
    $error(
        "limiter pending flags %b, model expects %b",
        commit_pending_o.lim_dom,
        model_pending_q.lim_dom
    );

  commit_pending_lim_pkg :
  assert property (commit_pending_o.lim_pkg == model_pending_q.lim_pkg)
  else $error("package limiter pending flag differs from the model");

  commit_close :
  assert property (regs_droop_close_o == (model_force_q.det[NumDomains-1:0] & droop_regs_open_i))
  else $error("event close differs from a forced detector commit");

  commit_lim_pkg_applied :
  assert property (model_apply.lim_pkg |=> regs_lim_pkg_cfg_o == $past(lim_pkg_shadow_i))
  else $error("package limiter group not copied at its apply");

  commit_lim_pkg_held :
  assert property (!model_apply.lim_pkg |=> $stable(regs_lim_pkg_cfg_o))
  else $error("package limiter group changed without an apply");

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    commit_det_applied :
    assert property (model_apply.det[d] |=> regs_det_cfg_o[d] == $past(det_shadow_i[d]))
    else $error("domain %0d detector group not copied at its apply", d);

    commit_det_held :
    assert property (!model_apply.det[d] |=> $stable(regs_det_cfg_o[d]))
    else $error("domain %0d detector group changed without an apply", d);

    commit_thr_applied :
    assert property (model_apply.thr[d] |=> regs_thr_cfg_o[d] == $past(thr_shadow_i[d]))
    else $error("domain %0d throttle group not copied at its apply", d);

    commit_thr_held :
    assert property (!model_apply.thr[d] |=> $stable(regs_thr_cfg_o[d]))
    else $error("domain %0d throttle group changed without an apply", d);

    commit_lim_dom_applied :
    assert property (model_apply.lim_dom[d] |=> regs_lim_dom_cfg_o[d] == $past(lim_dom_shadow_i[d]))
    else $error("domain %0d limiter group not copied at its apply", d);

    commit_lim_dom_held :
    assert property (!model_apply.lim_dom[d] |=> $stable(regs_lim_dom_cfg_o[d]))
    else $error("domain %0d limiter group changed without an apply", d);

    // Count what the run reached
    reach_thr_wait :
    cover property (model_pending_q.thr[d] && !model_safe.thr[d] && !model_force_q.thr[d]);

    reach_det_wait :
    cover property (model_pending_q.det[d] && !model_safe.det[d] && !model_force_q.det[d]);
  end

  // Check the surroundings the proof assumes
  env_no_limiter_force :
  assert property (!regs_force_i.lim_pkg && (regs_force_i.lim_dom == '0))
  else $error("forced commit of a limiter group");

endmodule
