// Fault manager cover binding

bind mrt_fault mrt_fault_cover #(
    .NumSlots(NumSlots)
) u_fault_cover (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .limit_cfg_i       (limit_cfg_i),
    .fault_ctrl_i      (fault_ctrl_o),
    .fault_cal_i       (fault_cal_o),
    .fault_status_i    (fault_status_o),
    .line_raise_i      (u_mode.line_raise_o),
    .line_action_i     (u_mode.line_action_o),
    .line_repeats_i    (u_mode.line_repeats_o),
    .phase_raise_i     (u_mode.phase_raise_o),
    .phase_action_i    (u_mode.phase_action_o),
    .raise_i           (u_log.raise_i),
    .source_i          (u_log.source_i),
    .index_i           (u_log.index_i),
    .cause_i           (u_log.cause_i),
    .shutdown_cleared_i(u_rail.shutdown_left == '0),
    .wait_done_i       (u_rail.wait_done)
);
