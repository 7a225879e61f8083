// Package power and update engine cover binding

bind mrt_dpc_power mrt_dpc_power_cover #(
    .NumDomains(NumDomains)
) u_power_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear         (clear),
    .clear_domain  (clear_domain),
    .meter         (meter),
    .regs_pwr_cfg_i(regs_pwr_cfg_i),
    .pkg_rise_q    (pkg_rise_q),
    .tick_i        (regs_pwr_time_i.us_tick),
    .busy_q        (u_avg.busy_q),
    .start         (u_avg.start),
    .write         (u_avg.write),
    .carry_q3      (u_avg.carry_q3),
    .job_q3        (u_avg.job_q3)
);
