// Droop detector cover binding

bind mrt_dpc_droop_domain mrt_dpc_droop_cover u_droop_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .active_i    (active_i),
    .cfg_i       (cfg_i),
    .close_i     (close_i),
    .judge_i     (judge_i),
    .health_i    (health_i),
    .counted     (counted),
    .blank_start (blank_start),
    .blanked     (blanked),
    .tripped_q   (tripped_q),
    .level_q     (level_q),
    .level_d     (level_d),
    .open_q      (open_q),
    .opening     (opening),
    .returning   (returning),
    .merge_last  (merge_last),
    .merge_left_q(merge_left_q),
    .log_valid_q (log_valid_q)
);
