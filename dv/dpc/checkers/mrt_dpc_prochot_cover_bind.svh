// PROCHOT cover binding

bind mrt_dpc_throttle mrt_dpc_prochot_cover u_prochot_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .regs_thr_glb_i(regs_thr_glb_i),
    .prochot_any   (prochot_any),
    .prochot_nq    (prochot_nq),
    .prochot_left_q(prochot_left_q)
);
