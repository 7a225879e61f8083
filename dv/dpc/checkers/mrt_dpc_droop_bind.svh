// Droop detector checker binding

bind mrt_dpc_droop_domain mrt_dpc_droop_chk #(
    .DomainIndex(DomainIndex)
) u_droop_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .active_i   (active_i),
    .close_i    (close_i),
    .judge_i    (judge_i),
    .health_i   (health_i),
    .tripped_q  (tripped_q),
    .count_q    (count_q),
    .blanked    (blanked),
    .level_q3_o (level_q3_o),
    .open_o     (open_o),
    .counters_o (counters_o),
    .log_event_o(log_event_o)
);
