// On-time checker binding

bind mrt_ontime_phase mrt_ontime_chk u_ontime_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (start_i),
    .fine_mode_i    (fine_mode_i),
    .stages_enable_i(stages_enable_i),
    .fine_count_i   (ontime_fine_q8[TonW-1:TapW]),
    .coarse_count_i (ontime_coarse_q8),
    .pulse_i        (pulse_q),
    .launch_i       (launch_q),
    .armed_i        (armed_q),
    .busy_i         (busy_q),
    .fine_i         (fine_q),
    .tap_i          (tap_q),
    .done_i         (done_q),
    .bad_missing_i  (bad_missing_q),
    .bad_early_i    (bad_early_q)
);
