// Sense unit

module mrt_dpc_sense
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic         [NumDomains-1:0]            sns_valid_i,
    input  logic         [NumDomains-1:0][VoltW-1:0] sns_volt_i,
    input  logic         [NumDomains-1:0][VoltW-1:0] vr_ref_i,
    input  dpc_glb_cfg_t                             regs_sense_glb_i,
    input  dpc_time_t                                regs_sense_time_i,
    input  dpc_det_cfg_t [NumDomains-1:0]            regs_sense_cfg_i,
    input  dpc_meter_t   [NumDomains-1:0]            pwr_sense_meter_i,
    output dpc_judge_t   [NumDomains-1:0]            sense_droop_judge_q2_o,
    output dpc_health_t  [NumDomains-1:0]            sense_all_health_q_o,
    output dpc_log_req_t [NumDomains-1:0]            sense_log_lost_o,
    output dpc_log_req_t [NumDomains-1:0]            sense_log_stuck_o
);

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    logic active;

    assign active = regs_sense_glb_i.enable && regs_sense_glb_i.domain_mask[d];

    mrt_dpc_sense_domain #(
        .DomainIndex(d)
    ) u_domain (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .active_i       (active),
        .now_i          (regs_sense_time_i.now),
        .cfg_i          (regs_sense_cfg_i[d]),
        .meter_current_i(pwr_sense_meter_i[d].current),
        .meter_stale_i  (pwr_sense_meter_i[d].stale),
        .sns_valid_i    (sns_valid_i[d]),
        .sns_volt_i     (sns_volt_i[d]),
        .vr_ref_i       (vr_ref_i[d]),
        .judge_q2_o     (sense_droop_judge_q2_o[d]),
        .health_q_o     (sense_all_health_q_o[d]),
        .log_lost_o     (sense_log_lost_o[d]),
        .log_stuck_o    (sense_log_stuck_o[d])
    );
  end

  // Settings and meter fields used elsewhere
  logic unused_inputs;

  always_comb begin
    unused_inputs = regs_sense_time_i.us_tick ^ (^regs_sense_glb_i.tick_div) ^
        (^regs_sense_glb_i.prochot_min);
    for (int d = 0; d < NumDomains; d++) begin
      unused_inputs ^= (^pwr_sense_meter_i[d].volt) ^ (^pwr_sense_meter_i[d].power) ^
          pwr_sense_meter_i[d].cur_trip;
    end
  end

endmodule
