// Droop detector

module mrt_dpc_droop
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  dpc_glb_cfg_t                               regs_droop_glb_i,
    input  dpc_time_t                                  regs_droop_time_i,
    input  dpc_det_cfg_t  [NumDomains-1:0]             regs_droop_cfg_i,
    input  logic          [NumDomains-1:0]             regs_droop_close_i,
    input  dpc_judge_t    [NumDomains-1:0]             sense_droop_judge_i,
    input  dpc_health_t   [NumDomains-1:0]             sense_droop_health_i,
    output logic          [NumDomains-1:0][LevelW-1:0] droop_thr_level_q3_o,
    output logic          [NumDomains-1:0]             droop_regs_open_o,
    output dpc_counters_t [NumDomains-1:0]             droop_regs_counters_o,
    output dpc_log_req_t  [NumDomains-1:0]             droop_log_event_o
);

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    logic active;

    assign active = regs_droop_glb_i.enable && regs_droop_glb_i.domain_mask[d];

    mrt_dpc_droop_domain #(
        .DomainIndex(d)
    ) u_domain (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .active_i   (active),
        .time_i     (regs_droop_time_i),
        .cfg_i      (regs_droop_cfg_i[d]),
        .close_i    (regs_droop_close_i[d]),
        .judge_i    (sense_droop_judge_i[d]),
        .health_i   (sense_droop_health_i[d]),
        .level_q3_o (droop_thr_level_q3_o[d]),
        .open_o     (droop_regs_open_o[d]),
        .counters_o (droop_regs_counters_o[d]),
        .log_event_o(droop_log_event_o[d])
    );
  end

  // Global settings used elsewhere
  logic unused_inputs;

  assign unused_inputs = ^{regs_droop_glb_i.tick_div, regs_droop_glb_i.prochot_min};

endmodule
