// Throttle arbiter proof properties binding

bind mrt_dpc_throttle mrt_dpc_throttle_formal_chk #(
    .NumDomains(NumDomains)
) u_throttle_formal_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .regs_thr_glb_i    (regs_thr_glb_i),
    .regs_thr_cfg_i    (regs_thr_cfg_i),
    .regs_thr_force_i  (regs_thr_force_i),
    .droop_thr_level_i (droop_thr_level_i),
    .sense_thr_health_i(sense_thr_health_i),
    .pwr_thr_meter_i   (pwr_thr_meter_i),
    .pwr_thr_pkg_trip_i(pwr_thr_pkg_trip_i),
    .lim_thr_floor_i   (lim_thr_floor_i),
    .thr_level_o       (thr_level_o),
    .vr_boost_o        (vr_boost_o),
    .prochot_no        (prochot_no),
    .thr_regs_level_o  (thr_regs_level_o),
    .thr_regs_prochot_o(thr_regs_prochot_o)
);
