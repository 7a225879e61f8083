// Fault manager checker binding

bind mrt_fault mrt_fault_chk u_fault_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cmd_i         (cmd_i),
    .cal_fault_i   (cal_fault_i),
    .fault_cal_i   (fault_cal_o),
    .fault_ctrl_i  (fault_ctrl_o),
    .fault_status_i(fault_status_o)
);
