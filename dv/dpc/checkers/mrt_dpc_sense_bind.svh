// Sense unit checker binding

bind mrt_dpc_sense_domain mrt_dpc_sense_chk #(
    .DomainIndex(DomainIndex)
) u_sense_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .active_i   (active_i),
    .valid_q1   (valid_q1),
    .volt_q1    (volt_q1),
    .judge_q2_o (judge_q2_o),
    .health_q_o (health_q_o),
    .log_lost_o (log_lost_o),
    .log_stuck_o(log_stuck_o)
);
