// Register read side

module mrt_dpc_regs_read
  import mrt_dpc_pkg::*;
  import mrt_dpc_regs_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    // Selected register
    input reg_sel_t apb_regs_sel_i,

    // Stored registers
    input dpc_glb_cfg_t                                  glb_i,
    input dpc_pkg_cfg_t                                  pkg_i,
    input dpc_lim_pkg_cfg_t                              lim_pkg_shadow_i,
    input dpc_det_cfg_t     [NumDomains-1:0]             det_shadow_i,
    input dpc_thr_cfg_t     [NumDomains-1:0]             thr_shadow_i,
    input logic             [NumDomains-1:0][LevelW-1:0] thr_force_i,
    input dpc_pwr_cfg_t     [NumDomains-1:0]             pwr_i,
    input dpc_lim_dom_cfg_t [NumDomains-1:0]             lim_dom_shadow_i,
    input reg_groups_t                                   commit_pending_i,
    input reg_irq_t                                      irq_status_i,
    input reg_irq_t                                      irq_enable_i,
    input logic             [      RegW-1:0]             energy_high_i,
    input dpc_time_t                                     time_i,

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
    input logic           [NumDomains-1:0][LevelW-1:0] thr_regs_level_i,
    input logic                                        thr_regs_prochot_i,
    input dpc_log_entry_t                              log_regs_head_i,
    input logic           [ LogLevelW-1:0]             log_regs_count_i,
    input logic           [     DropW-1:0]             log_regs_drops_i,

    // Read data of the selected register
    output logic [RegW-1:0] regs_apb_rdata_o
);

  logic [RegW-1:0] read_global;
  logic [RegW-1:0] read_domain;
  logic [RegW-1:0] pending_word;
  logic            unused_inputs;

  // Pending flags in their command positions
  always_comb begin
    pending_word = '0;
    pending_word[CmdDetLsb+:MaxDomains] = commit_pending_i.det;
    pending_word[CmdThrLsb+:MaxDomains] = commit_pending_i.thr;
    pending_word[CmdLimDomLsb+:MaxDomains] = commit_pending_i.lim_dom;
    pending_word[CmdLimPkgBit] = commit_pending_i.lim_pkg;
  end

  // Global, log and package words
  always_comb begin
    read_global = '0;
    case (apb_regs_sel_i.id)
      REG_ID: read_global = IdValue;
      REG_CTRL, REG_TICK, REG_PROCHOT_MIN: read_global = glb_word(glb_i, apb_regs_sel_i.id);
      REG_PENDING: read_global = pending_word;
      REG_STATUS: read_global = {30'd0, pwr_regs_pkg_trip_i, thr_regs_prochot_i};
      REG_IRQ_STATUS: read_global = {30'd0, irq_status_i};
      REG_IRQ_ENABLE: read_global = {30'd0, irq_enable_i};
      REG_NOW: read_global = time_i.now;
      REG_LOG_STATUS: begin
        read_global[0+:LogLevelW] = log_regs_count_i;
        read_global[16+:DropW] = log_regs_drops_i;
      end
      REG_LOG_TIME: read_global = log_regs_head_i.time_stamp;
      REG_LOG_INFO: begin
        read_global[0+:4] = log_regs_head_i.cause;
        read_global[4+:DomainIdxW] = log_regs_head_i.domain;
        read_global[8+:LevelW] = log_regs_head_i.level;
        read_global[16+:DefW] = log_regs_head_i.deficit;
        read_global[31] = log_regs_count_i != '0;
      end
      REG_LOG_DURATION: read_global[0+:DurW] = log_regs_head_i.duration;
      REG_PKG_PEAK_POWER, REG_PKG_AVG_K: read_global = pkg_word(pkg_i, apb_regs_sel_i.id);
      REG_PKG_POWER: read_global[0+:PkgPowW] = pwr_regs_pkg_power_i;
      REG_PKG_LONG_AVG: read_global[0+:PkgPowW] = pwr_regs_pkg_avg_i.long_power;
      REG_PKG_SHORT_AVG: read_global[0+:PkgPowW] = pwr_regs_pkg_avg_i.short_power;
      REG_ENERGY_LO: read_global = pwr_regs_energy_i[RegW-1:0];
      REG_ENERGY_HI: read_global = energy_high_i;
      REG_LIM_LONG_LIMIT,
      REG_LIM_LONG_GAINS,
      REG_LIM_SHORT_LIMIT,
      REG_LIM_SHORT_GAINS,
      REG_LIM_ERR_SHIFT,
      REG_LIM_CTL:
      read_global = lim_pkg_word(lim_pkg_shadow_i, apb_regs_sel_i.id);
      default: read_global = '0;
    endcase
  end

  // Domain words of the selected domain
  always_comb begin
    read_domain = '0;
    for (int domain = 0; domain < NumDomains; domain++) begin
      if (apb_regs_sel_i.domain == DomainIdxW'(domain)) begin
        case (apb_regs_sel_i.id)
          REG_DET_LEVEL1,
          REG_DET_LEVEL2,
          REG_DET_LEVEL3,
          REG_DET_SLOPE,
          REG_DET_BLANK,
          REG_DET_TIMING,
          REG_DET_REF,
          REG_DET_LOAD_LINE,
          REG_DET_STALE:
          read_domain = det_word(det_shadow_i[domain], apb_regs_sel_i.id);
          REG_THR_ACTION, REG_THR_FAULT, REG_THR_TIMING:
          read_domain = thr_word(thr_shadow_i[domain], apb_regs_sel_i.id);
          REG_THR_FORCE: read_domain[0+:LevelW] = thr_force_i[domain];
          REG_PWR_VOLT_CORR, REG_PWR_CUR_CORR, REG_PWR_PEAK, REG_PWR_CTRL, REG_PWR_STALE:
          read_domain = pwr_word(pwr_i[domain], apb_regs_sel_i.id);
          REG_LIM_CUR_LIMIT, REG_LIM_CUR_GAINS, REG_LIM_CAPS:
          read_domain = lim_dom_word(lim_dom_shadow_i[domain], apb_regs_sel_i.id);
          REG_DOM_STATUS: begin
            read_domain[0+:LevelW] = droop_regs_level_i[domain];
            read_domain[4+:LevelW] = thr_regs_level_i[domain];
            read_domain[8] = droop_regs_open_i[domain];
            read_domain[9] = sense_regs_health_i[domain].lost;
            read_domain[10] = sense_regs_health_i[domain].stuck;
            read_domain[11] = pwr_regs_meter_i[domain].stale;
            read_domain[12] = pwr_regs_meter_i[domain].cur_trip;
            read_domain[13] = lim_regs_floor_i[domain];
            read_domain[16+:CapW] = lim_regs_cap_i[domain];
          end
          REG_DOM_JUDGE: begin
            read_domain[0+:DefW] = sense_regs_judge_i[domain].deficit;
            read_domain[16+:NumLevels] = sense_regs_judge_i[domain].over;
            read_domain[20+:NumLevels] = sense_regs_judge_i[domain].under;
            read_domain[24] = sense_regs_judge_i[domain].slope_trip;
            read_domain[25] = sense_regs_judge_i[domain].ref_step;
            read_domain[31] = sense_regs_judge_i[domain].valid;
          end
          REG_DOM_METER: begin
            read_domain[0+:VoltW] = pwr_regs_meter_i[domain].volt;
            read_domain[16+:CurW] = pwr_regs_meter_i[domain].current;
          end
          REG_DOM_POWER: read_domain[0+:PowW] = pwr_regs_meter_i[domain].power;
          REG_DOM_CUR_AVG: read_domain[0+:CurW] = pwr_regs_cur_avg_i[domain];
          REG_DOM_TRIPS1: read_domain[0+:TripCountW] = droop_regs_counters_i[domain].trips[0];
          REG_DOM_TRIPS2: read_domain[0+:TripCountW] = droop_regs_counters_i[domain].trips[1];
          REG_DOM_TRIPS3: read_domain[0+:TripCountW] = droop_regs_counters_i[domain].trips[2];
          REG_DOM_RESID1: read_domain = droop_regs_counters_i[domain].residency_us[0];
          REG_DOM_RESID2: read_domain = droop_regs_counters_i[domain].residency_us[1];
          REG_DOM_RESID3: read_domain = droop_regs_counters_i[domain].residency_us[2];
          default: read_domain = '0;
        endcase
      end
    end
  end

  // Global and domain registers never share an id
  assign regs_apb_rdata_o = read_global | read_domain;

  // The tick and the high half of the live energy are not shown
  assign unused_inputs = ^{time_i.us_tick, pwr_regs_energy_i[EnergyW-1:RegW]};

endmodule
