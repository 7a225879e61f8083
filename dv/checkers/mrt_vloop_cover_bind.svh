// Voltage loop cover binding

bind mrt_vloop mrt_vloop_cover u_vloop_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .boost_i(vloop_seq_o.boost)
);
