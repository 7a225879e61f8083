// Event log cover binding

bind mrt_dpc_log mrt_dpc_log_cover #(
    .NumSources(NumSources)
) u_log_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .regs_log_pop_i(regs_log_pop_i),
    .log_count_q   (log_count_q),
    .log_requests  (log_requests),
    .log_written   (log_written),
    .log_lost      (log_lost)
);
