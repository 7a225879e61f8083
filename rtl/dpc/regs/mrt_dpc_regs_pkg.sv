// Murter-DPC register map

package mrt_dpc_regs_pkg;

  import mrt_dpc_pkg::*;

  localparam int unsigned RegAddrW = ApbAddrW;
  localparam int unsigned RegW = ApbDataW;
  localparam int unsigned BlockW = 4;
  localparam int unsigned OffsetBitsW = RegAddrW - BlockW;

  localparam logic [31:0] IdValue = 32'h4450_0101;

  // Global
  localparam logic [RegAddrW-1:0] AddrId = 12'h000;
  localparam logic [RegAddrW-1:0] AddrCtrl = 12'h004;
  localparam logic [RegAddrW-1:0] AddrCommit = 12'h008;
  localparam logic [RegAddrW-1:0] AddrForceCommit = 12'h00C;
  localparam logic [RegAddrW-1:0] AddrPending = 12'h010;
  localparam logic [RegAddrW-1:0] AddrStatus = 12'h014;
  localparam logic [RegAddrW-1:0] AddrIrqStatus = 12'h018;
  localparam logic [RegAddrW-1:0] AddrIrqEnable = 12'h01C;
  localparam logic [RegAddrW-1:0] AddrTick = 12'h020;
  localparam logic [RegAddrW-1:0] AddrProchotMin = 12'h024;
  localparam logic [RegAddrW-1:0] AddrNow = 12'h028;

  // Event log
  localparam logic [RegAddrW-1:0] AddrLogStatus = 12'h040;
  localparam logic [RegAddrW-1:0] AddrLogTime = 12'h044;
  localparam logic [RegAddrW-1:0] AddrLogInfo = 12'h048;
  localparam logic [RegAddrW-1:0] AddrLogDuration = 12'h04C;
  localparam logic [RegAddrW-1:0] AddrLogPop = 12'h050;

  // Package meter
  localparam logic [RegAddrW-1:0] AddrPkgPeakPower = 12'h080;
  localparam logic [RegAddrW-1:0] AddrPkgAvgK = 12'h084;
  localparam logic [RegAddrW-1:0] AddrPkgPower = 12'h090;
  localparam logic [RegAddrW-1:0] AddrPkgLongAvg = 12'h094;
  localparam logic [RegAddrW-1:0] AddrPkgShortAvg = 12'h098;
  localparam logic [RegAddrW-1:0] AddrEnergyLo = 12'h0A0;
  localparam logic [RegAddrW-1:0] AddrEnergyHi = 12'h0A4;

  // Package limiter group
  localparam logic [RegAddrW-1:0] AddrLimLongLimit = 12'h0C0;
  localparam logic [RegAddrW-1:0] AddrLimLongGains = 12'h0C4;
  localparam logic [RegAddrW-1:0] AddrLimShortLimit = 12'h0C8;
  localparam logic [RegAddrW-1:0] AddrLimShortGains = 12'h0CC;
  localparam logic [RegAddrW-1:0] AddrLimErrShift = 12'h0D0;
  localparam logic [RegAddrW-1:0] AddrLimCtl = 12'h0D4;

  // Domain block of domain 0, the others follow every 0x100
  localparam logic [RegAddrW-1:0] AddrDetLevel1 = 12'h100;
  localparam logic [RegAddrW-1:0] AddrDetLevel2 = 12'h104;
  localparam logic [RegAddrW-1:0] AddrDetLevel3 = 12'h108;
  localparam logic [RegAddrW-1:0] AddrDetSlope = 12'h10C;
  localparam logic [RegAddrW-1:0] AddrDetBlank = 12'h110;
  localparam logic [RegAddrW-1:0] AddrDetTiming = 12'h114;
  localparam logic [RegAddrW-1:0] AddrDetRef = 12'h118;
  localparam logic [RegAddrW-1:0] AddrDetLoadLine = 12'h11C;
  localparam logic [RegAddrW-1:0] AddrDetStale = 12'h120;
  localparam logic [RegAddrW-1:0] AddrThrAction = 12'h140;
  localparam logic [RegAddrW-1:0] AddrThrFault = 12'h144;
  localparam logic [RegAddrW-1:0] AddrThrTiming = 12'h148;
  localparam logic [RegAddrW-1:0] AddrThrForce = 12'h14C;
  localparam logic [RegAddrW-1:0] AddrPwrVoltCorr = 12'h160;
  localparam logic [RegAddrW-1:0] AddrPwrCurCorr = 12'h164;
  localparam logic [RegAddrW-1:0] AddrPwrPeak = 12'h168;
  localparam logic [RegAddrW-1:0] AddrPwrCtrl = 12'h16C;
  localparam logic [RegAddrW-1:0] AddrPwrStale = 12'h170;
  localparam logic [RegAddrW-1:0] AddrLimCurLimit = 12'h180;
  localparam logic [RegAddrW-1:0] AddrLimCurGains = 12'h184;
  localparam logic [RegAddrW-1:0] AddrLimCaps = 12'h188;
  localparam logic [RegAddrW-1:0] AddrDomStatus = 12'h1C0;
  localparam logic [RegAddrW-1:0] AddrDomJudge = 12'h1C4;
  localparam logic [RegAddrW-1:0] AddrDomMeter = 12'h1C8;
  localparam logic [RegAddrW-1:0] AddrDomPower = 12'h1CC;
  localparam logic [RegAddrW-1:0] AddrDomCurAvg = 12'h1D0;
  localparam logic [RegAddrW-1:0] AddrDomTrips1 = 12'h1E0;
  localparam logic [RegAddrW-1:0] AddrDomTrips2 = 12'h1E4;
  localparam logic [RegAddrW-1:0] AddrDomTrips3 = 12'h1E8;
  localparam logic [RegAddrW-1:0] AddrDomResid1 = 12'h1F0;
  localparam logic [RegAddrW-1:0] AddrDomResid2 = 12'h1F4;
  localparam logic [RegAddrW-1:0] AddrDomResid3 = 12'h1F8;

  // Reset words of the writable registers
  localparam logic [RegW-1:0] ResetCtrl = 32'h0000_0F00;
  localparam logic [RegW-1:0] ResetIrqEnable = 32'h0000_0000;
  localparam logic [RegW-1:0] ResetTick = 32'h0000_018F;
  localparam logic [RegW-1:0] ResetProchotMin = 32'h0000_0190;
  localparam logic [RegW-1:0] ResetPkgPeakPower = 32'h03FF_FFFF;
  localparam logic [RegW-1:0] ResetPkgAvgK = 32'h0000_0A0E;
  localparam logic [RegW-1:0] ResetLimLongLimit = 32'h03FF_FFFF;
  localparam logic [RegW-1:0] ResetLimLongGains = 32'h0010_0100;
  localparam logic [RegW-1:0] ResetLimShortLimit = 32'h03FF_FFFF;
  localparam logic [RegW-1:0] ResetLimShortGains = 32'h0010_0100;
  localparam logic [RegW-1:0] ResetLimErrShift = 32'h0000_0808;
  localparam logic [RegW-1:0] ResetLimCtl = 32'h1004_0009;
  localparam logic [RegW-1:0] ResetDetLevel1 = 32'h0A00_0028;
  localparam logic [RegW-1:0] ResetDetLevel2 = 32'h0A00_0050;
  localparam logic [RegW-1:0] ResetDetLevel3 = 32'h0A00_0078;
  localparam logic [RegW-1:0] ResetDetSlope = 32'h0014_2028;
  localparam logic [RegW-1:0] ResetDetBlank = 32'h0190_0014;
  localparam logic [RegW-1:0] ResetDetTiming = 32'h0190_0190;
  localparam logic [RegW-1:0] ResetDetRef = 32'h0000_0640;
  localparam logic [RegW-1:0] ResetDetLoadLine = 32'h0000_0000;
  localparam logic [RegW-1:0] ResetDetStale = 32'h0040_0000;
  localparam logic [RegW-1:0] ResetThrAction = 32'h000F_0601;
  localparam logic [RegW-1:0] ResetThrFault = 32'h0000_6612;
  localparam logic [RegW-1:0] ResetThrTiming = 32'h00C8_0190;
  localparam logic [RegW-1:0] ResetThrForce = 32'h0000_0000;
  localparam logic [RegW-1:0] ResetPwrVoltCorr = 32'h0800_0000;
  localparam logic [RegW-1:0] ResetPwrCurCorr = 32'h0800_0000;
  localparam logic [RegW-1:0] ResetPwrPeak = 32'h0000_0FFF;
  localparam logic [RegW-1:0] ResetPwrCtrl = 32'h000A_0190;
  localparam logic [RegW-1:0] ResetPwrStale = 32'h0000_0000;
  localparam logic [RegW-1:0] ResetLimCurLimit = 32'h0000_0FFF;
  localparam logic [RegW-1:0] ResetLimCurGains = 32'h0010_0100;
  localparam logic [RegW-1:0] ResetLimCaps = 32'h0010_80FF;

  // Register selection
  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_CTRL,
    REG_COMMIT,
    REG_FORCE_COMMIT,
    REG_PENDING,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_TICK,
    REG_PROCHOT_MIN,
    REG_NOW,
    REG_LOG_STATUS,
    REG_LOG_TIME,
    REG_LOG_INFO,
    REG_LOG_DURATION,
    REG_LOG_POP,
    REG_PKG_PEAK_POWER,
    REG_PKG_AVG_K,
    REG_PKG_POWER,
    REG_PKG_LONG_AVG,
    REG_PKG_SHORT_AVG,
    REG_ENERGY_LO,
    REG_ENERGY_HI,
    REG_LIM_LONG_LIMIT,
    REG_LIM_LONG_GAINS,
    REG_LIM_SHORT_LIMIT,
    REG_LIM_SHORT_GAINS,
    REG_LIM_ERR_SHIFT,
    REG_LIM_CTL,
    REG_DET_LEVEL1,
    REG_DET_LEVEL2,
    REG_DET_LEVEL3,
    REG_DET_SLOPE,
    REG_DET_BLANK,
    REG_DET_TIMING,
    REG_DET_REF,
    REG_DET_LOAD_LINE,
    REG_DET_STALE,
    REG_THR_ACTION,
    REG_THR_FAULT,
    REG_THR_TIMING,
    REG_THR_FORCE,
    REG_PWR_VOLT_CORR,
    REG_PWR_CUR_CORR,
    REG_PWR_PEAK,
    REG_PWR_CTRL,
    REG_PWR_STALE,
    REG_LIM_CUR_LIMIT,
    REG_LIM_CUR_GAINS,
    REG_LIM_CAPS,
    REG_DOM_STATUS,
    REG_DOM_JUDGE,
    REG_DOM_METER,
    REG_DOM_POWER,
    REG_DOM_CUR_AVG,
    REG_DOM_TRIPS1,
    REG_DOM_TRIPS2,
    REG_DOM_TRIPS3,
    REG_DOM_RESID1,
    REG_DOM_RESID2,
    REG_DOM_RESID3
  } reg_e;

  // Decoded access, domain selects the block of a domain register
  typedef struct packed {
    reg_e                  id;
    logic [DomainIdxW-1:0] domain;
  } reg_sel_t;

  // Command bits of COMMIT, FORCE_COMMIT and PENDING
  localparam int unsigned CmdDetLsb = 0;
  localparam int unsigned CmdThrLsb = 8;
  localparam int unsigned CmdLimDomLsb = 16;
  localparam int unsigned CmdLimPkgBit = 24;
  localparam int unsigned CtrlMaskLsb = 8;

  // Shadow groups and their state
  typedef struct packed {
    logic                  lim_pkg;
    logic [MaxDomains-1:0] lim_dom;
    logic [MaxDomains-1:0] thr;
    logic [MaxDomains-1:0] det;
  } reg_groups_t;

  // Interrupt bits
  typedef struct packed {
    logic log_drop;
    logic log_push;
  } reg_irq_t;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  // Register at a word address, REG_NONE outside the map of num_domains domains
  function automatic reg_sel_t reg_decode(logic [RegAddrW-1:0] addr, int unsigned num_domains);
    reg_sel_t                   sel;
    logic     [     BlockW-1:0] block;
    logic     [OffsetBitsW-1:0] offset;

    sel.id = REG_NONE;
    sel.domain = '0;
    block = addr[RegAddrW-1:OffsetBitsW];
    offset = addr[OffsetBitsW-1:0];

    if (block == '0) begin
      case (offset)
        AddrId[OffsetBitsW-1:0]: sel.id = REG_ID;
        AddrCtrl[OffsetBitsW-1:0]: sel.id = REG_CTRL;
        AddrCommit[OffsetBitsW-1:0]: sel.id = REG_COMMIT;
        AddrForceCommit[OffsetBitsW-1:0]: sel.id = REG_FORCE_COMMIT;
        AddrPending[OffsetBitsW-1:0]: sel.id = REG_PENDING;
        AddrStatus[OffsetBitsW-1:0]: sel.id = REG_STATUS;
        AddrIrqStatus[OffsetBitsW-1:0]: sel.id = REG_IRQ_STATUS;
        AddrIrqEnable[OffsetBitsW-1:0]: sel.id = REG_IRQ_ENABLE;
        AddrTick[OffsetBitsW-1:0]: sel.id = REG_TICK;
        AddrProchotMin[OffsetBitsW-1:0]: sel.id = REG_PROCHOT_MIN;
        AddrNow[OffsetBitsW-1:0]: sel.id = REG_NOW;
        AddrLogStatus[OffsetBitsW-1:0]: sel.id = REG_LOG_STATUS;
        AddrLogTime[OffsetBitsW-1:0]: sel.id = REG_LOG_TIME;
        AddrLogInfo[OffsetBitsW-1:0]: sel.id = REG_LOG_INFO;
        AddrLogDuration[OffsetBitsW-1:0]: sel.id = REG_LOG_DURATION;
        AddrLogPop[OffsetBitsW-1:0]: sel.id = REG_LOG_POP;
        AddrPkgPeakPower[OffsetBitsW-1:0]: sel.id = REG_PKG_PEAK_POWER;
        AddrPkgAvgK[OffsetBitsW-1:0]: sel.id = REG_PKG_AVG_K;
        AddrPkgPower[OffsetBitsW-1:0]: sel.id = REG_PKG_POWER;
        AddrPkgLongAvg[OffsetBitsW-1:0]: sel.id = REG_PKG_LONG_AVG;
        AddrPkgShortAvg[OffsetBitsW-1:0]: sel.id = REG_PKG_SHORT_AVG;
        AddrEnergyLo[OffsetBitsW-1:0]: sel.id = REG_ENERGY_LO;
        AddrEnergyHi[OffsetBitsW-1:0]: sel.id = REG_ENERGY_HI;
        AddrLimLongLimit[OffsetBitsW-1:0]: sel.id = REG_LIM_LONG_LIMIT;
        AddrLimLongGains[OffsetBitsW-1:0]: sel.id = REG_LIM_LONG_GAINS;
        AddrLimShortLimit[OffsetBitsW-1:0]: sel.id = REG_LIM_SHORT_LIMIT;
        AddrLimShortGains[OffsetBitsW-1:0]: sel.id = REG_LIM_SHORT_GAINS;
        AddrLimErrShift[OffsetBitsW-1:0]: sel.id = REG_LIM_ERR_SHIFT;
        AddrLimCtl[OffsetBitsW-1:0]: sel.id = REG_LIM_CTL;
        default: sel.id = REG_NONE;
      endcase
    end else if (32'(block) <= num_domains) begin
      sel.domain = DomainIdxW'(block - 1'b1);
      case (offset)
        AddrDetLevel1[OffsetBitsW-1:0]: sel.id = REG_DET_LEVEL1;
        AddrDetLevel2[OffsetBitsW-1:0]: sel.id = REG_DET_LEVEL2;
        AddrDetLevel3[OffsetBitsW-1:0]: sel.id = REG_DET_LEVEL3;
        AddrDetSlope[OffsetBitsW-1:0]: sel.id = REG_DET_SLOPE;
        AddrDetBlank[OffsetBitsW-1:0]: sel.id = REG_DET_BLANK;
        AddrDetTiming[OffsetBitsW-1:0]: sel.id = REG_DET_TIMING;
        AddrDetRef[OffsetBitsW-1:0]: sel.id = REG_DET_REF;
        AddrDetLoadLine[OffsetBitsW-1:0]: sel.id = REG_DET_LOAD_LINE;
        AddrDetStale[OffsetBitsW-1:0]: sel.id = REG_DET_STALE;
        AddrThrAction[OffsetBitsW-1:0]: sel.id = REG_THR_ACTION;
        AddrThrFault[OffsetBitsW-1:0]: sel.id = REG_THR_FAULT;
        AddrThrTiming[OffsetBitsW-1:0]: sel.id = REG_THR_TIMING;
        AddrThrForce[OffsetBitsW-1:0]: sel.id = REG_THR_FORCE;
        AddrPwrVoltCorr[OffsetBitsW-1:0]: sel.id = REG_PWR_VOLT_CORR;
        AddrPwrCurCorr[OffsetBitsW-1:0]: sel.id = REG_PWR_CUR_CORR;
        AddrPwrPeak[OffsetBitsW-1:0]: sel.id = REG_PWR_PEAK;
        AddrPwrCtrl[OffsetBitsW-1:0]: sel.id = REG_PWR_CTRL;
        AddrPwrStale[OffsetBitsW-1:0]: sel.id = REG_PWR_STALE;
        AddrLimCurLimit[OffsetBitsW-1:0]: sel.id = REG_LIM_CUR_LIMIT;
        AddrLimCurGains[OffsetBitsW-1:0]: sel.id = REG_LIM_CUR_GAINS;
        AddrLimCaps[OffsetBitsW-1:0]: sel.id = REG_LIM_CAPS;
        AddrDomStatus[OffsetBitsW-1:0]: sel.id = REG_DOM_STATUS;
        AddrDomJudge[OffsetBitsW-1:0]: sel.id = REG_DOM_JUDGE;
        AddrDomMeter[OffsetBitsW-1:0]: sel.id = REG_DOM_METER;
        AddrDomPower[OffsetBitsW-1:0]: sel.id = REG_DOM_POWER;
        AddrDomCurAvg[OffsetBitsW-1:0]: sel.id = REG_DOM_CUR_AVG;
        AddrDomTrips1[OffsetBitsW-1:0]: sel.id = REG_DOM_TRIPS1;
        AddrDomTrips2[OffsetBitsW-1:0]: sel.id = REG_DOM_TRIPS2;
        AddrDomTrips3[OffsetBitsW-1:0]: sel.id = REG_DOM_TRIPS3;
        AddrDomResid1[OffsetBitsW-1:0]: sel.id = REG_DOM_RESID1;
        AddrDomResid2[OffsetBitsW-1:0]: sel.id = REG_DOM_RESID2;
        AddrDomResid3[OffsetBitsW-1:0]: sel.id = REG_DOM_RESID3;
        default: sel.id = REG_NONE;
      endcase
    end
    return sel;
  endfunction

  // Registers that refuse writes
  function automatic logic reg_read_only(reg_e id);
    case (id)
      REG_ID,
      REG_PENDING,
      REG_STATUS,
      REG_NOW,
      REG_LOG_STATUS,
      REG_LOG_TIME,
      REG_LOG_INFO,
      REG_LOG_DURATION,
      REG_PKG_POWER,
      REG_PKG_LONG_AVG,
      REG_PKG_SHORT_AVG,
      REG_ENERGY_LO,
      REG_ENERGY_HI,
      REG_DOM_STATUS,
      REG_DOM_JUDGE,
      REG_DOM_METER,
      REG_DOM_POWER,
      REG_DOM_CUR_AVG,
      REG_DOM_TRIPS1,
      REG_DOM_TRIPS2,
      REG_DOM_TRIPS3,
      REG_DOM_RESID1,
      REG_DOM_RESID2,
      REG_DOM_RESID3:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Writable bits of each register in the four-domain map
  function automatic logic [RegW-1:0] reg_fields(reg_e id);
    case (id)
      REG_CTRL: return 32'h0000_0F01;
      REG_COMMIT: return 32'h010F_0F0F;
      REG_FORCE_COMMIT: return 32'h0000_0F0F;
      REG_IRQ_STATUS, REG_IRQ_ENABLE: return 32'h0000_0003;
      REG_TICK, REG_PROCHOT_MIN: return 32'h0000_FFFF;
      REG_LOG_POP: return 32'h0000_0001;
      REG_PKG_PEAK_POWER, REG_LIM_LONG_LIMIT, REG_LIM_SHORT_LIMIT: return 32'h03FF_FFFF;
      REG_PKG_AVG_K, REG_LIM_ERR_SHIFT: return 32'h0000_1F1F;
      REG_LIM_LONG_GAINS, REG_LIM_SHORT_GAINS, REG_LIM_CUR_GAINS: return 32'hFFFF_FFFF;
      REG_LIM_CTL: return 32'hFFFF_03FF;
      REG_DET_LEVEL1, REG_DET_LEVEL2, REG_DET_LEVEL3: return 32'hFF0F_0FFF;
      REG_DET_SLOPE: return 32'h3FFF_BFFF;
      REG_DET_BLANK: return 32'hFFFF_0FFF;
      REG_DET_TIMING, REG_THR_TIMING: return 32'hFFFF_FFFF;
      REG_DET_REF: return 32'h0001_0FFF;
      REG_DET_LOAD_LINE, REG_PWR_VOLT_CORR, REG_PWR_CUR_CORR: return 32'h0FFF_03FF;
      REG_DET_STALE: return 32'h00FF_0FFF;
      REG_THR_ACTION: return 32'h000F_0F0F;
      REG_THR_FAULT: return 32'h0000_7733;
      REG_THR_FORCE: return 32'h0000_0003;
      REG_PWR_PEAK: return 32'h0000_0FFF;
      REG_PWR_CTRL: return 32'h001F_FFFF;
      REG_PWR_STALE: return 32'h00FF_FFFF;
      REG_LIM_CUR_LIMIT: return 32'h001F_0FFF;
      REG_LIM_CAPS: return 32'h00FF_FFFF;
      default: return '0;
    endcase
  endfunction

  // Bits of a per-domain command or mask vector that exist in a build
  function automatic logic [RegW-1:0] reg_domain_bits(reg_e id, int unsigned num_domains);
    logic [RegW-1:0] bits;
    logic [MaxDomains-1:0] present;
    present = '0;
    for (int domain = 0; domain < MaxDomains; domain++) begin
      present[domain] = domain < int'(num_domains);
    end
    bits = '1;
    case (id)
      REG_CTRL: bits[CtrlMaskLsb+:MaxDomains] = present;
      REG_COMMIT, REG_FORCE_COMMIT, REG_PENDING: begin
        bits[CmdDetLsb+:MaxDomains] = present;
        bits[CmdThrLsb+:MaxDomains] = present;
        bits[CmdLimDomLsb+:MaxDomains] = present;
      end
      default:  bits = '1;
    endcase
    return bits;
  endfunction

  // Byte-lane write of the writable bits
  function automatic logic [RegW-1:0] reg_merge(logic [RegW-1:0] old, logic [RegW-1:0] data,
                                                logic [RegW-1:0] lanes, logic [RegW-1:0] fields);
    logic [RegW-1:0] change;
    change = lanes & fields;
    return (old & ~change) | (data & change);
  endfunction

  // ---------------------------------------------------------------------------
  // Global settings
  // ---------------------------------------------------------------------------

  function automatic logic [RegW-1:0] glb_word(dpc_glb_cfg_t cfg, reg_e id);
    logic [RegW-1:0] word;
    word = '0;
    case (id)
      REG_CTRL: begin
        word[0] = cfg.enable;
        word[CtrlMaskLsb+:MaxDomains] = cfg.domain_mask;
      end
      REG_TICK: word[0+:TickDivW] = cfg.tick_div;
      REG_PROCHOT_MIN: word[0+:CycleW] = cfg.prochot_min;
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic dpc_glb_cfg_t glb_set(dpc_glb_cfg_t cfg, reg_e id, logic [RegW-1:0] word);
    dpc_glb_cfg_t next;
    next = cfg;
    case (id)
      REG_CTRL: begin
        next.enable = word[0];
        next.domain_mask = word[CtrlMaskLsb+:MaxDomains];
      end
      REG_TICK: next.tick_div = word[0+:TickDivW];
      REG_PROCHOT_MIN: next.prochot_min = word[0+:CycleW];
      default: next = cfg;
    endcase
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Package meter settings
  // ---------------------------------------------------------------------------

  function automatic logic [RegW-1:0] pkg_word(dpc_pkg_cfg_t cfg, reg_e id);
    logic [RegW-1:0] word;
    word = '0;
    case (id)
      REG_PKG_PEAK_POWER: word[0+:PkgPowW] = cfg.peak_power;
      REG_PKG_AVG_K: begin
        word[0+:AvgKW] = cfg.long_avg_k;
        word[8+:AvgKW] = cfg.short_avg_k;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic dpc_pkg_cfg_t pkg_set(dpc_pkg_cfg_t cfg, reg_e id, logic [RegW-1:0] word);
    dpc_pkg_cfg_t next;
    next = cfg;
    case (id)
      REG_PKG_PEAK_POWER: next.peak_power = word[0+:PkgPowW];
      REG_PKG_AVG_K: begin
        next.long_avg_k  = word[0+:AvgKW];
        next.short_avg_k = word[8+:AvgKW];
      end
      default: next = cfg;
    endcase
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Package limiter group
  // ---------------------------------------------------------------------------

  function automatic logic [RegW-1:0] gains_word(logic [CoefW-1:0] kp, logic [CoefW-1:0] ki);
    logic [RegW-1:0] word;
    word = '0;
    word[0+:CoefW] = kp;
    word[16+:CoefW] = ki;
    return word;
  endfunction

  function automatic logic [RegW-1:0] lim_pkg_word(dpc_lim_pkg_cfg_t cfg, reg_e id);
    logic [RegW-1:0] word;
    word = '0;
    case (id)
      REG_LIM_LONG_LIMIT:  word[0+:PkgPowW] = cfg.long_limit;
      REG_LIM_LONG_GAINS:  word = gains_word(cfg.long_gains.kp, cfg.long_gains.ki);
      REG_LIM_SHORT_LIMIT: word[0+:PkgPowW] = cfg.short_limit;
      REG_LIM_SHORT_GAINS: word = gains_word(cfg.short_gains.kp, cfg.short_gains.ki);
      REG_LIM_ERR_SHIFT: begin
        word[0+:ShiftW] = cfg.long_gains.err_shift;
        word[8+:ShiftW] = cfg.short_gains.err_shift;
      end
      REG_LIM_CTL: begin
        word[0+:CtlPeriodW]   = cfg.ctl_period_m1;
        word[16+:CapW]        = cfg.raise_step;
        word[24+:FloorTicksW] = cfg.floor_ticks;
      end
      default:             word = '0;
    endcase
    return word;
  endfunction

  function automatic dpc_lim_pkg_cfg_t lim_pkg_set(dpc_lim_pkg_cfg_t cfg, reg_e id,
                                                   logic [RegW-1:0] word);
    dpc_lim_pkg_cfg_t next;
    next = cfg;
    case (id)
      REG_LIM_LONG_LIMIT: next.long_limit = word[0+:PkgPowW];
      REG_LIM_LONG_GAINS: begin
        next.long_gains.kp = word[0+:CoefW];
        next.long_gains.ki = word[16+:CoefW];
      end
      REG_LIM_SHORT_LIMIT: next.short_limit = word[0+:PkgPowW];
      REG_LIM_SHORT_GAINS: begin
        next.short_gains.kp = word[0+:CoefW];
        next.short_gains.ki = word[16+:CoefW];
      end
      REG_LIM_ERR_SHIFT: begin
        next.long_gains.err_shift  = word[0+:ShiftW];
        next.short_gains.err_shift = word[8+:ShiftW];
      end
      REG_LIM_CTL: begin
        next.ctl_period_m1 = word[0+:CtlPeriodW];
        next.raise_step    = word[16+:CapW];
        next.floor_ticks   = word[24+:FloorTicksW];
      end
      default: next = cfg;
    endcase
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Detector group
  // ---------------------------------------------------------------------------

  function automatic logic [RegW-1:0] det_level_word(dpc_det_cfg_t cfg, int unsigned level);
    logic [RegW-1:0] word;
    word = '0;
    for (int index = 0; index < NumLevels; index++) begin
      if (level == index) begin
        word[0+:ThrW]   = cfg.threshold[index];
        word[16+:FiltW] = cfg.filter_m1[index];
        word[24+:HystW] = cfg.hysteresis[index];
      end
    end
    return word;
  endfunction

  function automatic logic [RegW-1:0] det_word(dpc_det_cfg_t cfg, reg_e id);
    logic [RegW-1:0] word;
    word = '0;
    case (id)
      REG_DET_LEVEL1: word = det_level_word(cfg, 0);
      REG_DET_LEVEL2: word = det_level_word(cfg, 1);
      REG_DET_LEVEL3: word = det_level_word(cfg, 2);
      REG_DET_SLOPE: begin
        word[0+:ThrW]  = cfg.slope_threshold;
        word[12+:2]    = cfg.slope_span;
        word[15]       = cfg.slope_en;
        word[16+:DefW] = cfg.slope_floor;
      end
      REG_DET_BLANK: begin
        word[0+:ThrW]    = cfg.blank_step;
        word[16+:CycleW] = cfg.blank_time;
      end
      REG_DET_TIMING: begin
        word[0+:CycleW]  = cfg.merge_time;
        word[16+:CycleW] = cfg.sense_timeout;
      end
      REG_DET_REF: begin
        word[0+:VoltW] = cfg.ref_override;
        word[16]       = cfg.ref_sel_reg;
      end
      REG_DET_LOAD_LINE: begin
        word[0+:OffsetW] = cfg.offset;
        word[16+:RllW]   = cfg.rll;
      end
      REG_DET_STALE: begin
        word[0+:CurW]       = cfg.stale_current;
        word[16+:SatCountW] = cfg.stuck_count;
      end
      default:        word = '0;
    endcase
    return word;
  endfunction

  function automatic dpc_det_cfg_t det_level_set(dpc_det_cfg_t cfg, int unsigned level,
                                                 logic [RegW-1:0] word);
    dpc_det_cfg_t next;
    next = cfg;
    for (int index = 0; index < NumLevels; index++) begin
      if (level == index) begin
        next.threshold[index]  = word[0+:ThrW];
        next.filter_m1[index]  = word[16+:FiltW];
        next.hysteresis[index] = word[24+:HystW];
      end
    end
    return next;
  endfunction

  function automatic dpc_det_cfg_t det_set(dpc_det_cfg_t cfg, reg_e id, logic [RegW-1:0] word);
    dpc_det_cfg_t next;
    next = cfg;
    case (id)
      REG_DET_LEVEL1: next = det_level_set(cfg, 0, word);
      REG_DET_LEVEL2: next = det_level_set(cfg, 1, word);
      REG_DET_LEVEL3: next = det_level_set(cfg, 2, word);
      REG_DET_SLOPE: begin
        next.slope_threshold = word[0+:ThrW];
        next.slope_span = dpc_span_e'(word[12+:2]);
        next.slope_en = word[15];
        next.slope_floor = word[16+:DefW];
      end
      REG_DET_BLANK: begin
        next.blank_step = word[0+:ThrW];
        next.blank_time = word[16+:CycleW];
      end
      REG_DET_TIMING: begin
        next.merge_time = word[0+:CycleW];
        next.sense_timeout = word[16+:CycleW];
      end
      REG_DET_REF: begin
        next.ref_override = word[0+:VoltW];
        next.ref_sel_reg  = word[16];
      end
      REG_DET_LOAD_LINE: begin
        next.offset = word[0+:OffsetW];
        next.rll = word[16+:RllW];
      end
      REG_DET_STALE: begin
        next.stale_current = word[0+:CurW];
        next.stuck_count   = word[16+:SatCountW];
      end
      default: next = cfg;
    endcase
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Throttle group
  // ---------------------------------------------------------------------------

  function automatic logic [RegW-1:0] thr_word(dpc_thr_cfg_t cfg, reg_e id);
    logic [RegW-1:0] word;
    word = '0;
    case (id)
      REG_THR_ACTION: begin
        for (int level = 0; level < NumLevels; level++) begin
          word[8*level+:LevelW] = cfg.action[level].level;
          word[8*level+2] = cfg.action[level].boost;
          word[8*level+3] = cfg.action[level].prochot;
        end
      end
      REG_THR_FAULT: begin
        word[0+:LevelW]  = cfg.blind_level;
        word[4+:LevelW]  = cfg.stale_level;
        word[8+:LevelW]  = cfg.pkg_trip_level;
        word[10]         = cfg.pkg_trip_prochot;
        word[12+:LevelW] = cfg.cur_trip_level;
        word[14]         = cfg.cur_trip_prochot;
      end
      REG_THR_TIMING: begin
        word[0+:CycleW]  = cfg.hold_time;
        word[16+:CycleW] = cfg.release_time;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic dpc_thr_cfg_t thr_set(dpc_thr_cfg_t cfg, reg_e id, logic [RegW-1:0] word);
    dpc_thr_cfg_t next;
    next = cfg;
    case (id)
      REG_THR_ACTION: begin
        for (int level = 0; level < NumLevels; level++) begin
          next.action[level].level   = word[8*level+:LevelW];
          next.action[level].boost   = word[8*level+2];
          next.action[level].prochot = word[8*level+3];
        end
      end
      REG_THR_FAULT: begin
        next.blind_level      = word[0+:LevelW];
        next.stale_level      = word[4+:LevelW];
        next.pkg_trip_level   = word[8+:LevelW];
        next.pkg_trip_prochot = word[10];
        next.cur_trip_level   = word[12+:LevelW];
        next.cur_trip_prochot = word[14];
      end
      REG_THR_TIMING: begin
        next.hold_time    = word[0+:CycleW];
        next.release_time = word[16+:CycleW];
      end
      default: next = cfg;
    endcase
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Meter settings of one domain
  // ---------------------------------------------------------------------------

  function automatic logic [RegW-1:0] pwr_word(dpc_pwr_cfg_t cfg, reg_e id);
    logic [RegW-1:0] word;
    word = '0;
    case (id)
      REG_PWR_VOLT_CORR: begin
        word[0+:OffsetW] = cfg.volt_offset;
        word[16+:GainW]  = cfg.volt_gain;
      end
      REG_PWR_CUR_CORR: begin
        word[0+:OffsetW] = cfg.cur_offset;
        word[16+:GainW]  = cfg.cur_gain;
      end
      REG_PWR_PEAK: word[0+:CurW] = cfg.peak_current;
      REG_PWR_CTRL: begin
        word[0+:CycleW] = cfg.telem_timeout;
        word[16+:AvgKW] = cfg.cur_avg_k;
      end
      REG_PWR_STALE: word[0+:PowW] = cfg.stale_power;
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic dpc_pwr_cfg_t pwr_set(dpc_pwr_cfg_t cfg, reg_e id, logic [RegW-1:0] word);
    dpc_pwr_cfg_t next;
    next = cfg;
    case (id)
      REG_PWR_VOLT_CORR: begin
        next.volt_offset = word[0+:OffsetW];
        next.volt_gain   = word[16+:GainW];
      end
      REG_PWR_CUR_CORR: begin
        next.cur_offset = word[0+:OffsetW];
        next.cur_gain   = word[16+:GainW];
      end
      REG_PWR_PEAK:  next.peak_current = word[0+:CurW];
      REG_PWR_CTRL: begin
        next.telem_timeout = word[0+:CycleW];
        next.cur_avg_k     = word[16+:AvgKW];
      end
      REG_PWR_STALE: next.stale_power = word[0+:PowW];
      default:       next = cfg;
    endcase
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Limiter group of one domain
  // ---------------------------------------------------------------------------

  function automatic logic [RegW-1:0] lim_dom_word(dpc_lim_dom_cfg_t cfg, reg_e id);
    logic [RegW-1:0] word;
    word = '0;
    case (id)
      REG_LIM_CUR_LIMIT: begin
        word[0+:CurW]    = cfg.cur_limit;
        word[16+:ShiftW] = cfg.cur_gains.err_shift;
      end
      REG_LIM_CUR_GAINS: word = gains_word(cfg.cur_gains.kp, cfg.cur_gains.ki);
      REG_LIM_CAPS: begin
        word[0+:CapW]  = cfg.sw_max;
        word[8+:CapW]  = cfg.failsafe_cap;
        word[16+:CapW] = cfg.cap_floor;
      end
      default: word = '0;
    endcase
    return word;
  endfunction

  function automatic dpc_lim_dom_cfg_t lim_dom_set(dpc_lim_dom_cfg_t cfg, reg_e id,
                                                   logic [RegW-1:0] word);
    dpc_lim_dom_cfg_t next;
    next = cfg;
    case (id)
      REG_LIM_CUR_LIMIT: begin
        next.cur_limit = word[0+:CurW];
        next.cur_gains.err_shift = word[16+:ShiftW];
      end
      REG_LIM_CUR_GAINS: begin
        next.cur_gains.kp = word[0+:CoefW];
        next.cur_gains.ki = word[16+:CoefW];
      end
      REG_LIM_CAPS: begin
        next.sw_max       = word[0+:CapW];
        next.failsafe_cap = word[8+:CapW];
        next.cap_floor    = word[16+:CapW];
      end
      default: next = cfg;
    endcase
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------

  function automatic dpc_glb_cfg_t glb_reset();
    dpc_glb_cfg_t cfg;
    cfg = '0;
    cfg = glb_set(cfg, REG_CTRL, ResetCtrl);
    cfg = glb_set(cfg, REG_TICK, ResetTick);
    cfg = glb_set(cfg, REG_PROCHOT_MIN, ResetProchotMin);
    return cfg;
  endfunction

  function automatic dpc_pkg_cfg_t pkg_reset();
    dpc_pkg_cfg_t cfg;
    cfg = '0;
    cfg = pkg_set(cfg, REG_PKG_PEAK_POWER, ResetPkgPeakPower);
    cfg = pkg_set(cfg, REG_PKG_AVG_K, ResetPkgAvgK);
    return cfg;
  endfunction

  function automatic dpc_lim_pkg_cfg_t lim_pkg_reset();
    dpc_lim_pkg_cfg_t cfg;
    cfg = '0;
    cfg = lim_pkg_set(cfg, REG_LIM_LONG_LIMIT, ResetLimLongLimit);
    cfg = lim_pkg_set(cfg, REG_LIM_LONG_GAINS, ResetLimLongGains);
    cfg = lim_pkg_set(cfg, REG_LIM_SHORT_LIMIT, ResetLimShortLimit);
    cfg = lim_pkg_set(cfg, REG_LIM_SHORT_GAINS, ResetLimShortGains);
    cfg = lim_pkg_set(cfg, REG_LIM_ERR_SHIFT, ResetLimErrShift);
    cfg = lim_pkg_set(cfg, REG_LIM_CTL, ResetLimCtl);
    return cfg;
  endfunction

  function automatic dpc_det_cfg_t det_reset();
    dpc_det_cfg_t cfg;
    cfg = '0;
    cfg = det_set(cfg, REG_DET_LEVEL1, ResetDetLevel1);
    cfg = det_set(cfg, REG_DET_LEVEL2, ResetDetLevel2);
    cfg = det_set(cfg, REG_DET_LEVEL3, ResetDetLevel3);
    cfg = det_set(cfg, REG_DET_SLOPE, ResetDetSlope);
    cfg = det_set(cfg, REG_DET_BLANK, ResetDetBlank);
    cfg = det_set(cfg, REG_DET_TIMING, ResetDetTiming);
    cfg = det_set(cfg, REG_DET_REF, ResetDetRef);
    cfg = det_set(cfg, REG_DET_LOAD_LINE, ResetDetLoadLine);
    cfg = det_set(cfg, REG_DET_STALE, ResetDetStale);
    return cfg;
  endfunction

  function automatic dpc_thr_cfg_t thr_reset();
    dpc_thr_cfg_t cfg;
    cfg = '0;
    cfg = thr_set(cfg, REG_THR_ACTION, ResetThrAction);
    cfg = thr_set(cfg, REG_THR_FAULT, ResetThrFault);
    cfg = thr_set(cfg, REG_THR_TIMING, ResetThrTiming);
    return cfg;
  endfunction

  function automatic dpc_pwr_cfg_t pwr_reset();
    dpc_pwr_cfg_t cfg;
    cfg = '0;
    cfg = pwr_set(cfg, REG_PWR_VOLT_CORR, ResetPwrVoltCorr);
    cfg = pwr_set(cfg, REG_PWR_CUR_CORR, ResetPwrCurCorr);
    cfg = pwr_set(cfg, REG_PWR_PEAK, ResetPwrPeak);
    cfg = pwr_set(cfg, REG_PWR_CTRL, ResetPwrCtrl);
    cfg = pwr_set(cfg, REG_PWR_STALE, ResetPwrStale);
    return cfg;
  endfunction

  function automatic dpc_lim_dom_cfg_t lim_dom_reset();
    dpc_lim_dom_cfg_t cfg;
    cfg = '0;
    cfg = lim_dom_set(cfg, REG_LIM_CUR_LIMIT, ResetLimCurLimit);
    cfg = lim_dom_set(cfg, REG_LIM_CUR_GAINS, ResetLimCurGains);
    cfg = lim_dom_set(cfg, REG_LIM_CAPS, ResetLimCaps);
    return cfg;
  endfunction

  localparam dpc_glb_cfg_t GlbReset = glb_reset();
  localparam dpc_pkg_cfg_t PkgReset = pkg_reset();
  localparam dpc_lim_pkg_cfg_t LimPkgReset = lim_pkg_reset();
  localparam dpc_det_cfg_t DetReset = det_reset();
  localparam dpc_thr_cfg_t ThrReset = thr_reset();
  localparam dpc_pwr_cfg_t PwrReset = pwr_reset();
  localparam dpc_lim_dom_cfg_t LimDomReset = lim_dom_reset();
  localparam logic [LevelW-1:0] ThrForceReset = ResetThrForce[LevelW-1:0];

endpackage
