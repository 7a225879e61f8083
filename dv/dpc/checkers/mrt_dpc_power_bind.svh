// Power meter checker binding

bind mrt_dpc_power mrt_dpc_power_chk #(
    .NumDomains(NumDomains)
) u_mrt_dpc_power_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .regs_pwr_glb_i          (regs_pwr_glb_i),
    .regs_pwr_time_i         (regs_pwr_time_i),
    .regs_pwr_cfg_i          (regs_pwr_cfg_i),
    .regs_pwr_pkg_cfg_i      (regs_pwr_pkg_cfg_i),
    .pwr_all_meter_o         (pwr_all_meter_o),
    .pwr_all_pkg_trip_o      (pwr_all_pkg_trip_o),
    .pwr_regs_pkg_power_o    (pwr_regs_pkg_power_o),
    .pwr_regs_energy_o       (pwr_regs_energy_o),
    .pwr_all_pkg_avg_o       (pwr_all_pkg_avg_o),
    .pwr_all_cur_avg_o       (pwr_all_cur_avg_o),
    .pwr_lim_avg_done_o      (pwr_lim_avg_done_o),
    .pwr_log_telem_lost_o    (pwr_log_telem_lost_o),
    .pwr_log_telem_returned_o(pwr_log_telem_returned_o),
    .pwr_log_cur_trip_o      (pwr_log_cur_trip_o),
    .pwr_log_pkg_trip_o      (pwr_log_pkg_trip_o),
    .pkg_power_q             (pkg_power_q)
);
