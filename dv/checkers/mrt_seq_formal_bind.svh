// Sequencer pick and take-out model checker binding

bind mrt_phase_seq mrt_seq_formal_chk u_seq_formal_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .timing_cfg_i(timing_cfg_i),
    .vloop_seq_i (vloop_seq_i),
    .ontime_out_i(ontime_out_i),
    .cal_ready_i (cal_ready_i),
    .fault_ctrl_i(fault_ctrl_i),
    .isense_out_i(isense_out_i),
    .timing_safe_i(timing_safe_o),
    .seq_out_i   (seq_out_o),
    .ps_en_i     (ps_en_o),
    .wanted_i    (wanted)
);
