// On-time cover binding

bind mrt_ontime_phase mrt_ontime_cover u_ontime_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .launch_i     (launch_o),
    .tap_i        (tap_o),
    .bad_missing_i(bad_missing_o),
    .bad_early_i  (bad_early_o)
);
