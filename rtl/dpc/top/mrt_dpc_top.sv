// Murter-DPC top level

module mrt_dpc_top
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [ApbAddrW-1:0] apb_paddr_i,
    input  logic [ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbStrbW-1:0] apb_pstrb_i,
    input  logic [         2:0] apb_pprot_i,
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic                apb_pready_o,
    output logic                apb_pslverr_o,

    // Fast die-voltage sense
    input logic [NumDomains-1:0]            sns_valid_i,
    input logic [NumDomains-1:0][VoltW-1:0] sns_volt_i,

    // Regulator reference
    input logic [NumDomains-1:0][VoltW-1:0] vr_ref_i,

    // Regulator telemetry
    input logic [NumDomains-1:0]            tel_valid_i,
    input logic [NumDomains-1:0][VoltW-1:0] tel_volt_i,
    input logic [NumDomains-1:0][ CurW-1:0] tel_cur_i,

    // Clock stretcher and regulator boost
    output logic [NumDomains-1:0][LevelW-1:0] thr_level_o,
    output logic [NumDomains-1:0]             vr_boost_o,

    // Performance cap
    output logic [NumDomains-1:0][CapW-1:0] cap_value_o,
    output logic [NumDomains-1:0]           cap_update_o,

    // Global
    output logic prochot_no,
    output logic irq_o
);

  localparam int unsigned NumSources = NumDomains * SrcPerDomain + 1;

  // Core reset
  logic rst_core_n;

  mrt_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_core_n)
  );

  // Settings and time base
  dpc_glb_cfg_t                                  regs_all_glb;
  dpc_time_t                                     regs_all_time;
  dpc_det_cfg_t     [NumDomains-1:0]             regs_det_cfg;
  dpc_thr_cfg_t     [NumDomains-1:0]             regs_thr_cfg;
  logic             [NumDomains-1:0][LevelW-1:0] regs_thr_force;
  dpc_pwr_cfg_t     [NumDomains-1:0]             regs_pwr_cfg;
  dpc_pkg_cfg_t                                  regs_pwr_pkg_cfg;
  dpc_lim_pkg_cfg_t                              regs_lim_pkg_cfg;
  dpc_lim_dom_cfg_t [NumDomains-1:0]             regs_lim_dom_cfg;
  logic             [NumDomains-1:0]             regs_droop_close;
  logic                                          regs_log_pop;

  // Fast path
  dpc_judge_t       [NumDomains-1:0]             sense_droop_judge_q2;
  dpc_health_t      [NumDomains-1:0]             sense_all_health_q;
  dpc_log_req_t     [NumDomains-1:0]             sense_log_lost;
  dpc_log_req_t     [NumDomains-1:0]             sense_log_stuck;
  logic             [NumDomains-1:0][LevelW-1:0] droop_thr_level_q3;
  logic             [NumDomains-1:0]             droop_regs_open;
  dpc_counters_t    [NumDomains-1:0]             droop_regs_counters;
  dpc_log_req_t     [NumDomains-1:0]             droop_log_event;

  // Slow path
  dpc_meter_t       [NumDomains-1:0]             pwr_all_meter;
  logic                                          pwr_all_pkg_trip;
  logic             [   PkgPowW-1:0]             pwr_regs_pkg_power;
  logic             [   EnergyW-1:0]             pwr_regs_energy;
  dpc_pkg_avg_t                                  pwr_all_pkg_avg;
  logic             [NumDomains-1:0][  CurW-1:0] pwr_all_cur_avg;
  logic                                          pwr_lim_avg_done;
  dpc_log_req_t     [NumDomains-1:0]             pwr_log_telem_lost;
  dpc_log_req_t     [NumDomains-1:0]             pwr_log_telem_returned;
  dpc_log_req_t     [NumDomains-1:0]             pwr_log_cur_trip;
  dpc_log_req_t                                  pwr_log_pkg_trip;
  logic             [NumDomains-1:0][  CapW-1:0] lim_all_cap;
  logic             [NumDomains-1:0]             lim_thr_floor;
  logic                                          lim_regs_apply;
  dpc_log_req_t     [NumDomains-1:0]             lim_log_floor;

  // Outputs and log
  logic             [NumDomains-1:0][LevelW-1:0] thr_regs_level;
  logic                                          thr_regs_prochot;
  dpc_log_req_t     [NumSources-1:0]             all_log_req;
  dpc_log_entry_t                                log_regs_head;
  logic             [ LogLevelW-1:0]             log_regs_count;
  logic             [     DropW-1:0]             log_regs_drops;
  logic                                          log_regs_pushed;
  logic                                          log_regs_dropped;

  // Registers
  mrt_dpc_regs #(
      .NumDomains(NumDomains)
  ) u_regs (
      .clk_i                (clk_i),
      .rst_ni               (rst_core_n),
      .apb_psel_i           (apb_psel_i),
      .apb_penable_i        (apb_penable_i),
      .apb_pwrite_i         (apb_pwrite_i),
      .apb_paddr_i          (apb_paddr_i),
      .apb_pwdata_i         (apb_pwdata_i),
      .apb_pstrb_i          (apb_pstrb_i),
      .apb_prdata_o         (apb_prdata_o),
      .apb_pready_o         (apb_pready_o),
      .apb_pslverr_o        (apb_pslverr_o),
      .droop_regs_open_i    (droop_regs_open),
      .droop_regs_level_i   (droop_thr_level_q3),
      .droop_regs_counters_i(droop_regs_counters),
      .sense_regs_health_i  (sense_all_health_q),
      .sense_regs_judge_i   (sense_droop_judge_q2),
      .pwr_regs_meter_i     (pwr_all_meter),
      .pwr_regs_pkg_power_i (pwr_regs_pkg_power),
      .pwr_regs_pkg_trip_i  (pwr_all_pkg_trip),
      .pwr_regs_energy_i    (pwr_regs_energy),
      .pwr_regs_pkg_avg_i   (pwr_all_pkg_avg),
      .pwr_regs_cur_avg_i   (pwr_all_cur_avg),
      .lim_regs_cap_i       (lim_all_cap),
      .lim_regs_floor_i     (lim_thr_floor),
      .lim_regs_apply_i     (lim_regs_apply),
      .thr_regs_level_i     (thr_regs_level),
      .thr_regs_prochot_i   (thr_regs_prochot),
      .log_regs_head_i      (log_regs_head),
      .log_regs_count_i     (log_regs_count),
      .log_regs_drops_i     (log_regs_drops),
      .log_regs_pushed_i    (log_regs_pushed),
      .log_regs_dropped_i   (log_regs_dropped),
      .regs_all_glb_o       (regs_all_glb),
      .regs_all_time_o      (regs_all_time),
      .regs_det_cfg_o       (regs_det_cfg),
      .regs_thr_cfg_o       (regs_thr_cfg),
      .regs_thr_force_o     (regs_thr_force),
      .regs_pwr_cfg_o       (regs_pwr_cfg),
      .regs_pwr_pkg_cfg_o   (regs_pwr_pkg_cfg),
      .regs_lim_pkg_cfg_o   (regs_lim_pkg_cfg),
      .regs_lim_dom_cfg_o   (regs_lim_dom_cfg),
      .regs_droop_close_o   (regs_droop_close),
      .regs_log_pop_o       (regs_log_pop),
      .irq_o                (irq_o)
  );

  // Sense
  mrt_dpc_sense #(
      .NumDomains(NumDomains)
  ) u_sense (
      .clk_i                 (clk_i),
      .rst_ni                (rst_core_n),
      .sns_valid_i           (sns_valid_i),
      .sns_volt_i            (sns_volt_i),
      .vr_ref_i              (vr_ref_i),
      .regs_sense_glb_i      (regs_all_glb),
      .regs_sense_time_i     (regs_all_time),
      .regs_sense_cfg_i      (regs_det_cfg),
      .pwr_sense_meter_i     (pwr_all_meter),
      .sense_droop_judge_q2_o(sense_droop_judge_q2),
      .sense_all_health_q_o  (sense_all_health_q),
      .sense_log_lost_o      (sense_log_lost),
      .sense_log_stuck_o     (sense_log_stuck)
  );

  // Droop detector
  mrt_dpc_droop #(
      .NumDomains(NumDomains)
  ) u_droop (
      .clk_i                (clk_i),
      .rst_ni               (rst_core_n),
      .regs_droop_glb_i     (regs_all_glb),
      .regs_droop_time_i    (regs_all_time),
      .regs_droop_cfg_i     (regs_det_cfg),
      .regs_droop_close_i   (regs_droop_close),
      .sense_droop_judge_i  (sense_droop_judge_q2),
      .sense_droop_health_i (sense_all_health_q),
      .droop_thr_level_q3_o (droop_thr_level_q3),
      .droop_regs_open_o    (droop_regs_open),
      .droop_regs_counters_o(droop_regs_counters),
      .droop_log_event_o    (droop_log_event)
  );

  // Power meter
  mrt_dpc_power #(
      .NumDomains(NumDomains)
  ) u_power (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_core_n),
      .tel_valid_i             (tel_valid_i),
      .tel_volt_i              (tel_volt_i),
      .tel_cur_i               (tel_cur_i),
      .regs_pwr_glb_i          (regs_all_glb),
      .regs_pwr_time_i         (regs_all_time),
      .regs_pwr_cfg_i          (regs_pwr_cfg),
      .regs_pwr_pkg_cfg_i      (regs_pwr_pkg_cfg),
      .pwr_all_meter_o         (pwr_all_meter),
      .pwr_all_pkg_trip_o      (pwr_all_pkg_trip),
      .pwr_regs_pkg_power_o    (pwr_regs_pkg_power),
      .pwr_regs_energy_o       (pwr_regs_energy),
      .pwr_all_pkg_avg_o       (pwr_all_pkg_avg),
      .pwr_all_cur_avg_o       (pwr_all_cur_avg),
      .pwr_lim_avg_done_o      (pwr_lim_avg_done),
      .pwr_log_telem_lost_o    (pwr_log_telem_lost),
      .pwr_log_telem_returned_o(pwr_log_telem_returned),
      .pwr_log_cur_trip_o      (pwr_log_cur_trip),
      .pwr_log_pkg_trip_o      (pwr_log_pkg_trip)
  );

  // Limiter
  mrt_dpc_limit #(
      .NumDomains(NumDomains)
  ) u_limit (
      .clk_i             (clk_i),
      .rst_ni            (rst_core_n),
      .regs_lim_glb_i    (regs_all_glb),
      .regs_lim_time_i   (regs_all_time),
      .regs_lim_pkg_cfg_i(regs_lim_pkg_cfg),
      .regs_lim_dom_cfg_i(regs_lim_dom_cfg),
      .pwr_lim_meter_i   (pwr_all_meter),
      .pwr_lim_pkg_avg_i (pwr_all_pkg_avg),
      .pwr_lim_cur_avg_i (pwr_all_cur_avg),
      .pwr_lim_avg_done_i(pwr_lim_avg_done),
      .lim_regs_apply_o  (lim_regs_apply),
      .cap_value_o       (cap_value_o),
      .cap_update_o      (cap_update_o),
      .lim_all_cap_o     (lim_all_cap),
      .lim_thr_floor_o   (lim_thr_floor),
      .lim_log_floor_o   (lim_log_floor)
  );

  // Throttle arbiter
  mrt_dpc_throttle #(
      .NumDomains(NumDomains)
  ) u_throttle (
      .clk_i             (clk_i),
      .rst_ni            (rst_core_n),
      .regs_thr_glb_i    (regs_all_glb),
      .regs_thr_cfg_i    (regs_thr_cfg),
      .regs_thr_force_i  (regs_thr_force),
      .droop_thr_level_i (droop_thr_level_q3),
      .sense_thr_health_i(sense_all_health_q),
      .pwr_thr_meter_i   (pwr_all_meter),
      .pwr_thr_pkg_trip_i(pwr_all_pkg_trip),
      .lim_thr_floor_i   (lim_thr_floor),
      .thr_level_o       (thr_level_o),
      .vr_boost_o        (vr_boost_o),
      .prochot_no        (prochot_no),
      .thr_regs_level_o  (thr_regs_level),
      .thr_regs_prochot_o(thr_regs_prochot)
  );

  // Gather log requests, domain by domain, package last
  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_log_req
    assign all_log_req[domain*SrcPerDomain+SrcDroop]         = droop_log_event[domain];
    assign all_log_req[domain*SrcPerDomain+SrcSenseLost]     = sense_log_lost[domain];
    assign all_log_req[domain*SrcPerDomain+SrcSenseStuck]    = sense_log_stuck[domain];
    assign all_log_req[domain*SrcPerDomain+SrcTelemLost]     = pwr_log_telem_lost[domain];
    assign all_log_req[domain*SrcPerDomain+SrcTelemReturned] = pwr_log_telem_returned[domain];
    assign all_log_req[domain*SrcPerDomain+SrcDomCurrent]    = pwr_log_cur_trip[domain];
    assign all_log_req[domain*SrcPerDomain+SrcCapFloor]      = lim_log_floor[domain];
  end
  assign all_log_req[NumSources-1] = pwr_log_pkg_trip;

  // Event log
  mrt_dpc_log #(
      .NumSources(NumSources)
  ) u_log (
      .clk_i             (clk_i),
      .rst_ni            (rst_core_n),
      .all_log_req_i     (all_log_req),
      .regs_log_pop_i    (regs_log_pop),
      .log_regs_head_o   (log_regs_head),
      .log_regs_count_o  (log_regs_count),
      .log_regs_drops_o  (log_regs_drops),
      .log_regs_pushed_o (log_regs_pushed),
      .log_regs_dropped_o(log_regs_dropped)
  );

  // PPROT carries nothing for this block
  logic unused_pprot;
  assign unused_pprot = ^apb_pprot_i;

endmodule
