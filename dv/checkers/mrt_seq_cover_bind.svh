// Phase sequencer cover binding

bind mrt_phase_seq mrt_seq_cover u_seq_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .timing_cfg_i   (timing_cfg_i),
    .ontime_out_i   (ontime_out_i),
    .isense_out_i   (isense_out_i),
    .seq_out_i      (seq_out_o),
    .boost_i        (vloop_seq_i.boost),
    .shed_cancel_i  (vloop_seq_i.shed_cancel),
    .running_i      (rail_running),
    .request_i      (request),
    .shed_mark_i    (shed_mark),
    .in_next_i      (in_next),
    .wanted_i       (wanted),
    .pickable_i     (pickable),
    .boost_flag_i   (boost_flag_q),
    .start_next_i   (start_d),
    .rotation_base_i(rotation_base_q),
    .off_gap_i      (off_gap_q)
);
