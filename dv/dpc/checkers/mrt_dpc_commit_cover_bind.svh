// Shadow group commit cover binding

bind mrt_dpc_regs_commit mrt_dpc_commit_cover #(
    .NumDomains(NumDomains)
) u_commit_cover (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .glb_enable_i      (glb_enable_i),
    .lim_regs_apply_i  (lim_regs_apply_i),
    .regs_commit_i     (regs_commit_i),
    .commit_safe       (commit_safe),
    .commit_apply      (commit_apply),
    .commit_pending_q  (commit_pending_q),
    .commit_force_q    (commit_force_q),
    .regs_droop_close_o(regs_droop_close_o)
);
