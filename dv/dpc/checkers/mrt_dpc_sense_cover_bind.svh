// Sense unit cover binding

bind mrt_dpc_sense_domain mrt_dpc_sense_cover u_sense_cover (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .active_i     (active_i),
    .cfg_i        (cfg_i),
    .meter_stale_i(meter_stale_i),
    .valid_q1     (valid_q1),
    .volt_q1      (volt_q1),
    .slope_trip   (slope_trip),
    .ref_step     (ref_step),
    .stuck_d      (stuck_d),
    .health_q_o   (health_q_o),
    .log_lost_o   (log_lost_o),
    .log_stuck_o  (log_stuck_o)
);
