// Fault manager checker binding

bind mrt_fault mrt_fault_chk #(
    .NumSlots(NumSlots)
) u_fault_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .limit_cfg_i   (limit_cfg_i),
    .cmd_i         (cmd_i),
    .ref_out_i     (ref_out_i),
    .cal_fault_i   (cal_fault_i),
    .fault_cal_i   (fault_cal_o),
    .fault_ctrl_i  (fault_ctrl_o),
    .fault_status_i(fault_status_o),
    .raise_i       (u_log.raise_i),
    .source_i      (u_log.source_i),
    .cause_i       (u_log.cause_i)
);
