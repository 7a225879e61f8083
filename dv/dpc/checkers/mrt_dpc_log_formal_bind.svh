// Event log proof properties binding

bind mrt_dpc_log mrt_dpc_log_formal_chk #(
    .NumSources(NumSources)
) u_log_formal_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .all_log_req_i     (all_log_req_i),
    .regs_log_pop_i    (regs_log_pop_i),
    .log_regs_head_o   (log_regs_head_o),
    .log_regs_count_o  (log_regs_count_o),
    .log_regs_drops_o  (log_regs_drops_o),
    .log_regs_pushed_o (log_regs_pushed_o),
    .log_regs_dropped_o(log_regs_dropped_o)
);
