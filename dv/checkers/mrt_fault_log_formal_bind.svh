// Cause log model checker binding

bind mrt_fault_log mrt_fault_log_formal_chk #(
    .NumSlots(NumSlots)
) u_fault_log_formal_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .us_tick_i    (us_tick_i),
    .pop_i        (pop_i),
    .raise_i      (raise_i),
    .source_i     (source_i),
    .index_i      (index_i),
    .cause_i      (cause_i),
    .action_i     (action_i),
    .repeats_i    (repeats_i),
    .head_o       (head_o),
    .level_o      (level_o),
    .dropped_o    (dropped_o),
    .logged_o     (logged_o),
    .drop_o       (drop_o),
    .filled_next_o(filled_next_o)
);
