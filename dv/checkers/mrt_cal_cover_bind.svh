// Calibration engine cover binding

bind mrt_cal_sar mrt_cal_sar_cover u_cal_sar_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .abort_i       (abort_i),
    .busy_i        (busy_o),
    .result_valid_i(result_valid_o),
    .trial_i       (sar_slot_q == SLOT_TRIAL),
    .mask_i        (sar_mask_q),
    .aborted_i     (aborted_o)
);

bind mrt_cal_track mrt_cal_track_cover u_cal_track_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .step_up_i  (step_up_o),
    .step_down_i(step_down_o)
);

bind mrt_cal_handoff mrt_cal_handoff_cover u_cal_handoff_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .active_i    (active_i),
    .delta_move_i(apply_move)
);
