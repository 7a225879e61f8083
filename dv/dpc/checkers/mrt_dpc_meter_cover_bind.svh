// Power meter cover binding, one domain

bind mrt_dpc_power_domain mrt_dpc_meter_cover u_meter_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (clear_i),
    .stale_q   (stale_q),
    .lost_q    (lost_q),
    .returned_q(returned_q),
    .cur_rise_q(cur_rise_q)
);
