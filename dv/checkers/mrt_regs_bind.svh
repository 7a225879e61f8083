// Register file checker binding

bind mrt_regs mrt_regs_chk u_regs_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .apb_psel_i      (apb_psel_i),
    .apb_penable_i   (apb_penable_i),
    .apb_pwrite_i    (apb_pwrite_i),
    .apb_prdata_o    (apb_prdata_o),
    .apb_pready_o    (apb_pready_o),
    .apb_pslverr_o   (apb_pslverr_o),
    .commit_write_i  (regs_commit_write),
    .commit_pending_i(commit_pending),
    .commit_apply_i  (commit_apply),
    .fault_ctrl_i    (fault_ctrl_i),
    .fault_status_i  (fault_status_i),
    .seq_out_i       (seq_out_i),
    .irq_status_i    (irq_status),
    .irq_enable_i    (irq_enable),
    .irq_o           (irq_o),
    .cmd_o           (cmd_o)
);
