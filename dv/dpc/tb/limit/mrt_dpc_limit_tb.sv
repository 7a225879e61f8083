// Limiter testbench top

module mrt_dpc_limit_tb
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

    // Package limiter group
    input logic [    PkgPowW-1:0] long_limit_i,
    input logic [      CoefW-1:0] long_kp_i,
    input logic [      CoefW-1:0] long_ki_i,
    input logic [     ShiftW-1:0] long_shift_i,
    input logic [    PkgPowW-1:0] short_limit_i,
    input logic [      CoefW-1:0] short_kp_i,
    input logic [      CoefW-1:0] short_ki_i,
    input logic [     ShiftW-1:0] short_shift_i,
    input logic [ CtlPeriodW-1:0] ctl_period_m1_i,
    input logic [       CapW-1:0] raise_step_i,
    input logic [FloorTicksW-1:0] floor_ticks_i,

    // Domain limiter groups
    input logic [NumDomains-1:0][  CurW-1:0] cur_limit_i,
    input logic [NumDomains-1:0][ CoefW-1:0] cur_kp_i,
    input logic [NumDomains-1:0][ CoefW-1:0] cur_ki_i,
    input logic [NumDomains-1:0][ShiftW-1:0] cur_shift_i,
    input logic [NumDomains-1:0][  CapW-1:0] sw_max_i,
    input logic [NumDomains-1:0][  CapW-1:0] failsafe_cap_i,
    input logic [NumDomains-1:0][  CapW-1:0] cap_floor_i,

    // Meter
    input logic [NumDomains-1:0]           stale_i,
    input logic [   PkgPowW-1:0]           long_power_i,
    input logic [   PkgPowW-1:0]           short_power_i,
    input logic [NumDomains-1:0][CurW-1:0] cur_avg_i,
    input logic                            avg_done_i,

    // Results
    output logic                                  apply_o,
    output logic [NumDomains-1:0][      CapW-1:0] cap_o,
    output logic [NumDomains-1:0]                 update_o,
    output logic [NumDomains-1:0][      CapW-1:0] all_cap_o,
    output logic [NumDomains-1:0]                 floor_o,
    output logic [NumDomains-1:0]                 log_valid_o,
    output logic [NumDomains-1:0][     TimeW-1:0] log_time_o,
    output logic [NumDomains-1:0][           3:0] log_cause_o,
    output logic [NumDomains-1:0][DomainIdxW-1:0] log_domain_o,
    output logic [NumDomains-1:0]                 log_rest_o
);

  dpc_glb_cfg_t                      glb;
  dpc_time_t                         time_base;
  dpc_lim_pkg_cfg_t                  pkg_cfg;
  dpc_lim_dom_cfg_t [NumDomains-1:0] dom_cfg;
  dpc_meter_t       [NumDomains-1:0] meter;
  dpc_pkg_avg_t                      pkg_avg;
  dpc_log_req_t     [NumDomains-1:0] log_floor;

  // Pack the settings
  always_comb begin
    glb                             = '0;
    glb.enable                      = enable_i;
    glb.domain_mask[NumDomains-1:0] = domain_mask_i;
    glb.tick_div                    = 16'd399;
    time_base.now                   = now_i;
    time_base.us_tick               = 1'b0;

    pkg_cfg.long_limit              = long_limit_i;
    pkg_cfg.long_gains.kp           = long_kp_i;
    pkg_cfg.long_gains.ki           = long_ki_i;
    pkg_cfg.long_gains.err_shift    = long_shift_i;
    pkg_cfg.short_limit             = short_limit_i;
    pkg_cfg.short_gains.kp          = short_kp_i;
    pkg_cfg.short_gains.ki          = short_ki_i;
    pkg_cfg.short_gains.err_shift   = short_shift_i;
    pkg_cfg.ctl_period_m1           = ctl_period_m1_i;
    pkg_cfg.raise_step              = raise_step_i;
    pkg_cfg.floor_ticks             = floor_ticks_i;

    pkg_avg.long_power              = long_power_i;
    pkg_avg.short_power             = short_power_i;

    for (int unsigned d = 0; d < NumDomains; d++) begin
      dom_cfg[d].cur_limit           = cur_limit_i[d];
      dom_cfg[d].cur_gains.kp        = cur_kp_i[d];
      dom_cfg[d].cur_gains.ki        = cur_ki_i[d];
      dom_cfg[d].cur_gains.err_shift = cur_shift_i[d];
      dom_cfg[d].sw_max              = sw_max_i[d];
      dom_cfg[d].failsafe_cap        = failsafe_cap_i[d];
      dom_cfg[d].cap_floor           = cap_floor_i[d];
      meter[d]                       = '0;
      meter[d].stale                 = stale_i[d];
    end
  end

  mrt_dpc_limit #(
      .NumDomains(NumDomains)
  ) u_limit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .regs_lim_glb_i    (glb),
      .regs_lim_time_i   (time_base),
      .regs_lim_pkg_cfg_i(pkg_cfg),
      .regs_lim_dom_cfg_i(dom_cfg),
      .pwr_lim_meter_i   (meter),
      .pwr_lim_pkg_avg_i (pkg_avg),
      .pwr_lim_cur_avg_i (cur_avg_i),
      .pwr_lim_avg_done_i(avg_done_i),
      .lim_regs_apply_o  (apply_o),
      .cap_value_o       (cap_o),
      .cap_update_o      (update_o),
      .lim_all_cap_o     (all_cap_o),
      .lim_thr_floor_o   (floor_o),
      .lim_log_floor_o   (log_floor)
  );

  // Unpack the log requests
  for (genvar d = 0; d < NumDomains; d++) begin : g_log
    assign log_valid_o[d] = log_floor[d].valid;
    assign log_time_o[d] = log_floor[d].entry.time_stamp;
    assign log_cause_o[d] = log_floor[d].entry.cause;
    assign log_domain_o[d] = log_floor[d].entry.domain;
    assign log_rest_o[d]   = |{log_floor[d].entry.duration, log_floor[d].entry.level,
                               log_floor[d].entry.deficit};
  end

endmodule
