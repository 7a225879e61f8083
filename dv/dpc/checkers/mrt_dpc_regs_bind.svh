// DPC register checker binding

bind mrt_dpc_regs mrt_dpc_regs_chk #(
    .NumDomains(NumDomains)
) u_regs_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .apb_psel_i        (apb_psel_i),
    .apb_penable_i     (apb_penable_i),
    .apb_pwrite_i      (apb_pwrite_i),
    .apb_paddr_i       (apb_paddr_i),
    .apb_prdata_o      (apb_prdata_o),
    .apb_pready_o      (apb_pready_o),
    .apb_pslverr_o     (apb_pslverr_o),
    .regs_apb_rdata_i  (regs_apb_rdata),
    .commit_write_i    (regs_commit),
    .commit_pending_i  (commit_pending),
    .commit_force_i    (u_commit.commit_force_q),
    .droop_regs_open_i (droop_regs_open_i),
    .thr_regs_level_i  (thr_regs_level_i),
    .lim_regs_apply_i  (lim_regs_apply_i),
    .regs_droop_close_o(regs_droop_close_o),
    .regs_all_glb_o    (regs_all_glb_o),
    .regs_all_time_o   (regs_all_time_o),
    .irq_status_i      (irq_status_q),
    .irq_enable_i      (irq_enable_q),
    .regs_log_pop_o    (regs_log_pop_o),
    .irq_o             (irq_o)
);
