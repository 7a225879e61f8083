// Register layouts

package mrt_regs_layout_pkg;

  import mrt_pkg::*;
  import mrt_reg_pkg::*;

  localparam int unsigned RegW = ApbDataW;
  localparam int unsigned RegBytes = RegW / 8;
  localparam int unsigned InsLanes = 4;

  // Register selection
  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_CTRL,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_VBOOT,
    REG_VID_TARGET,
    REG_REF_CFG,
    REG_REF_STATUS,
    REG_PID_KP,
    REG_PID_KI,
    REG_PID_KD,
    REG_PID_INT_LIMIT,
    REG_BOOST_CFG,
    REG_RAMP1_CFG,
    REG_RAMP2_CFG,
    REG_RAMP2_FLOOR,
    REG_TSW,
    REG_PULSE_CFG,
    REG_PHASE_EN,
    REG_INS_OFFSET_LO,
    REG_INS_OFFSET_HI,
    REG_TON_STATUS,
    REG_OV_CFG,
    REG_UV_CFG,
    REG_OC_PHASE_CFG,
    REG_OC_TOTAL_CFG,
    REG_OT_CFG,
    REG_HICCUP_CFG,
    REG_SHED_CFG,
    REG_SHED_DWELL,
    REG_ISNS_CAL,
    REG_SHARE_CFG,
    REG_ILIM_CFG,
    REG_CAL_CTRL,
    REG_CAL_STATUS,
    REG_CAL_RESULT,
    REG_CAL_CFG,
    REG_CAL_TARGET,
    REG_CAL_LIMITS,
    REG_CAL_TABLE,
    REG_CAL_COUNT,
    REG_LOG_STATUS,
    REG_LOG_TIME,
    REG_LOG_ENTRY,
    REG_LOG_POP,
    REG_PHASE_STATE,
    REG_TEL_PHASE,
    REG_TEL_TOTAL,
    REG_TEL_VIN,
    REG_TEL_TEMP,
    REG_TEL_PEAK_CLR,
    REG_COUNT
  } reg_e;

  localparam int unsigned NumRegs = 32'(REG_COUNT);

  // Decoded access, index selects the word of an array register
  typedef struct packed {
    reg_e                id;
    logic [LineIdxW-1:0] index;
  } reg_sel_t;

  // Shadow groups
  typedef struct packed {
    logic limits;
    logic isense;
    logic timing;
    logic loop;
  } shadow_group_t;

  // ---------------------------------------------------------------------------
  // Identity, control and status
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [28:0] reserved;
    logic        fault_clear;
    logic        commit;
    logic        rail_en;
  } reg_ctrl_t;

  typedef struct packed {
    logic [18:0]            reserved;
    logic                   boost_armed;
    logic [FaultCountW-1:0] hiccup_count;
    logic                   cal_done;
    logic                   alert;
    logic                   boost;
    logic                   commit_pending;
    logic                   pgood;
    rail_state_e            rail_state;
  } reg_status_t;

  // IRQ_STATUS and IRQ_ENABLE
  typedef struct packed {
    logic [25:0] reserved;
    logic        log_drop;
    logic        cal_done;
    logic        commit_done;
    logic        pgood_fall;
    logic        pgood_rise;
    logic        fault;
  } reg_irq_t;

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------

  // VBOOT and VID_TARGET
  typedef struct packed {
    logic [19:0]     reserved;
    logic [RefW-1:0] code;
  } reg_ref_code_t;

  typedef struct packed {
    logic [6:0] reserved;
    logic [8:0] tick_div;
    logic [7:0] slew_step;
    logic [7:0] ss_step;
  } reg_ref_cfg_t;

  typedef struct packed {
    logic [13:0]     reserved_31_18;
    logic            ss_done;
    logic            ramping;
    logic [3:0]      reserved_15_12;
    logic [RefW-1:0] code;
  } reg_ref_status_t;

  // ---------------------------------------------------------------------------
  // Loop group
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [15:0]      reserved;
    logic [CoefW-1:0] kp;
  } reg_pid_kp_t;

  typedef struct packed {
    logic [15:0]      reserved;
    logic [CoefW-1:0] ki;
  } reg_pid_ki_t;

  typedef struct packed {
    logic [15:0]      reserved;
    logic [CoefW-1:0] kd;
  } reg_pid_kd_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [15:0] limit;
  } reg_pid_int_limit_t;

  typedef struct packed {
    logic            en;
    logic [5:0]      reserved_30_25;
    logic [ErrW-2:0] off;
    logic [6:0]      settle;
    logic [ErrW-2:0] on;
  } reg_boost_cfg_t;

  typedef struct packed {
    logic [11:0] reserved;
    logic [3:0]  leak;
    logic [15:0] gain;
  } reg_ramp1_cfg_t;

  typedef struct packed {
    logic [15:0]        slope;
    logic signed [15:0] start;
  } reg_ramp2_cfg_t;

  typedef struct packed {
    logic [15:0]        reserved;
    logic signed [15:0] floor;
  } reg_ramp2_floor_t;

  // ---------------------------------------------------------------------------
  // Timing group
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [15:0]     reserved;
    logic [TswW-1:0] period;
  } reg_tsw_t;

  typedef struct packed {
    logic [6:0]         reserved_31_25;
    logic [CoarseW-1:0] min_on;
    logic [7:0]         reserved_15_8;
    logic [MinOffW-1:0] min_off;
  } reg_pulse_cfg_t;

  typedef struct packed {
    logic [23:0]          reserved;
    logic [NumPhases-1:0] mask;
  } reg_phase_en_t;

  // One byte of INS_OFFSET_LO or INS_OFFSET_HI
  typedef struct packed {
    logic [2:0]      reserved;
    logic [InsW-1:0] offset;
  } ins_lane_t;

  typedef struct packed {ins_lane_t [InsLanes-1:0] lane;} reg_ins_offset_t;

  typedef struct packed {
    logic [3:0]      reserved_31_28;
    logic [VinW-1:0] vin_avg;
    logic [2:0]      reserved_15_13;
    logic [TonW-1:0] base_ton;
  } reg_ton_status_t;

  // ---------------------------------------------------------------------------
  // Limits group
  // ---------------------------------------------------------------------------

  // OV_CFG and UV_CFG
  typedef struct packed {
    logic [5:0]      reserved_31_26;
    response_e       response;
    logic [3:0]      reserved_23_20;
    logic [3:0]      count;
    logic [6:0]      reserved_15_9;
    logic [ErrW-2:0] threshold;
  } reg_voltage_cfg_t;

  typedef struct packed {
    logic [5:0]      reserved_31_26;
    response_e       response;
    logic [3:0]      reserved_23_20;
    logic [3:0]      count;
    logic [3:0]      reserved_15_12;
    logic [CurW-1:0] limit;
  } reg_oc_phase_cfg_t;

  typedef struct packed {
    logic [5:0]      reserved_31_26;
    response_e       response;
    logic [3:0]      reserved_23_20;
    logic [3:0]      count;
    logic [TotW-1:0] limit;
  } reg_oc_total_cfg_t;

  typedef struct packed {
    logic [5:0]       reserved;
    response_e        response;
    logic [TempW-1:0] hysteresis;
    logic [TempW-1:0] limit;
  } reg_ot_cfg_t;

  typedef struct packed {
    logic [11:0]            reserved;
    logic [FaultCountW-1:0] max;
    logic [UsW-1:0]         wait_us;
  } reg_hiccup_cfg_t;

  typedef struct packed {
    logic [TotW-1:0] add_threshold;
    logic [TotW-1:0] shed_threshold;
  } reg_shed_cfg_t;

  typedef struct packed {
    logic [6:0]         reserved_31_25;
    logic               en;
    logic [3:0]         reserved_23_20;
    logic [PhaseIdxW:0] min_phases;
    logic [UsW-1:0]     dwell_us;
  } reg_shed_dwell_t;

  typedef struct packed {
    logic                 en;
    logic [RegW-CurW-2:0] reserved_30_12;
    logic [CurW-1:0]      limit;
  } reg_ilim_cfg_t;

  // ---------------------------------------------------------------------------
  // Current-sense group
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [3:0]       reserved_31_28;
    logic [GainW-1:0] gain;
    logic [5:0]       reserved_15_10;
    logic [IsnsW-1:0] offset;
  } reg_isns_cal_t;

  typedef struct packed {
    logic [11:0]     reserved_31_20;
    logic [3:0]      filter;
    logic [2:0]      reserved_15_13;
    logic [BalW-2:0] clamp;
    logic [7:0]      gain;
  } reg_share_cfg_t;

  // ---------------------------------------------------------------------------
  // Calibration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [14:0]         reserved_31_17;
    logic                start;
    logic [6:0]          reserved_15_9;
    logic [NumLines-1:0] phases;
  } reg_cal_ctrl_t;

  typedef struct packed {
    logic [6:0]          reserved_31_25;
    logic [NumLines-1:0] skipped;
    logic                done;
    logic [5:0]          reserved_14_9;
    logic [NumLines-1:0] busy;
  } reg_cal_status_t;

  typedef struct packed {
    logic [6:0]          reserved_31_25;
    logic [NumLines-1:0] failed;
    logic [6:0]          reserved_15_9;
    logic [NumLines-1:0] passed;
  } reg_cal_result_t;

  typedef struct packed {
    logic [1:0]       reserved_31_30;
    logic [TrimW-1:0] drift_bound;
    logic [7:0]       track_threshold;
    logic [3:0]       reserved_15_12;
    logic [3:0]       glitch_tol;
    logic [7:0]       stall_limit;
  } reg_cal_cfg_t;

  typedef struct packed {
    logic [7:0]        reserved_31_24;
    logic [7:0]        bracket_limit;
    logic [2:0]        reserved_15_13;
    logic [CountW-1:0] target;
  } reg_cal_target_t;

  typedef struct packed {
    logic [2:0]        reserved_31_29;
    logic [CountW-1:0] max_count;
    logic [2:0]        reserved_15_13;
    logic [CountW-1:0] min_count;
  } reg_cal_limits_t;

  typedef struct packed {
    logic [13:0]       reserved_31_18;
    logic              gave_up;
    logic              passed;
    logic [1:0]        reserved_15_14;
    logic [RetryW-1:0] retries;
    cause_e            cause;
    logic [1:0]        reserved_7_6;
    logic [TrimW-1:0]  code;
  } reg_cal_table_t;

  typedef struct packed {
    logic [2:0]        reserved_31_29;
    logic [CountW-1:0] count_k1;
    logic [2:0]        reserved_15_13;
    logic [CountW-1:0] count_k;
  } reg_cal_count_t;

  // ---------------------------------------------------------------------------
  // Cause log
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [15:0]          reserved_31_16;
    logic [DropW-1:0]     dropped;
    logic [2:0]           reserved_7_5;
    logic [LogLevelW-1:0] level;
  } reg_log_status_t;

  typedef struct packed {
    logic                valid;
    logic [6:0]          reserved_30_24;
    logic [RepeatW-1:0]  repeats;
    logic                reserved_15;
    action_e             action;
    cause_e              cause;
    logic [LineIdxW-1:0] index;
    logic [1:0]          reserved_3_2;
    source_e             source;
  } reg_log_entry_t;

  // LOG_POP and TEL_PEAK_CLR
  typedef struct packed {
    logic [30:0] reserved;
    logic        strobe;
  } reg_strobe_t;

  // ---------------------------------------------------------------------------
  // Phase state and telemetry
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [NumPhases-1:0] calibrating;
    logic [NumPhases-1:0] ready;
    logic [NumPhases-1:0] fine;
    logic [NumPhases-1:0] active;
  } reg_phase_state_t;

  typedef struct packed {
    logic [3:0]      reserved_31_28;
    logic [CurW-1:0] peak;
    logic [3:0]      reserved_15_12;
    logic [CurW-1:0] current;
  } reg_tel_phase_t;

  typedef struct packed {
    logic [TotW-1:0] peak;
    logic [TotW-1:0] current;
  } reg_tel_total_t;

  typedef struct packed {
    logic [19:0]     reserved;
    logic [VinW-1:0] vin;
  } reg_tel_vin_t;

  typedef struct packed {
    logic [3:0]       reserved_31_28;
    logic [TempW-1:0] peak;
    logic [3:0]       reserved_15_12;
    logic [TempW-1:0] temp;
  } reg_tel_temp_t;

  // ---------------------------------------------------------------------------
  // Stored registers by group
  // ---------------------------------------------------------------------------

  typedef struct packed {
    reg_ref_code_t vboot;
    reg_ref_code_t vid_target;
    reg_ref_cfg_t  ref_cfg;
  } ref_regs_t;

  typedef struct packed {
    reg_pid_kp_t        pid_kp;
    reg_pid_ki_t        pid_ki;
    reg_pid_kd_t        pid_kd;
    reg_pid_int_limit_t pid_int_limit;
    reg_boost_cfg_t     boost_cfg;
    reg_ramp1_cfg_t     ramp1_cfg;
    reg_ramp2_cfg_t     ramp2_cfg;
    reg_ramp2_floor_t   ramp2_floor;
  } loop_regs_t;

  typedef struct packed {
    reg_tsw_t        tsw;
    reg_pulse_cfg_t  pulse_cfg;
    reg_phase_en_t   phase_en;
    reg_ins_offset_t ins_offset_lo;
    reg_ins_offset_t ins_offset_hi;
  } timing_regs_t;

  typedef struct packed {
    reg_voltage_cfg_t  ov_cfg;
    reg_voltage_cfg_t  uv_cfg;
    reg_oc_phase_cfg_t oc_phase_cfg;
    reg_oc_total_cfg_t oc_total_cfg;
    reg_ot_cfg_t       ot_cfg;
    reg_hiccup_cfg_t   hiccup_cfg;
    reg_shed_cfg_t     shed_cfg;
    reg_shed_dwell_t   shed_dwell;
    reg_ilim_cfg_t     ilim_cfg;
  } limit_regs_t;

  typedef struct packed {
    reg_isns_cal_t [NumPhases-1:0] isns_cal;
    reg_share_cfg_t                share_cfg;
  } isense_regs_t;

  typedef struct packed {
    reg_cal_cfg_t    cal_cfg;
    reg_cal_target_t cal_target;
    reg_cal_limits_t cal_limits;
  } cal_regs_t;

  // ---------------------------------------------------------------------------
  // Writable fields
  // ---------------------------------------------------------------------------

  // Stored bits, command bits are separate
  localparam reg_ctrl_t CtrlFields = '{rail_en: 1'b1, default: '0};
  localparam reg_ctrl_t CtrlCommit = '{commit: 1'b1, default: '0};
  localparam reg_ctrl_t CtrlFaultClear = '{fault_clear: 1'b1, default: '0};
  localparam reg_irq_t IrqFields = '{
      log_drop: 1'b1,
      cal_done: 1'b1,
      commit_done: 1'b1,
      pgood_fall: 1'b1,
      pgood_rise: 1'b1,
      fault: 1'b1,
      default: '0
  };
  localparam reg_ref_code_t RefCodeFields = '{code: '1, default: '0};
  localparam reg_ref_cfg_t RefCfgFields = '{
      tick_div: '1,
      slew_step: '1,
      ss_step: '1,
      default: '0
  };
  localparam reg_pid_kp_t PidKpFields = '{kp: '1, default: '0};
  localparam reg_pid_ki_t PidKiFields = '{ki: '1, default: '0};
  localparam reg_pid_kd_t PidKdFields = '{kd: '1, default: '0};
  localparam reg_pid_int_limit_t PidIntLimitFields = '{limit: '1, default: '0};
  localparam reg_boost_cfg_t BoostCfgFields = '{reserved_30_25: '0, default: '1};
  localparam reg_ramp1_cfg_t Ramp1CfgFields = '{leak: '1, gain: '1, default: '0};
  localparam reg_ramp2_cfg_t Ramp2CfgFields = '{slope: '1, start: '1};
  localparam reg_ramp2_floor_t Ramp2FloorFields = '{floor: '1, default: '0};
  localparam reg_tsw_t TswFields = '{period: '1, default: '0};
  localparam reg_pulse_cfg_t PulseCfgFields = '{min_on: '1, min_off: '1, default: '0};
  localparam reg_phase_en_t PhaseEnFields = '{mask: '1, default: '0};
  localparam ins_lane_t InsLaneFields = '{offset: '1, default: '0};
  localparam reg_ins_offset_t InsOffsetFields = '{lane: {InsLanes{InsLaneFields}}};
  localparam reg_voltage_cfg_t VoltageCfgFields = '{
      response: response_e'('1),
      count: '1,
      threshold: '1,
      default: '0
  };
  localparam reg_oc_phase_cfg_t OcPhaseCfgFields = '{
      response: response_e'('1),
      count: '1,
      limit: '1,
      default: '0
  };
  localparam reg_oc_total_cfg_t OcTotalCfgFields = '{
      response: response_e'('1),
      count: '1,
      limit: '1,
      default: '0
  };
  localparam reg_ot_cfg_t OtCfgFields = '{
      response: response_e'('1),
      hysteresis: '1,
      limit: '1,
      default: '0
  };
  localparam reg_hiccup_cfg_t HiccupCfgFields = '{max: '1, wait_us: '1, default: '0};
  localparam reg_shed_cfg_t ShedCfgFields = '{add_threshold: '1, shed_threshold: '1};
  localparam reg_shed_dwell_t ShedDwellFields = '{
      en: 1'b1,
      min_phases: '1,
      dwell_us: '1,
      default: '0
  };
  localparam reg_ilim_cfg_t IlimCfgFields = '{en: 1'b1, limit: '1, default: '0};
  localparam reg_isns_cal_t IsnsCalFields = '{gain: '1, offset: '1, default: '0};
  localparam reg_share_cfg_t ShareCfgFields = '{filter: '1, clamp: '1, gain: '1, default: '0};
  localparam reg_cal_ctrl_t CalCtrlFields = '{phases: '1, default: '0};
  localparam reg_cal_ctrl_t CalCtrlStart = '{start: 1'b1, default: '0};
  localparam reg_cal_cfg_t CalCfgFields = '{
      drift_bound: '1,
      track_threshold: '1,
      glitch_tol: '1,
      stall_limit: '1,
      default: '0
  };
  localparam reg_cal_target_t CalTargetFields = '{bracket_limit: '1, target: '1, default: '0};
  localparam reg_cal_limits_t CalLimitsFields = '{max_count: '1, min_count: '1, default: '0};
  localparam reg_strobe_t StrobeBit = '{strobe: 1'b1, default: '0};

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------

  localparam reg_ref_code_t VbootReset = '{code: RefW'(1600), default: '0};
  localparam reg_ref_code_t VidTargetReset = '{code: RefW'(1600), default: '0};
  localparam reg_ref_cfg_t RefCfgReset = '{
      tick_div: 9'd399,
      slew_step: 8'd20,
      ss_step: 8'd10,
      default: '0
  };
  localparam ref_regs_t RefRegsReset = '{
      vboot: VbootReset,
      vid_target: VidTargetReset,
      ref_cfg: RefCfgReset
  };

  localparam reg_pid_kp_t PidKpReset = '{kp: CoefW'(1024), default: '0};
  localparam reg_pid_ki_t PidKiReset = '{ki: CoefW'(4), default: '0};
  localparam reg_pid_kd_t PidKdReset = '{kd: CoefW'(0), default: '0};
  localparam reg_pid_int_limit_t PidIntLimitReset = '{limit: 16'd4096, default: '0};
  localparam reg_boost_cfg_t BoostCfgReset = '{
      en: 1'b1,
      off: (ErrW - 1)'(60),
      on: (ErrW - 1)'(100),
      default: '0
  };
  localparam reg_ramp1_cfg_t Ramp1CfgReset = '{leak: 4'd10, gain: 16'd21, default: '0};
  localparam reg_ramp2_cfg_t Ramp2CfgReset = '{slope: 16'd128, start: 16'sd40};
  localparam reg_ramp2_floor_t Ramp2FloorReset = '{floor: -16'sd40, default: '0};
  localparam loop_regs_t LoopRegsReset = '{
      pid_kp: PidKpReset,
      pid_ki: PidKiReset,
      pid_kd: PidKdReset,
      pid_int_limit: PidIntLimitReset,
      boost_cfg: BoostCfgReset,
      ramp1_cfg: Ramp1CfgReset,
      ramp2_cfg: Ramp2CfgReset,
      ramp2_floor: Ramp2FloorReset
  };

  localparam reg_tsw_t TswReset = '{period: TswW'(21333), default: '0};
  localparam reg_pulse_cfg_t PulseCfgReset = '{
      min_on: CoarseW'(8),
      min_off: MinOffW'(20),
      default: '0
  };
  localparam reg_phase_en_t PhaseEnReset = '{mask: '1, default: '0};
  localparam reg_ins_offset_t InsOffsetReset = '0;
  localparam timing_regs_t TimingRegsReset = '{
      tsw: TswReset,
      pulse_cfg: PulseCfgReset,
      phase_en: PhaseEnReset,
      ins_offset_lo: InsOffsetReset,
      ins_offset_hi: InsOffsetReset
  };

  localparam reg_voltage_cfg_t OvCfgReset = '{
      response: RESP_LATCH,
      count: 4'd4,
      threshold: (ErrW - 1)'(200),
      default: '0
  };
  localparam reg_voltage_cfg_t UvCfgReset = '{
      response: RESP_HICCUP,
      count: 4'd4,
      threshold: (ErrW - 1)'(200),
      default: '0
  };
  localparam reg_oc_phase_cfg_t OcPhaseCfgReset = '{
      response: RESP_HICCUP,
      count: 4'd8,
      limit: CurW'(400),
      default: '0
  };
  localparam reg_oc_total_cfg_t OcTotalCfgReset = '{
      response: RESP_HICCUP,
      count: 4'd8,
      limit: TotW'(3000),
      default: '0
  };
  localparam reg_ot_cfg_t OtCfgReset = '{
      response: RESP_SHUTDOWN,
      hysteresis: TempW'(80),
      limit: TempW'(960),
      default: '0
  };
  localparam reg_hiccup_cfg_t HiccupCfgReset = '{
      max: FaultCountW'(3),
      wait_us: UsW'(200),
      default: '0
  };
  localparam reg_shed_cfg_t ShedCfgReset = '{
      add_threshold: TotW'(100),
      shed_threshold: TotW'(50)
  };
  localparam reg_shed_dwell_t ShedDwellReset = '{
      en: 1'b0,
      min_phases: (PhaseIdxW + 1)'(2),
      dwell_us: UsW'(50),
      default: '0
  };
  localparam reg_ilim_cfg_t IlimCfgReset = '{en: 1'b0, limit: CurW'(250), default: '0};
  localparam limit_regs_t LimitRegsReset = '{
      ov_cfg: OvCfgReset,
      uv_cfg: UvCfgReset,
      oc_phase_cfg: OcPhaseCfgReset,
      oc_total_cfg: OcTotalCfgReset,
      ot_cfg: OtCfgReset,
      hiccup_cfg: HiccupCfgReset,
      shed_cfg: ShedCfgReset,
      shed_dwell: ShedDwellReset,
      ilim_cfg: IlimCfgReset
  };

  localparam reg_isns_cal_t IsnsCalReset = '{
      gain: GainW'(2048),
      offset: IsnsW'(128),
      default: '0
  };
  localparam reg_share_cfg_t ShareCfgReset = '{
      filter: 4'd6,
      clamp: (BalW - 1)'(8),
      gain: 8'd16,
      default: '0
  };
  localparam isense_regs_t IsenseRegsReset = '{
      isns_cal: {NumPhases{IsnsCalReset}},
      share_cfg: ShareCfgReset
  };

  localparam reg_cal_cfg_t CalCfgReset = '{
      drift_bound: TrimW'(8),
      track_threshold: 8'd16,
      glitch_tol: 4'd4,
      stall_limit: 8'd64,
      default: '0
  };
  localparam reg_cal_target_t CalTargetReset = '{
      bracket_limit: 8'd24,
      target: CountW'(2048),
      default: '0
  };
  localparam reg_cal_limits_t CalLimitsReset = '{
      max_count: CountW'(4096),
      min_count: CountW'(1024),
      default: '0
  };
  localparam cal_regs_t CalRegsReset = '{
      cal_cfg: CalCfgReset,
      cal_target: CalTargetReset,
      cal_limits: CalLimitsReset
  };

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------

  // Last word of each array register
  localparam logic [RegAddrW-1:0] PhaseArraySpan = RegAddrW'(RegBytes * (NumPhases - 1));
  localparam logic [RegAddrW-1:0] LineArraySpan = RegAddrW'(RegBytes * (NumLines - 1));
  localparam logic [RegAddrW-1:0] IsnsCalLast = AddrIsnsCal0 + PhaseArraySpan;
  localparam logic [RegAddrW-1:0] CalTableLast = AddrCalTable0 + LineArraySpan;
  localparam logic [RegAddrW-1:0] CalCountLast = AddrCalCount0 + LineArraySpan;
  localparam logic [RegAddrW-1:0] TelPhaseLast = AddrTelPhase0 + PhaseArraySpan;

  // Word index within an array that starts at base
  function automatic logic [LineIdxW-1:0] array_index(logic [RegAddrW-1:0] word,
                                                      logic [RegAddrW-1:0] base);
    return LineIdxW'((word - base) >> 2);
  endfunction

  // Register at a word address, REG_NONE outside the map
  function automatic reg_sel_t reg_decode(logic [RegAddrW-1:0] word);
    reg_sel_t sel;
    sel.id = REG_NONE;
    sel.index = '0;
    case (word)
      AddrId: sel.id = REG_ID;
      AddrCtrl: sel.id = REG_CTRL;
      AddrStatus: sel.id = REG_STATUS;
      AddrIrqStatus: sel.id = REG_IRQ_STATUS;
      AddrIrqEnable: sel.id = REG_IRQ_ENABLE;
      AddrVboot: sel.id = REG_VBOOT;
      AddrVidTarget: sel.id = REG_VID_TARGET;
      AddrRefCfg: sel.id = REG_REF_CFG;
      AddrRefStatus: sel.id = REG_REF_STATUS;
      AddrPidKp: sel.id = REG_PID_KP;
      AddrPidKi: sel.id = REG_PID_KI;
      AddrPidKd: sel.id = REG_PID_KD;
      AddrPidIntLimit: sel.id = REG_PID_INT_LIMIT;
      AddrBoostCfg: sel.id = REG_BOOST_CFG;
      AddrRamp1Cfg: sel.id = REG_RAMP1_CFG;
      AddrRamp2Cfg: sel.id = REG_RAMP2_CFG;
      AddrRamp2Floor: sel.id = REG_RAMP2_FLOOR;
      AddrTsw: sel.id = REG_TSW;
      AddrPulseCfg: sel.id = REG_PULSE_CFG;
      AddrPhaseEn: sel.id = REG_PHASE_EN;
      AddrInsOffsetLo: sel.id = REG_INS_OFFSET_LO;
      AddrInsOffsetHi: sel.id = REG_INS_OFFSET_HI;
      AddrTonStatus: sel.id = REG_TON_STATUS;
      AddrOvCfg: sel.id = REG_OV_CFG;
      AddrUvCfg: sel.id = REG_UV_CFG;
      AddrOcPhaseCfg: sel.id = REG_OC_PHASE_CFG;
      AddrOcTotalCfg: sel.id = REG_OC_TOTAL_CFG;
      AddrOtCfg: sel.id = REG_OT_CFG;
      AddrHiccupCfg: sel.id = REG_HICCUP_CFG;
      AddrShedCfg: sel.id = REG_SHED_CFG;
      AddrShedDwell: sel.id = REG_SHED_DWELL;
      AddrShareCfg: sel.id = REG_SHARE_CFG;
      AddrIlimCfg: sel.id = REG_ILIM_CFG;
      AddrCalCtrl: sel.id = REG_CAL_CTRL;
      AddrCalStatus: sel.id = REG_CAL_STATUS;
      AddrCalResult: sel.id = REG_CAL_RESULT;
      AddrCalCfg: sel.id = REG_CAL_CFG;
      AddrCalTarget: sel.id = REG_CAL_TARGET;
      AddrCalLimits: sel.id = REG_CAL_LIMITS;
      AddrLogStatus: sel.id = REG_LOG_STATUS;
      AddrLogTime: sel.id = REG_LOG_TIME;
      AddrLogEntry: sel.id = REG_LOG_ENTRY;
      AddrLogPop: sel.id = REG_LOG_POP;
      AddrPhaseState: sel.id = REG_PHASE_STATE;
      AddrTelTotal: sel.id = REG_TEL_TOTAL;
      AddrTelVin: sel.id = REG_TEL_VIN;
      AddrTelTemp: sel.id = REG_TEL_TEMP;
      AddrTelPeakClr: sel.id = REG_TEL_PEAK_CLR;
      default: begin
        if (word >= AddrIsnsCal0 && word <= IsnsCalLast) begin
          sel.id = REG_ISNS_CAL;
          sel.index = array_index(word, AddrIsnsCal0);
        end else if (word >= AddrCalTable0 && word <= CalTableLast) begin
          sel.id = REG_CAL_TABLE;
          sel.index = array_index(word, AddrCalTable0);
        end else if (word >= AddrCalCount0 && word <= CalCountLast) begin
          sel.id = REG_CAL_COUNT;
          sel.index = array_index(word, AddrCalCount0);
        end else if (word >= AddrTelPhase0 && word <= TelPhaseLast) begin
          sel.id = REG_TEL_PHASE;
          sel.index = array_index(word, AddrTelPhase0);
        end
      end
    endcase
    return sel;
  endfunction

  // Registers that refuse writes
  function automatic logic reg_read_only(reg_e id);
    case (id)
      REG_ID,
      REG_STATUS,
      REG_REF_STATUS,
      REG_TON_STATUS,
      REG_CAL_STATUS,
      REG_CAL_RESULT,
      REG_CAL_TABLE,
      REG_CAL_COUNT,
      REG_LOG_STATUS,
      REG_LOG_TIME,
      REG_LOG_ENTRY,
      REG_PHASE_STATE,
      REG_TEL_PHASE,
      REG_TEL_TOTAL,
      REG_TEL_VIN,
      REG_TEL_TEMP:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Byte-lane write: lanes is the strobe mask, data is already masked by it
  function automatic logic [RegW-1:0] reg_merge(logic [RegW-1:0] old, logic [RegW-1:0] data,
                                                logic [RegW-1:0] lanes, logic [RegW-1:0] fields);
    return (old & ~(lanes & fields)) | (data & fields);
  endfunction

  // ---------------------------------------------------------------------------
  // Live configuration from stored registers
  // ---------------------------------------------------------------------------

  function automatic ref_cfg_t ref_view(ref_regs_t regs);
    ref_cfg_t cfg;
    cfg.vboot = regs.vboot.code;
    cfg.vid_target = regs.vid_target.code;
    cfg.ss_step = regs.ref_cfg.ss_step;
    cfg.slew_step = regs.ref_cfg.slew_step;
    cfg.tick_div = regs.ref_cfg.tick_div;
    return cfg;
  endfunction

  function automatic loop_cfg_t loop_view(loop_regs_t regs);
    loop_cfg_t cfg;
    cfg.kp = regs.pid_kp.kp;
    cfg.ki = regs.pid_ki.ki;
    cfg.kd = regs.pid_kd.kd;
    cfg.int_limit = regs.pid_int_limit.limit;
    cfg.boost_en = regs.boost_cfg.en;
    cfg.boost_on = regs.boost_cfg.on;
    cfg.boost_off = regs.boost_cfg.off;
    cfg.boost_settle = regs.boost_cfg.settle;
    cfg.ramp1_gain = regs.ramp1_cfg.gain;
    cfg.ramp1_leak = regs.ramp1_cfg.leak;
    cfg.ramp2_start = regs.ramp2_cfg.start;
    cfg.ramp2_slope = regs.ramp2_cfg.slope;
    cfg.ramp2_floor = regs.ramp2_floor.floor;
    return cfg;
  endfunction

  function automatic timing_cfg_t timing_view(timing_regs_t regs);
    timing_cfg_t cfg;
    cfg.tsw = regs.tsw.period;
    cfg.min_off = regs.pulse_cfg.min_off;
    cfg.min_on = regs.pulse_cfg.min_on;
    cfg.phase_en = regs.phase_en.mask;
    for (int lane = 0; lane < InsLanes; lane++) begin
      cfg.ins_offset[lane] = regs.ins_offset_lo.lane[lane].offset;
      cfg.ins_offset[lane+InsLanes] = regs.ins_offset_hi.lane[lane].offset;
    end
    return cfg;
  endfunction

  function automatic isense_cfg_t isense_view(isense_regs_t regs);
    isense_cfg_t cfg;
    for (int phase = 0; phase < NumPhases; phase++) begin
      cfg.offset[phase] = regs.isns_cal[phase].offset;
      cfg.gain[phase]   = regs.isns_cal[phase].gain;
    end
    cfg.share_gain   = regs.share_cfg.gain;
    cfg.share_clamp  = regs.share_cfg.clamp;
    cfg.filter_shift = regs.share_cfg.filter;
    return cfg;
  endfunction

  function automatic limit_cfg_t limit_view(limit_regs_t regs);
    limit_cfg_t cfg;
    cfg.ov_threshold = regs.ov_cfg.threshold;
    cfg.ov_count = regs.ov_cfg.count;
    cfg.ov_response = regs.ov_cfg.response;
    cfg.uv_threshold = regs.uv_cfg.threshold;
    cfg.uv_count = regs.uv_cfg.count;
    cfg.uv_response = regs.uv_cfg.response;
    cfg.oc_phase_limit = regs.oc_phase_cfg.limit;
    cfg.oc_phase_count = regs.oc_phase_cfg.count;
    cfg.oc_phase_response = regs.oc_phase_cfg.response;
    cfg.oc_total_limit = regs.oc_total_cfg.limit;
    cfg.oc_total_count = regs.oc_total_cfg.count;
    cfg.oc_total_response = regs.oc_total_cfg.response;
    cfg.ot_limit = regs.ot_cfg.limit;
    cfg.ot_hysteresis = regs.ot_cfg.hysteresis;
    cfg.ot_response = regs.ot_cfg.response;
    cfg.hiccup_wait_us = regs.hiccup_cfg.wait_us;
    cfg.hiccup_max = regs.hiccup_cfg.max;
    cfg.shed_threshold = regs.shed_cfg.shed_threshold;
    cfg.add_threshold = regs.shed_cfg.add_threshold;
    cfg.shed_dwell_us = regs.shed_dwell.dwell_us;
    cfg.min_phases = regs.shed_dwell.min_phases;
    cfg.shed_en = regs.shed_dwell.en;
    cfg.ilim_limit = regs.ilim_cfg.limit;
    cfg.ilim_en = regs.ilim_cfg.en;
    return cfg;
  endfunction

  function automatic cal_cfg_t cal_view(cal_regs_t regs);
    cal_cfg_t cfg;
    cfg.target_count = regs.cal_target.target;
    cfg.min_count = regs.cal_limits.min_count;
    cfg.max_count = regs.cal_limits.max_count;
    cfg.stall_limit = regs.cal_cfg.stall_limit;
    cfg.glitch_tol = regs.cal_cfg.glitch_tol;
    cfg.track_threshold = regs.cal_cfg.track_threshold;
    cfg.drift_bound = regs.cal_cfg.drift_bound;
    cfg.bracket_limit = regs.cal_target.bracket_limit;
    return cfg;
  endfunction

endpackage
