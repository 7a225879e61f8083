// Voltage loop cover binding

bind mrt_vloop mrt_vloop_cover u_vloop_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .boost_i       (vloop_seq_o.boost),
    .boost_armed_i (boost_armed_q1),
    .sample_valid_i(adc_err_valid_q0),
    .trigger_i     (vloop_seq_o.trigger),
    .regulate_i    (fault_ctrl_i.rail_state == mrt_pkg::RAIL_REGULATE),
    .rise_over_i   (boost_rise_over),
    .err_i         (err_wide),
    .boost_on_i    (loop_cfg_i.boost_on)
);
