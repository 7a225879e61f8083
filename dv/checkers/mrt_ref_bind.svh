// Reference checker binding

bind mrt_ref mrt_ref_chk u_ref_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ref_cfg_i   (ref_cfg_i),
    .fault_ctrl_i(fault_ctrl_i),
    .ref_out_i   (ref_out_o)
);
