// Limiter checker binding

bind mrt_dpc_limit mrt_dpc_limit_chk #(
    .NumDomains(NumDomains)
) u_mrt_dpc_limit_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .regs_lim_glb_i    (regs_lim_glb_i),
    .regs_lim_time_i   (regs_lim_time_i),
    .regs_lim_pkg_cfg_i(regs_lim_pkg_cfg_i),
    .regs_lim_dom_cfg_i(regs_lim_dom_cfg_i),
    .pwr_lim_avg_done_i(pwr_lim_avg_done_i),
    .lim_regs_apply_o  (lim_regs_apply_o),
    .cap_value_o       (cap_value_o),
    .cap_update_o      (cap_update_o),
    .lim_all_cap_o     (lim_all_cap_o),
    .lim_thr_floor_o   (lim_thr_floor_o),
    .lim_log_floor_o   (lim_log_floor_o),
    .dom_cap_step      (dom_cap_step),
    .stale_q           (stale_q),
    .in_pass_q         (in_pass_q),
    .write             (write),
    .write_loop_in_pass(write_loop_in_pass),
    .hold              (hold),
    .applied           (applied),
    .write_prop        (write_prop),
    .write_pos         (write_pos),
    .integrator_d      (integrator_d)
);
