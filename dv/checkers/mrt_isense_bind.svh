// Current sense checker binding

bind mrt_isense mrt_isense_chk u_isense_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .seq_request_i (seq_request),
    .mul_valid_i   (mul_tag.valid),
    .seq_idle_i    (seq_idle),
    .isense_safe_o (isense_safe_o),
    .share_clamp_i (isense_cfg_i.share_clamp),
    .balance_o     (balance_o),
    .oc_phase_now_i(isense_out_o.oc_phase_now),
    .oc_phase_i    (isense_out_o.oc_phase),
    .total_valid_i (isense_out_o.total_valid),
    .ot_i          (isense_out_o.ot),
    .ot_clear_i    (isense_out_o.ot_clear)
);
