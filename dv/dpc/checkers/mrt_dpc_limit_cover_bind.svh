// Limiter cover binding

bind mrt_dpc_limit mrt_dpc_limit_cover #(
    .NumDomains(NumDomains)
) u_limit_cover (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .clear             (clear),
    .clear_domain      (clear_domain),
    .pwr_lim_avg_done_i(pwr_lim_avg_done_i),
    .period_wrap       (period_wrap),
    .busy_q            (busy_q),
    .step_last         (step_last),
    .lim_regs_apply_o  (lim_regs_apply_o),
    .regs_lim_pkg_cfg_i(regs_lim_pkg_cfg_i),
    .regs_lim_dom_cfg_i(regs_lim_dom_cfg_i),
    .stale_q           (stale_q),
    .cap_value_o       (cap_value_o),
    .cap_update_o      (cap_update_o),
    .lim_thr_floor_o   (lim_thr_floor_o),
    .write             (write),
    .write_loop        (write_loop),
    .hold              (hold),
    .write_out         (write_out),
    .applied           (applied),
    .write_rise        (write_rise),
    .write_pos         (write_pos),
    .write_loop_in_pass(write_loop_in_pass)
);
