// Register file cover binding

bind mrt_regs mrt_regs_cover u_regs_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .apb_psel_i      (apb_psel_i),
    .apb_penable_i   (apb_penable_i),
    .apb_pready_i    (apb_pready_o),
    .apb_pslverr_i   (apb_pslverr_o),
    .commit_pending_i(commit_pending),
    .commit_apply_i  (commit_apply)
);
