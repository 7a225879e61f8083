// Throttle arbiter cover binding, one domain

bind mrt_dpc_throttle_domain mrt_dpc_throttle_cover u_throttle_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .active_i     (active_i),
    .cfg_i        (cfg_i),
    .force_i      (force_i),
    .droop_level_i(droop_level_i),
    .health_i     (health_i),
    .stale_i      (stale_i),
    .cur_trip_i   (cur_trip_i),
    .pkg_trip_i   (pkg_trip_i),
    .floor_i      (floor_i),
    .request      (request),
    .level_q      (level_q),
    .hold_q       (hold_q),
    .release_q    (release_q),
    .reach        (reach),
    .step         (step)
);
