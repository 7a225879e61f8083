// Murter-DPC shared definitions

package mrt_dpc_pkg;

  // Block sizes
  localparam int unsigned MaxDomains = 4;
  localparam int unsigned DomainIdxW = 2;
  localparam int unsigned NumLevels = 3;
  localparam int unsigned LevelW = 2;
  localparam int unsigned SlopeHistory = 8;

  // Sample formats: voltage 0.5 mV, current 0.125 A, power 62.5 uW
  localparam int unsigned VoltW = 12;
  localparam int unsigned CurW = 12;
  localparam int unsigned PowW = VoltW + CurW;
  localparam int unsigned PkgPowW = PowW + 2;
  localparam int unsigned EnergyW = 64;
  localparam logic [VoltW-1:0] VoltMax = {VoltW{1'b1}};

  // Fast path widths
  localparam int unsigned DefW = 14;
  localparam int unsigned ThrW = 12;
  localparam int unsigned FiltW = 4;
  localparam int unsigned HystW = 8;
  localparam int unsigned OffsetW = 10;
  localparam int unsigned RllW = 12;
  localparam int unsigned RllShift = 10;
  localparam int unsigned SatCountW = 8;
  localparam int unsigned CycleW = 16;

  // Telemetry correction, gain 1.0 is 2048
  localparam int unsigned GainW = 12;
  localparam int unsigned GainFracW = 11;

  // Running averages, fraction of 2^-20
  localparam int unsigned AvgKW = 5;
  localparam int unsigned AvgFracW = 20;
  localparam int unsigned PkgAvgW = PkgPowW + AvgFracW;
  localparam int unsigned CurAvgW = CurW + AvgFracW;

  // Limiter widths
  localparam int unsigned CapW = 8;
  localparam logic [CapW-1:0] CapNone = 8'd255;
  localparam int unsigned CoefW = 16;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned CtlPeriodW = 10;
  localparam int unsigned FloorTicksW = 8;
  localparam int unsigned NumPkgLoops = 2;

  // Time base, event records and counters
  localparam int unsigned TimeW = 32;
  localparam int unsigned DurW = 24;
  localparam int unsigned TickDivW = 16;
  localparam int unsigned TripCountW = 16;
  localparam int unsigned ResidW = 32;
  localparam int unsigned LogDepth = 16;
  localparam int unsigned LogLevelW = 5;
  localparam int unsigned DropW = 16;

  // APB
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ApbStrbW = ApbDataW / 8;

  // Log causes
  typedef enum logic [3:0] {
    CAUSE_NONE           = 4'd0,
    CAUSE_DROOP          = 4'd1,
    CAUSE_PKG_POWER      = 4'd2,
    CAUSE_DOM_CURRENT    = 4'd3,
    CAUSE_CAP_FLOOR      = 4'd4,
    CAUSE_SENSE_LOST     = 4'd5,
    CAUSE_SENSE_STUCK    = 4'd6,
    CAUSE_TELEM_LOST     = 4'd7,
    CAUSE_TELEM_RETURNED = 4'd8
  } dpc_cause_e;

  // Log sources, in the order of the log's fixed priority
  localparam int unsigned SrcPerDomain = 7;
  localparam int unsigned SrcDroop = 0;
  localparam int unsigned SrcSenseLost = 1;
  localparam int unsigned SrcSenseStuck = 2;
  localparam int unsigned SrcTelemLost = 3;
  localparam int unsigned SrcTelemReturned = 4;
  localparam int unsigned SrcDomCurrent = 5;
  localparam int unsigned SrcCapFloor = 6;

  // Slope spans of 1, 2, 4 and 8 samples
  typedef enum logic [1:0] {
    SPAN_1 = 2'd0,
    SPAN_2 = 2'd1,
    SPAN_4 = 2'd2,
    SPAN_8 = 2'd3
  } dpc_span_e;

  // Detector group of one domain, applied with no open event
  typedef struct packed {
    logic [NumLevels-1:0][ThrW-1:0]  threshold;
    logic [NumLevels-1:0][FiltW-1:0] filter_m1;
    logic [NumLevels-1:0][HystW-1:0] hysteresis;
    logic                            slope_en;
    dpc_span_e                       slope_span;
    logic [ThrW-1:0]                 slope_threshold;
    logic signed [DefW-1:0]          slope_floor;
    logic [ThrW-1:0]                 blank_step;
    logic [CycleW-1:0]               blank_time;
    logic [CycleW-1:0]               merge_time;
    logic                            ref_sel_reg;
    logic [VoltW-1:0]                ref_override;
    logic signed [OffsetW-1:0]       offset;
    logic [RllW-1:0]                 rll;
    logic [CurW-1:0]                 stale_current;
    logic [CycleW-1:0]               sense_timeout;
    logic [SatCountW-1:0]            stuck_count;
  } dpc_det_cfg_t;

  // Action of one detector level
  typedef struct packed {
    logic [LevelW-1:0] level;
    logic              boost;
    logic              prochot;
  } dpc_action_t;

  // Throttle group of one domain, applied at output level 0
  typedef struct packed {
    dpc_action_t [NumLevels-1:0] action;
    logic [LevelW-1:0]           blind_level;
    logic [LevelW-1:0]           stale_level;
    logic [LevelW-1:0]           pkg_trip_level;
    logic                        pkg_trip_prochot;
    logic [LevelW-1:0]           cur_trip_level;
    logic                        cur_trip_prochot;
    logic [CycleW-1:0]           hold_time;
    logic [CycleW-1:0]           release_time;
  } dpc_thr_cfg_t;

  // Meter settings of one domain, applied at once
  typedef struct packed {
    logic signed [OffsetW-1:0] volt_offset;
    logic [GainW-1:0]          volt_gain;
    logic signed [OffsetW-1:0] cur_offset;
    logic [GainW-1:0]          cur_gain;
    logic [CurW-1:0]           peak_current;
    logic [CycleW-1:0]         telem_timeout;
    logic [PowW-1:0]           stale_power;
    logic [AvgKW-1:0]          cur_avg_k;
  } dpc_pwr_cfg_t;

  // Package meter settings, applied at once
  typedef struct packed {
    logic [PkgPowW-1:0] peak_power;
    logic [AvgKW-1:0]   long_avg_k;
    logic [AvgKW-1:0]   short_avg_k;
  } dpc_pkg_cfg_t;

  // Gains of one PI loop; the error is shifted right before it is clipped
  typedef struct packed {
    logic [CoefW-1:0]  kp;
    logic [CoefW-1:0]  ki;
    logic [ShiftW-1:0] err_shift;
  } dpc_gains_t;

  // Package limiter group, applied at a control tick
  typedef struct packed {
    logic [PkgPowW-1:0]     long_limit;
    dpc_gains_t             long_gains;
    logic [PkgPowW-1:0]     short_limit;
    dpc_gains_t             short_gains;
    logic [CtlPeriodW-1:0]  ctl_period_m1;
    logic [CapW-1:0]        raise_step;
    logic [FloorTicksW-1:0] floor_ticks;
  } dpc_lim_pkg_cfg_t;

  // Domain limiter group, applied at a control tick
  typedef struct packed {
    logic [CurW-1:0] cur_limit;
    dpc_gains_t      cur_gains;
    logic [CapW-1:0] sw_max;
    logic [CapW-1:0] failsafe_cap;
    logic [CapW-1:0] cap_floor;
  } dpc_lim_dom_cfg_t;

  // Global settings, applied at once
  typedef struct packed {
    logic                  enable;
    logic [MaxDomains-1:0] domain_mask;
    logic [TickDivW-1:0]   tick_div;
    logic [CycleW-1:0]     prochot_min;
  } dpc_glb_cfg_t;

  // Time base
  typedef struct packed {
    logic [TimeW-1:0] now;
    logic             us_tick;
  } dpc_time_t;

  // Sense to detector, one judged sample
  typedef struct packed {
    logic                   valid;
    logic signed [DefW-1:0] deficit;
    logic [NumLevels-1:0]   over;
    logic [NumLevels-1:0]   under;
    logic                   slope_trip;
    logic                   ref_step;
  } dpc_judge_t;

  // Sense health of one domain
  typedef struct packed {
    logic lost;
    logic stuck;
  } dpc_health_t;

  // Meter results of one domain
  typedef struct packed {
    logic [VoltW-1:0] volt;
    logic [CurW-1:0]  current;
    logic [PowW-1:0]  power;
    logic             stale;
    logic             cur_trip;
  } dpc_meter_t;

  // Averages handed to the limiter, integer parts
  typedef struct packed {
    logic [PkgPowW-1:0] long_power;
    logic [PkgPowW-1:0] short_power;
  } dpc_pkg_avg_t;

  // Log entry
  typedef struct packed {
    logic [TimeW-1:0]       time_stamp;
    logic [DurW-1:0]        duration;
    dpc_cause_e             cause;
    logic [DomainIdxW-1:0]  domain;
    logic [LevelW-1:0]      level;
    logic signed [DefW-1:0] deficit;
  } dpc_log_entry_t;

  // Log request from one source
  typedef struct packed {
    logic           valid;
    dpc_log_entry_t entry;
  } dpc_log_req_t;

  // Per-level counters of one domain
  typedef struct packed {
    logic [NumLevels-1:0][TripCountW-1:0] trips;
    logic [NumLevels-1:0][ResidW-1:0]     residency_us;
  } dpc_counters_t;

endpackage
