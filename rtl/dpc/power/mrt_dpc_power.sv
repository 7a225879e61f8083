// Power meter

module mrt_dpc_power
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Telemetry
    input logic [NumDomains-1:0]            tel_valid_i,
    input logic [NumDomains-1:0][VoltW-1:0] tel_volt_i,
    input logic [NumDomains-1:0][ CurW-1:0] tel_cur_i,

    // Settings and time base
    input dpc_glb_cfg_t                  regs_pwr_glb_i,
    input dpc_time_t                     regs_pwr_time_i,
    input dpc_pwr_cfg_t [NumDomains-1:0] regs_pwr_cfg_i,
    input dpc_pkg_cfg_t                  regs_pwr_pkg_cfg_i,

    // Results
    output dpc_meter_t   [NumDomains-1:0]           pwr_all_meter_o,
    output logic                                    pwr_all_pkg_trip_o,
    output logic         [   PkgPowW-1:0]           pwr_regs_pkg_power_o,
    output logic         [   EnergyW-1:0]           pwr_regs_energy_o,
    output dpc_pkg_avg_t                            pwr_all_pkg_avg_o,
    output logic         [NumDomains-1:0][CurW-1:0] pwr_all_cur_avg_o,
    output logic                                    pwr_lim_avg_done_o,

    // Log requests
    output dpc_log_req_t [NumDomains-1:0] pwr_log_telem_lost_o,
    output dpc_log_req_t [NumDomains-1:0] pwr_log_telem_returned_o,
    output dpc_log_req_t [NumDomains-1:0] pwr_log_cur_trip_o,
    output dpc_log_req_t                  pwr_log_pkg_trip_o
);

  // Clear with the enable and the mask
  logic                  clear;
  logic [NumDomains-1:0] clear_domain;

  assign clear = !regs_pwr_glb_i.enable;
  assign clear_domain = ~regs_pwr_glb_i.domain_mask[NumDomains-1:0];

  // Meter each domain
  dpc_meter_t [NumDomains-1:0] meter;

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    mrt_dpc_power_domain #(
        .Domain(DomainIdxW'(d))
    ) u_domain (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .clear_i       (clear || clear_domain[d]),
        .tel_valid_i   (tel_valid_i[d]),
        .tel_volt_i    (tel_volt_i[d]),
        .tel_cur_i     (tel_cur_i[d]),
        .cfg_i         (regs_pwr_cfg_i[d]),
        .now_i         (regs_pwr_time_i.now),
        .meter_o       (meter[d]),
        .log_lost_o    (pwr_log_telem_lost_o[d]),
        .log_returned_o(pwr_log_telem_returned_o[d]),
        .log_cur_trip_o(pwr_log_cur_trip_o[d])
    );
  end

  // Sum the package, a stale domain at its programmed power
  logic [PkgPowW-1:0] pkg_power_d;
  logic [PkgPowW-1:0] pkg_power_q;

  always_comb begin
    pkg_power_d = '0;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (!clear_domain[d]) begin
        pkg_power_d += meter[d].stale ? PkgPowW'(regs_pwr_cfg_i[d].stale_power) :
            PkgPowW'(meter[d].power);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkg_power_q <= '0;
    end else if (clear) begin
      pkg_power_q <= '0;
    end else begin
      pkg_power_q <= pkg_power_d;
    end
  end

  // Compare with the peak power
  logic pkg_trip_d;
  logic pkg_trip_q;
  logic pkg_rise_q;

  assign pkg_trip_d = pkg_power_q > regs_pwr_pkg_cfg_i.peak_power;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkg_trip_q <= 1'b0;
      pkg_rise_q <= 1'b0;
    end else if (clear) begin
      pkg_trip_q <= 1'b0;
      pkg_rise_q <= 1'b0;
    end else begin
      pkg_trip_q <= pkg_trip_d;
      pkg_rise_q <= pkg_trip_d && !pkg_trip_q;
    end
  end

  always_comb begin
    pwr_log_pkg_trip_o                  = '0;
    pwr_log_pkg_trip_o.valid            = pkg_rise_q;
    pwr_log_pkg_trip_o.entry.time_stamp = regs_pwr_time_i.now;
    pwr_log_pkg_trip_o.entry.cause      = CAUSE_PKG_POWER;
  end

  // Update energy and averages
  logic [NumDomains-1:0][ CurW-1:0] current;
  logic [NumDomains-1:0]            stale;
  logic [NumDomains-1:0][AvgKW-1:0] cur_k;

  for (genvar d = 0; d < NumDomains; d++) begin : g_avg_input
    assign current[d] = meter[d].current;
    assign stale[d]   = meter[d].stale;
    assign cur_k[d]   = regs_pwr_cfg_i[d].cur_avg_k;
  end

  mrt_dpc_power_avg #(
      .NumDomains(NumDomains)
  ) u_avg (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear),
      .clear_domain_i  (clear_domain),
      .tick_i          (regs_pwr_time_i.us_tick),
      .pkg_power_i     (pkg_power_q),
      .current_i       (current),
      .stale_i         (stale),
      .long_k_i        (regs_pwr_pkg_cfg_i.long_avg_k),
      .short_k_i       (regs_pwr_pkg_cfg_i.short_avg_k),
      .cur_k_i         (cur_k),
      .pkg_power_copy_o(pwr_regs_pkg_power_o),
      .energy_copy_o   (pwr_regs_energy_o),
      .pkg_avg_copy_o  (pwr_all_pkg_avg_o),
      .cur_avg_copy_o  (pwr_all_cur_avg_o),
      .done_o          (pwr_lim_avg_done_o)
  );

  // Drive the outputs
  assign pwr_all_meter_o    = meter;
  assign pwr_all_pkg_trip_o = pkg_trip_q;

  // Sink the settings that the meter does not use
  logic unused_glb;

  if (NumDomains < MaxDomains) begin : g_unused_mask
    assign unused_glb = ^{
      regs_pwr_glb_i.tick_div,
      regs_pwr_glb_i.prochot_min,
      regs_pwr_glb_i.domain_mask[MaxDomains-1:NumDomains]
    };
  end else begin : g_unused
    assign unused_glb = ^{regs_pwr_glb_i.tick_div, regs_pwr_glb_i.prochot_min};
  end

endmodule
