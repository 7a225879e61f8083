// PI engine checker binding

bind mrt_dpc_limit_pi mrt_dpc_limit_pi_chk #(
    .LoopW(LoopW),
    .IntW (IntW),
    .PropW(PropW)
) u_limit_pi_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .valid_q4_o  (valid_q4_o),
    .loop_q4_o   (loop_q4_o),
    .prop_q4_o   (prop_q4_o),
    .icand_q4_o  (icand_q4_o),
    .err_neg_q4_o(err_neg_q4_o),
    .err_pos_q4_o(err_pos_q4_o)
);
