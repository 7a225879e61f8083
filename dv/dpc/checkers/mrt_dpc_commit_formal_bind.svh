// Shadow commit proof properties binding

bind mrt_dpc_regs_commit mrt_dpc_commit_formal_chk #(
    .NumDomains(NumDomains)
) u_commit_formal_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .regs_commit_i     (regs_commit_i),
    .regs_force_i      (regs_force_i),
    .glb_enable_i      (glb_enable_i),
    .droop_regs_open_i (droop_regs_open_i),
    .thr_regs_level_i  (thr_regs_level_i),
    .lim_regs_apply_i  (lim_regs_apply_i),
    .det_shadow_i      (det_shadow_i),
    .thr_shadow_i      (thr_shadow_i),
    .lim_dom_shadow_i  (lim_dom_shadow_i),
    .lim_pkg_shadow_i  (lim_pkg_shadow_i),
    .regs_det_cfg_o    (regs_det_cfg_o),
    .regs_thr_cfg_o    (regs_thr_cfg_o),
    .regs_lim_dom_cfg_o(regs_lim_dom_cfg_o),
    .regs_lim_pkg_cfg_o(regs_lim_pkg_cfg_o),
    .commit_pending_o  (commit_pending_o),
    .regs_droop_close_o(regs_droop_close_o)
);
