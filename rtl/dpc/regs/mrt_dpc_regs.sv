// Droop and power controller registers

module mrt_dpc_regs
  import mrt_dpc_pkg::*;
  import mrt_dpc_regs_pkg::*;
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
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic                apb_pready_o,
    output logic                apb_pslverr_o,

    // Status from the units
    input logic           [NumDomains-1:0]             droop_regs_open_i,
    input logic           [NumDomains-1:0][LevelW-1:0] droop_regs_level_i,
    input dpc_counters_t  [NumDomains-1:0]             droop_regs_counters_i,
    input dpc_health_t    [NumDomains-1:0]             sense_regs_health_i,
    input dpc_judge_t     [NumDomains-1:0]             sense_regs_judge_i,
    input dpc_meter_t     [NumDomains-1:0]             pwr_regs_meter_i,
    input logic           [   PkgPowW-1:0]             pwr_regs_pkg_power_i,
    input logic                                        pwr_regs_pkg_trip_i,
    input logic           [   EnergyW-1:0]             pwr_regs_energy_i,
    input dpc_pkg_avg_t                                pwr_regs_pkg_avg_i,
    input logic           [NumDomains-1:0][  CurW-1:0] pwr_regs_cur_avg_i,
    input logic           [NumDomains-1:0][  CapW-1:0] lim_regs_cap_i,
    input logic           [NumDomains-1:0]             lim_regs_floor_i,
    input logic                                        lim_regs_apply_i,
    input logic           [NumDomains-1:0][LevelW-1:0] thr_regs_level_i,
    input logic                                        thr_regs_prochot_i,
    input dpc_log_entry_t                              log_regs_head_i,
    input logic           [ LogLevelW-1:0]             log_regs_count_i,
    input logic           [     DropW-1:0]             log_regs_drops_i,
    input logic                                        log_regs_pushed_i,
    input logic                                        log_regs_dropped_i,

    // Settings and time base
    output dpc_glb_cfg_t                                  regs_all_glb_o,
    output dpc_time_t                                     regs_all_time_o,
    output dpc_det_cfg_t     [NumDomains-1:0]             regs_det_cfg_o,
    output dpc_thr_cfg_t     [NumDomains-1:0]             regs_thr_cfg_o,
    output logic             [NumDomains-1:0][LevelW-1:0] regs_thr_force_o,
    output dpc_pwr_cfg_t     [NumDomains-1:0]             regs_pwr_cfg_o,
    output dpc_pkg_cfg_t                                  regs_pwr_pkg_cfg_o,
    output dpc_lim_pkg_cfg_t                              regs_lim_pkg_cfg_o,
    output dpc_lim_dom_cfg_t [NumDomains-1:0]             regs_lim_dom_cfg_o,

    // Commands and interrupt
    output logic [NumDomains-1:0] regs_droop_close_o,
    output logic                  regs_log_pop_o,
    output logic                  irq_o
);

  // Domain bits of the build
  localparam logic [MaxDomains-1:0] DomainsPresent = MaxDomains'((1 << NumDomains) - 1);
  localparam dpc_glb_cfg_t GlbBuildReset = '{
      enable: GlbReset.enable,
      domain_mask: GlbReset.domain_mask & DomainsPresent,
      tick_div: GlbReset.tick_div,
      prochot_min: GlbReset.prochot_min
  };

  // APB front end
  reg_sel_t                                      apb_regs_sel;
  logic                                          apb_regs_read;
  logic                                          apb_regs_write;
  logic             [      RegW-1:0]             apb_regs_wdata;
  logic             [      RegW-1:0]             apb_regs_lanes;
  logic             [      RegW-1:0]             regs_apb_rdata;
  logic             [      RegW-1:0]             regs_write_fields;
  logic             [      RegW-1:0]             regs_write_bits;
  logic             [NumDomains-1:0]             regs_domain_write;

  // Stored registers
  dpc_glb_cfg_t                                  glb_q;
  dpc_pkg_cfg_t                                  pkg_q;
  dpc_lim_pkg_cfg_t                              lim_pkg_shadow_q;
  dpc_det_cfg_t     [NumDomains-1:0]             det_shadow_q;
  dpc_thr_cfg_t     [NumDomains-1:0]             thr_shadow_q;
  logic             [NumDomains-1:0][LevelW-1:0] thr_force_q;
  dpc_pwr_cfg_t     [NumDomains-1:0]             pwr_q;
  dpc_lim_dom_cfg_t [NumDomains-1:0]             lim_dom_shadow_q;
  logic             [      RegW-1:0]             energy_high_q;

  // Commands, commit and interrupt
  reg_groups_t                                   regs_commit;
  reg_groups_t                                   regs_force;
  reg_groups_t                                   commit_pending;
  logic                                          regs_log_pop_d;
  logic                                          regs_log_pop_q;
  dpc_glb_cfg_t                                  glb_d;
  reg_irq_t                                      irq_event;
  reg_irq_t                                      irq_clear;
  reg_irq_t                                      irq_status_d;
  reg_irq_t                                      irq_status_q;
  logic                                          irq_status_update;
  reg_irq_t                                      irq_enable_d;
  reg_irq_t                                      irq_enable_q;
  logic                                          irq_line_q;

  // Bus
  mrt_dpc_regs_apb #(
      .NumDomains(NumDomains)
  ) u_apb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_psel_i      (apb_psel_i),
      .apb_penable_i   (apb_penable_i),
      .apb_pwrite_i    (apb_pwrite_i),
      .apb_paddr_i     (apb_paddr_i),
      .apb_pwdata_i    (apb_pwdata_i),
      .apb_pstrb_i     (apb_pstrb_i),
      .apb_prdata_o    (apb_prdata_o),
      .apb_pready_o    (apb_pready_o),
      .apb_pslverr_o   (apb_pslverr_o),
      .regs_apb_rdata_i(regs_apb_rdata),
      .apb_regs_sel_o  (apb_regs_sel),
      .apb_regs_read_o (apb_regs_read),
      .apb_regs_write_o(apb_regs_write),
      .apb_regs_wdata_o(apb_regs_wdata),
      .apb_regs_lanes_o(apb_regs_lanes)
  );

  // Find the bits that a write may change
  assign regs_write_fields = reg_fields(
      apb_regs_sel.id
  ) & reg_domain_bits(
      apb_regs_sel.id, NumDomains
  );
  assign regs_write_bits = apb_regs_wdata & apb_regs_lanes & regs_write_fields;

  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_domain_write
    assign regs_domain_write[domain] = apb_regs_write &
        (apb_regs_sel.domain == DomainIdxW'(domain));
  end

  // Global settings
  always_comb begin
    glb_d = glb_q;
    if (apb_regs_write) begin
      glb_d = glb_set(
        glb_q,
        apb_regs_sel.id,
        reg_merge(
          glb_word(glb_q, apb_regs_sel.id), apb_regs_wdata, apb_regs_lanes, regs_write_fields)
      );
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      glb_q <= GlbBuildReset;
    end else if (apb_regs_write) begin
      glb_q <= glb_d;
    end
  end

  // Package meter settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkg_q <= PkgReset;
    end else if (apb_regs_write) begin
      pkg_q <= pkg_set(
          pkg_q,
          apb_regs_sel.id,
          reg_merge(
              pkg_word(pkg_q, apb_regs_sel.id), apb_regs_wdata, apb_regs_lanes, regs_write_fields)
      );
    end
  end

  // Package limiter shadow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lim_pkg_shadow_q <= LimPkgReset;
    end else if (apb_regs_write) begin
      lim_pkg_shadow_q <= lim_pkg_set(
          lim_pkg_shadow_q,
          apb_regs_sel.id,
          reg_merge(
              lim_pkg_word(
                  lim_pkg_shadow_q, apb_regs_sel.id
              ),
              apb_regs_wdata,
              apb_regs_lanes,
              regs_write_fields)
      );
    end
  end

  // Domain settings and shadows
  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_domain
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        det_shadow_q[domain] <= DetReset;
      end else if (regs_domain_write[domain]) begin
        det_shadow_q[domain] <= det_set(
            det_shadow_q[domain],
            apb_regs_sel.id,
            reg_merge(
                det_word(
                    det_shadow_q[domain], apb_regs_sel.id
                ),
                apb_regs_wdata,
                apb_regs_lanes,
                regs_write_fields)
        );
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        thr_shadow_q[domain] <= ThrReset;
      end else if (regs_domain_write[domain]) begin
        thr_shadow_q[domain] <= thr_set(
            thr_shadow_q[domain],
            apb_regs_sel.id,
            reg_merge(
                thr_word(
                    thr_shadow_q[domain], apb_regs_sel.id
                ),
                apb_regs_wdata,
                apb_regs_lanes,
                regs_write_fields)
        );
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        thr_force_q[domain] <= ThrForceReset;
      end else if (regs_domain_write[domain] && apb_regs_sel.id == REG_THR_FORCE) begin
        thr_force_q[domain] <= LevelW'(reg_merge(RegW'(thr_force_q[domain]), apb_regs_wdata,
                                                 apb_regs_lanes, regs_write_fields));
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pwr_q[domain] <= PwrReset;
      end else if (regs_domain_write[domain]) begin
        pwr_q[domain] <= pwr_set(
            pwr_q[domain],
            apb_regs_sel.id,
            reg_merge(
                pwr_word(
                    pwr_q[domain], apb_regs_sel.id
                ),
                apb_regs_wdata,
                apb_regs_lanes,
                regs_write_fields)
        );
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lim_dom_shadow_q[domain] <= LimDomReset;
      end else if (regs_domain_write[domain]) begin
        lim_dom_shadow_q[domain] <= lim_dom_set(
            lim_dom_shadow_q[domain],
            apb_regs_sel.id,
            reg_merge(
                lim_dom_word(
                    lim_dom_shadow_q[domain], apb_regs_sel.id
                ),
                apb_regs_wdata,
                apb_regs_lanes,
                regs_write_fields)
        );
      end
    end
  end

  assign regs_all_glb_o = glb_q;
  assign regs_pwr_pkg_cfg_o = pkg_q;
  assign regs_pwr_cfg_o = pwr_q;
  assign regs_thr_force_o = thr_force_q;

  // Decode the commit commands
  always_comb begin
    regs_commit = '0;
    regs_force  = '0;
    if (apb_regs_write && apb_regs_sel.id == REG_COMMIT) begin
      regs_commit.det     = regs_write_bits[CmdDetLsb+:MaxDomains];
      regs_commit.thr     = regs_write_bits[CmdThrLsb+:MaxDomains];
      regs_commit.lim_dom = regs_write_bits[CmdLimDomLsb+:MaxDomains];
      regs_commit.lim_pkg = regs_write_bits[CmdLimPkgBit];
    end
    if (apb_regs_write && apb_regs_sel.id == REG_FORCE_COMMIT) begin
      regs_force.det = regs_write_bits[CmdDetLsb+:MaxDomains];
      regs_force.thr = regs_write_bits[CmdThrLsb+:MaxDomains];
    end
  end

  mrt_dpc_regs_commit #(
      .NumDomains(NumDomains)
  ) u_commit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .regs_commit_i     (regs_commit),
      .regs_force_i      (regs_force),
      .glb_enable_i      (glb_q.enable),
      .droop_regs_open_i (droop_regs_open_i),
      .thr_regs_level_i  (thr_regs_level_i),
      .lim_regs_apply_i  (lim_regs_apply_i),
      .det_shadow_i      (det_shadow_q),
      .thr_shadow_i      (thr_shadow_q),
      .lim_dom_shadow_i  (lim_dom_shadow_q),
      .lim_pkg_shadow_i  (lim_pkg_shadow_q),
      .regs_det_cfg_o    (regs_det_cfg_o),
      .regs_thr_cfg_o    (regs_thr_cfg_o),
      .regs_lim_dom_cfg_o(regs_lim_dom_cfg_o),
      .regs_lim_pkg_cfg_o(regs_lim_pkg_cfg_o),
      .commit_pending_o  (commit_pending),
      .regs_droop_close_o(regs_droop_close_o)
  );

  // Pop the log in the cycle after the write
  assign regs_log_pop_d = apb_regs_write & (apb_regs_sel.id == REG_LOG_POP) & regs_write_bits[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_log_pop_q <= 1'b0;
    end else begin
      regs_log_pop_q <= regs_log_pop_d;
    end
  end

  assign regs_log_pop_o = regs_log_pop_q;

  // Capture the energy high word with a low-word read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_high_q <= '0;
    end else if (apb_regs_read && apb_regs_sel.id == REG_ENERGY_LO) begin
      energy_high_q <= pwr_regs_energy_i[EnergyW-1:RegW];
    end
  end

  // Time base
  mrt_dpc_regs_time u_time (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .regs_time_div_i(glb_q.tick_div),
      .regs_all_time_o(regs_all_time_o)
  );

  // Interrupt status, an event wins over a clear at the same edge
  assign irq_event = '{log_drop: log_regs_dropped_i, log_push: log_regs_pushed_i};
  assign irq_clear = (apb_regs_write && apb_regs_sel.id == REG_IRQ_STATUS) ?
      reg_irq_t'(regs_write_bits[1:0]) : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_status_update = (|irq_clear) | (|irq_event);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else if (irq_status_update) begin
      irq_status_q <= irq_status_d;
    end
  end

  // Interrupt enable
  assign irq_enable_d = (apb_regs_write && apb_regs_sel.id == REG_IRQ_ENABLE) ?
      reg_irq_t'(reg_merge(
      RegW'(irq_enable_q), apb_regs_wdata, apb_regs_lanes, regs_write_fields
  )) : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
    end else if (apb_regs_write) begin
      irq_enable_q <= irq_enable_d;
    end
  end

  // Drive the line from the next state so that it moves with the registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_line_q <= 1'b0;
    end else begin
      irq_line_q <= glb_d.enable & (|(irq_status_d & irq_enable_d));
    end
  end

  assign irq_o = irq_line_q;

  // Read side
  mrt_dpc_regs_read #(
      .NumDomains(NumDomains)
  ) u_read (
      .apb_regs_sel_i       (apb_regs_sel),
      .glb_i                (glb_q),
      .pkg_i                (pkg_q),
      .lim_pkg_shadow_i     (lim_pkg_shadow_q),
      .det_shadow_i         (det_shadow_q),
      .thr_shadow_i         (thr_shadow_q),
      .thr_force_i          (thr_force_q),
      .pwr_i                (pwr_q),
      .lim_dom_shadow_i     (lim_dom_shadow_q),
      .commit_pending_i     (commit_pending),
      .irq_status_i         (irq_status_q),
      .irq_enable_i         (irq_enable_q),
      .energy_high_i        (energy_high_q),
      .time_i               (regs_all_time_o),
      .droop_regs_open_i    (droop_regs_open_i),
      .droop_regs_level_i   (droop_regs_level_i),
      .droop_regs_counters_i(droop_regs_counters_i),
      .sense_regs_health_i  (sense_regs_health_i),
      .sense_regs_judge_i   (sense_regs_judge_i),
      .pwr_regs_meter_i     (pwr_regs_meter_i),
      .pwr_regs_pkg_power_i (pwr_regs_pkg_power_i),
      .pwr_regs_pkg_trip_i  (pwr_regs_pkg_trip_i),
      .pwr_regs_energy_i    (pwr_regs_energy_i),
      .pwr_regs_pkg_avg_i   (pwr_regs_pkg_avg_i),
      .pwr_regs_cur_avg_i   (pwr_regs_cur_avg_i),
      .lim_regs_cap_i       (lim_regs_cap_i),
      .lim_regs_floor_i     (lim_regs_floor_i),
      .thr_regs_level_i     (thr_regs_level_i),
      .thr_regs_prochot_i   (thr_regs_prochot_i),
      .log_regs_head_i      (log_regs_head_i),
      .log_regs_count_i     (log_regs_count_i),
      .log_regs_drops_i     (log_regs_drops_i),
      .regs_apb_rdata_o     (regs_apb_rdata)
  );

endmodule
