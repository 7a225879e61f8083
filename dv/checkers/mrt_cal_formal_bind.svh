// SAR and trim hand-off checker binding

bind mrt_cal_sar mrt_cal_sar_chk u_mrt_cal_sar_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cal_cfg_i        (cal_cfg_i),
    .start_i          (start_i),
    .retry_i          (retry_i),
    .abort_i          (abort_i),
    .window_start_i   (window_start_i),
    .window_count_i   (window_count_i),
    .window_valid_i   (window_valid_i),
    .health_valid_i   (health_valid_i),
    .health_start_o   (health_start_o),
    .trim_i           (trim_i),
    .ring_en_o        (ring_en_o),
    .trim_req_o       (trim_req_o),
    .trim_code_o      (trim_code_o),
    .busy_o           (busy_o),
    .result_valid_o   (result_valid_o),
    .result_cause_o   (result_cause_o),
    .result_code_o    (result_code_o),
    .result_count_k_o (result_count_k_o),
    .result_count_k1_o(result_count_k1_o),
    .aborted_o        (aborted_o)
);

bind mrt_cal_handoff mrt_cal_handoff_chk u_mrt_cal_handoff_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .sar_req_i   (sar_req_i),
    .sar_code_i  (sar_code_i),
    .pass_i      (pass_i),
    .fail_i      (fail_i),
    .abort_i     (abort_i),
    .abort_keep_i(abort_keep_i),
    .delta_up_i  (delta_up_i),
    .delta_down_i(delta_down_i),
    .active_i    (active_i),
    .fine_i      (fine_i),
    .start_i     (start_i),
    .busy_i      (busy_i),
    .done_i      (done_i),
    .ring_en_i   (ring_en_i),
    .eop_level_i (eop_level_i),
    .trim_o      (trim_o),
    .ready_o     (ready_o)
);
