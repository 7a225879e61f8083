// Calibration engine checker binding

bind mrt_cal mrt_cal_chk #(
    .ENABLE_TRACKING(ENABLE_TRACKING)
) u_mrt_cal_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .cal_cfg_i   (cal_cfg_i),
    .seq_out_i   (seq_out_i),
    .ontime_out_i(ontime_out_i),
    .fault_ctrl_i(fault_ctrl_i),
    .dl_trim_o   (dl_trim_o),
    .dl_ring_en_o(dl_ring_en_o),
    .cal_fault_o (cal_fault_o),
    .cal_ready_o (cal_ready_o),
    .cal_status_o(cal_status_o),
    .fault_cal_i (fault_cal_i),
    .window_start(ref_window_start),
    .track_active(track_active)
);
