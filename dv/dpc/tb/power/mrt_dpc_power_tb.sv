// Power meter testbench top

module mrt_dpc_power_tb
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Global and time base
    input logic                  enable_i,
    input logic [NumDomains-1:0] domain_mask_i,
    input logic [     TimeW-1:0] now_i,
    input logic                  us_tick_i,

    // Telemetry
    input logic [NumDomains-1:0]            tel_valid_i,
    input logic [NumDomains-1:0][VoltW-1:0] tel_volt_i,
    input logic [NumDomains-1:0][ CurW-1:0] tel_cur_i,

    // Meter settings
    input logic [NumDomains-1:0][OffsetW-1:0] volt_offset_i,
    input logic [NumDomains-1:0][  GainW-1:0] volt_gain_i,
    input logic [NumDomains-1:0][OffsetW-1:0] cur_offset_i,
    input logic [NumDomains-1:0][  GainW-1:0] cur_gain_i,
    input logic [NumDomains-1:0][   CurW-1:0] peak_current_i,
    input logic [NumDomains-1:0][ CycleW-1:0] telem_timeout_i,
    input logic [NumDomains-1:0][   PowW-1:0] stale_power_i,
    input logic [NumDomains-1:0][  AvgKW-1:0] cur_avg_k_i,
    input logic [   PkgPowW-1:0]              peak_power_i,
    input logic [     AvgKW-1:0]              long_avg_k_i,
    input logic [     AvgKW-1:0]              short_avg_k_i,

    // Meter results
    output logic [NumDomains-1:0][VoltW-1:0] volt_o,
    output logic [NumDomains-1:0][ CurW-1:0] current_o,
    output logic [NumDomains-1:0][ PowW-1:0] power_o,
    output logic [NumDomains-1:0]            stale_o,
    output logic [NumDomains-1:0]            cur_trip_o,
    output logic                             pkg_trip_o,

    // Copies
    output logic [   PkgPowW-1:0]           pkg_power_o,
    output logic [   EnergyW-1:0]           energy_o,
    output logic [   PkgPowW-1:0]           long_power_o,
    output logic [   PkgPowW-1:0]           short_power_o,
    output logic [NumDomains-1:0][CurW-1:0] cur_avg_o,
    output logic                            avg_done_o,

    // Log requests: lost, returned and current trip of each domain, then the package
    output logic [3*NumDomains:0]                 log_valid_o,
    output logic [3*NumDomains:0][     TimeW-1:0] log_time_o,
    output logic [3*NumDomains:0][           3:0] log_cause_o,
    output logic [3*NumDomains:0][DomainIdxW-1:0] log_domain_o,
    output logic [3*NumDomains:0]                 log_rest_o
);

  dpc_glb_cfg_t                  glb;
  dpc_time_t                     time_base;
  dpc_pwr_cfg_t [NumDomains-1:0] cfg;
  dpc_pkg_cfg_t                  pkg_cfg;
  dpc_meter_t   [NumDomains-1:0] meter;
  dpc_pkg_avg_t                  pkg_avg;
  dpc_log_req_t [NumDomains-1:0] log_lost;
  dpc_log_req_t [NumDomains-1:0] log_returned;
  dpc_log_req_t [NumDomains-1:0] log_cur_trip;
  dpc_log_req_t                  log_pkg_trip;
  dpc_log_req_t [3*NumDomains:0] log_all;

  // Pack the settings
  always_comb begin
    glb                             = '0;
    glb.enable                      = enable_i;
    glb.domain_mask[NumDomains-1:0] = domain_mask_i;
    glb.tick_div                    = 16'd399;
    time_base.now                   = now_i;
    time_base.us_tick               = us_tick_i;
    pkg_cfg.peak_power              = peak_power_i;
    pkg_cfg.long_avg_k              = long_avg_k_i;
    pkg_cfg.short_avg_k             = short_avg_k_i;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      cfg[d].volt_offset   = volt_offset_i[d];
      cfg[d].volt_gain     = volt_gain_i[d];
      cfg[d].cur_offset    = cur_offset_i[d];
      cfg[d].cur_gain      = cur_gain_i[d];
      cfg[d].peak_current  = peak_current_i[d];
      cfg[d].telem_timeout = telem_timeout_i[d];
      cfg[d].stale_power   = stale_power_i[d];
      cfg[d].cur_avg_k     = cur_avg_k_i[d];
    end
  end

  mrt_dpc_power #(
      .NumDomains(NumDomains)
  ) u_power (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .tel_valid_i             (tel_valid_i),
      .tel_volt_i              (tel_volt_i),
      .tel_cur_i               (tel_cur_i),
      .regs_pwr_glb_i          (glb),
      .regs_pwr_time_i         (time_base),
      .regs_pwr_cfg_i          (cfg),
      .regs_pwr_pkg_cfg_i      (pkg_cfg),
      .pwr_all_meter_o         (meter),
      .pwr_all_pkg_trip_o      (pkg_trip_o),
      .pwr_regs_pkg_power_o    (pkg_power_o),
      .pwr_regs_energy_o       (energy_o),
      .pwr_all_pkg_avg_o       (pkg_avg),
      .pwr_all_cur_avg_o       (cur_avg_o),
      .pwr_lim_avg_done_o      (avg_done_o),
      .pwr_log_telem_lost_o    (log_lost),
      .pwr_log_telem_returned_o(log_returned),
      .pwr_log_cur_trip_o      (log_cur_trip),
      .pwr_log_pkg_trip_o      (log_pkg_trip)
  );

  // Unpack the results
  assign long_power_o  = pkg_avg.long_power;
  assign short_power_o = pkg_avg.short_power;

  for (genvar d = 0; d < NumDomains; d++) begin : g_meter
    assign volt_o[d]      = meter[d].volt;
    assign current_o[d]   = meter[d].current;
    assign power_o[d]     = meter[d].power;
    assign stale_o[d]     = meter[d].stale;
    assign cur_trip_o[d]  = meter[d].cur_trip;
    assign log_all[3*d]   = log_lost[d];
    assign log_all[3*d+1] = log_returned[d];
    assign log_all[3*d+2] = log_cur_trip[d];
  end
  assign log_all[3*NumDomains] = log_pkg_trip;

  for (genvar r = 0; r <= 3 * NumDomains; r++) begin : g_log
    assign log_valid_o[r] = log_all[r].valid;
    assign log_time_o[r] = log_all[r].entry.time_stamp;
    assign log_cause_o[r] = log_all[r].entry.cause;
    assign log_domain_o[r] = log_all[r].entry.domain;
    assign log_rest_o[r]   = |{log_all[r].entry.duration, log_all[r].entry.level,
                               log_all[r].entry.deficit};
  end

endmodule
