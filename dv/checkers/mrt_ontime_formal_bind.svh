// On-time pulse model checker binding

bind mrt_ontime_phase mrt_ontime_formal_chk u_ontime_formal_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .base_i         (base_i),
    .min_on_i       (min_on_i),
    .balance_i      (balance_i),
    .offset_i       (offset_i),
    .start_i        (start_i),
    .fine_mode_i    (fine_mode_i),
    .stages_enable_i(stages_enable_i),
    .pwm_o          (pwm_o),
    .launch_o       (launch_o),
    .on_o           (on_o),
    .busy_o         (busy_o),
    .done_o         (done_o),
    .armed_i        (armed_q)
);
