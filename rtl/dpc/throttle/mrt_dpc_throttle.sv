// Throttle arbiter

module mrt_dpc_throttle
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  dpc_glb_cfg_t                              regs_thr_glb_i,
    input  dpc_thr_cfg_t [NumDomains-1:0]             regs_thr_cfg_i,
    input  logic         [NumDomains-1:0][LevelW-1:0] regs_thr_force_i,
    input  logic         [NumDomains-1:0][LevelW-1:0] droop_thr_level_i,
    input  dpc_health_t  [NumDomains-1:0]             sense_thr_health_i,
    input  dpc_meter_t   [NumDomains-1:0]             pwr_thr_meter_i,
    input  logic                                      pwr_thr_pkg_trip_i,
    input  logic         [NumDomains-1:0]             lim_thr_floor_i,
    output logic         [NumDomains-1:0][LevelW-1:0] thr_level_o,
    output logic         [NumDomains-1:0]             vr_boost_o,
    output logic                                      prochot_no,
    output logic         [NumDomains-1:0][LevelW-1:0] thr_regs_level_o,
    output logic                                      thr_regs_prochot_o
);

  // Domain requests and levels
  logic [NumDomains-1:0] prochot_req;

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    logic active;

    assign active = regs_thr_glb_i.enable && regs_thr_glb_i.domain_mask[d];

    mrt_dpc_throttle_domain u_domain (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .active_i     (active),
        .cfg_i        (regs_thr_cfg_i[d]),
        .force_i      (regs_thr_force_i[d]),
        .droop_level_i(droop_thr_level_i[d]),
        .health_i     (sense_thr_health_i[d]),
        .stale_i      (pwr_thr_meter_i[d].stale),
        .cur_trip_i   (pwr_thr_meter_i[d].cur_trip),
        .pkg_trip_i   (pwr_thr_pkg_trip_i),
        .floor_i      (lim_thr_floor_i[d]),
        .level_q_o    (thr_level_o[d]),
        .boost_q_o    (vr_boost_o[d]),
        .prochot_req_o(prochot_req[d])
    );
  end

  // Stretch PROCHOT to its minimum time
  // The output flop is kept active low so that it leaves reset deasserted.
  logic              prochot_nq;
  logic [CycleW-1:0] prochot_left_q;
  logic              prochot_any;

  assign prochot_any = |prochot_req;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prochot_nq     <= 1'b1;
      prochot_left_q <= '0;
    end else if (!regs_thr_glb_i.enable) begin
      prochot_nq     <= 1'b1;
      prochot_left_q <= '0;
    end else if (prochot_any) begin
      prochot_nq     <= 1'b0;
      prochot_left_q <= regs_thr_glb_i.prochot_min;
    end else begin
      prochot_nq <= prochot_nq || (prochot_left_q <= CycleW'(1));
      if (prochot_left_q != '0) begin
        prochot_left_q <= prochot_left_q - 1'b1;
      end
    end
  end

  assign prochot_no         = prochot_nq;
  assign thr_regs_prochot_o = !prochot_nq;
  assign thr_regs_level_o   = thr_level_o;

  // Meter fields used elsewhere
  logic unused_inputs;

  always_comb begin
    unused_inputs = ^regs_thr_glb_i.tick_div;
    for (int d = 0; d < NumDomains; d++) begin
      unused_inputs ^= (^pwr_thr_meter_i[d].volt) ^ (^pwr_thr_meter_i[d].current) ^
          (^pwr_thr_meter_i[d].power);
    end
  end

endmodule
