// Limiter cap proof properties binding

bind mrt_dpc_limit mrt_dpc_limit_formal_chk #(
    .NumDomains(NumDomains)
) u_limit_formal_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .regs_lim_glb_i    (regs_lim_glb_i),
    .regs_lim_pkg_cfg_i(regs_lim_pkg_cfg_i),
    .regs_lim_dom_cfg_i(regs_lim_dom_cfg_i),
    .pwr_lim_meter_i   (pwr_lim_meter_i),
    .lim_regs_apply_o  (lim_regs_apply_o),
    .cap_value_o       (cap_value_o),
    .cap_update_o      (cap_update_o),
    .lim_all_cap_o     (lim_all_cap_o)
);
