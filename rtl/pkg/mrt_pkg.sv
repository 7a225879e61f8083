// Murter-COT shared definitions

package mrt_pkg;

  // Block sizes
  localparam int unsigned NumPhases = 8;
  localparam int unsigned NumLines = 9;
  localparam int unsigned ReplicaLine = 8;
  localparam int unsigned PhaseIdxW = 3;
  localparam int unsigned LineIdxW = 4;

  // Delay line and on-time widths
  localparam int unsigned TrimW = 6;
  localparam int unsigned TapW = 4;
  localparam int unsigned CoarseW = 9;
  localparam int unsigned TonW = CoarseW + TapW;
  localparam int unsigned InsW = 5;
  localparam int unsigned BalW = 6;
  localparam int unsigned MinOffW = 8;
  localparam logic [TrimW-1:0] TrimMid = 6'd32;
  localparam logic [TonW-1:0] TonMax = {TonW{1'b1}};

  // Sample widths
  localparam int unsigned ErrW = 10;
  localparam int unsigned IsnsW = 10;
  localparam int unsigned VinW = 12;
  localparam int unsigned TempW = 12;
  localparam int unsigned RefW = 12;

  // Loop arithmetic widths
  localparam int unsigned CoefW = 16;
  localparam int unsigned ProdW = ErrW + CoefW + 1;
  localparam int unsigned IntegW = 28;
  localparam int unsigned PidSumW = 30;
  localparam int unsigned PidFracW = 8;
  localparam int unsigned CtrlW = 16;
  localparam int unsigned Ramp1AccW = 32;
  localparam int unsigned Ramp2AccW = 25;
  localparam int unsigned RampW = CtrlW + 1;
  localparam int unsigned RecipW = 32;
  localparam int unsigned TswW = 16;
  localparam int unsigned TswFracW = 5;

  // Calibration widths
  localparam int unsigned GrayW = 13;
  localparam int unsigned CountW = GrayW;
  localparam int unsigned WindowW = 12;
  localparam int unsigned RetryW = 2;
  localparam int unsigned MaxRetries = 3;

  // Current sense and telemetry widths
  localparam int unsigned GainW = 12;
  localparam int unsigned CurW = 12;
  localparam int unsigned TotW = 16;

  // Fault manager widths
  localparam int unsigned CauseW = 4;
  localparam int unsigned TimestampW = 32;
  localparam int unsigned LogDepth = 16;
  localparam int unsigned LogLevelW = 5;
  localparam int unsigned DropW = 8;
  localparam int unsigned RepeatW = 8;
  localparam int unsigned FaultCountW = 4;
  localparam int unsigned UsW = 16;

  // APB
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ApbStrbW = ApbDataW / 8;

  // Cause codes
  typedef enum logic [CauseW-1:0] {
    CAUSE_NONE          = 4'd0,
    CAUSE_RING_STOPPED  = 4'd1,
    CAUSE_RING_RUNAWAY  = 4'd2,
    CAUSE_MEAS_GLITCH   = 4'd3,
    CAUSE_SAR_RAIL      = 4'd4,
    CAUSE_BRACKET_FAIL  = 4'd5,
    CAUSE_REPLICA_DRIFT = 4'd6,
    CAUSE_EOP_MISSING   = 4'd7,
    CAUSE_EOP_EARLY     = 4'd8,
    CAUSE_OVERVOLTAGE   = 4'd9,
    CAUSE_UNDERVOLTAGE  = 4'd10,
    CAUSE_OC_PHASE      = 4'd11,
    CAUSE_OC_TOTAL      = 4'd12,
    CAUSE_OVERTEMP      = 4'd13,
    CAUSE_HICCUP_LIMIT  = 4'd14,
    CAUSE_TRIM_LIMIT    = 4'd15
  } cause_e;

  // Cause log source kinds
  typedef enum logic [1:0] {
    SRC_LINE  = 2'd0,
    SRC_PHASE = 2'd1,
    SRC_RAIL  = 2'd2
  } source_e;

  // Actions recorded with a cause
  typedef enum logic [2:0] {
    ACT_LOGGED       = 3'd0,
    ACT_RETRY        = 3'd1,
    ACT_COARSE_ONLY  = 3'd2,
    ACT_TRACK_FREEZE = 3'd3,
    ACT_LATCH        = 3'd4,
    ACT_SHUTDOWN     = 3'd5,
    ACT_HICCUP       = 3'd6
  } action_e;

  // Protection responses
  typedef enum logic [1:0] {
    RESP_LATCH    = 2'd0,
    RESP_SHUTDOWN = 2'd1,
    RESP_HICCUP   = 2'd2,
    RESP_LOG_ONLY = 2'd3
  } response_e;

  // Rail states
  typedef enum logic [2:0] {
    RAIL_OFF         = 3'd0,
    RAIL_CALIBRATE   = 3'd1,
    RAIL_SOFTSTART   = 3'd2,
    RAIL_REGULATE    = 3'd3,
    RAIL_FAULT_OFF   = 3'd4,
    RAIL_HICCUP_WAIT = 3'd5,
    RAIL_LATCHED     = 3'd6
  } rail_state_e;

  // Per-phase take-out state, owned by the sequencer
  typedef enum logic [1:0] {
    TAKEOUT_IN    = 2'd0,
    TAKEOUT_DRAIN = 2'd1,
    TAKEOUT_OUT   = 2'd2,
    TAKEOUT_RECAL = 2'd3
  } takeout_e;

  // Per-phase timing mode
  typedef enum logic {
    MODE_COARSE = 1'b0,
    MODE_FINE   = 1'b1
  } timing_mode_e;

  // ---------------------------------------------------------------------------
  // Configuration from the register file (live copies)
  // ---------------------------------------------------------------------------

  // Loop group, applied at an error-sample boundary
  typedef struct packed {
    logic [CoefW-1:0]   kp;
    logic [CoefW-1:0]   ki;
    logic [CoefW-1:0]   kd;
    logic [15:0]        int_limit;
    logic               boost_en;
    logic [ErrW-2:0]    boost_on;
    logic [ErrW-2:0]    boost_off;
    logic [6:0]         boost_settle;
    logic [15:0]        ramp1_gain;
    logic [3:0]         ramp1_leak;
    logic signed [15:0] ramp2_start;
    logic [15:0]        ramp2_slope;
    logic signed [15:0] ramp2_floor;
  } loop_cfg_t;

  // Timing group, applied between triggers
  typedef struct packed {
    logic [TswW-1:0]                tsw;
    logic [MinOffW-1:0]             min_off;
    logic [CoarseW-1:0]             min_on;
    logic [NumPhases-1:0]           phase_en;
    logic [NumPhases-1:0][InsW-1:0] ins_offset;
  } timing_cfg_t;

  // Current-sense group, applied between sample sets
  typedef struct packed {
    logic [NumPhases-1:0][IsnsW-1:0] offset;
    logic [NumPhases-1:0][GainW-1:0] gain;
    logic [7:0]                      share_gain;
    logic [BalW-2:0]                 share_clamp;
    logic [3:0]                      filter_shift;
  } isense_cfg_t;

  // Limits group, applied at once
  typedef struct packed {
    logic [ErrW-2:0]        ov_threshold;
    logic [3:0]             ov_count;
    response_e              ov_response;
    logic [ErrW-2:0]        uv_threshold;
    logic [3:0]             uv_count;
    response_e              uv_response;
    logic [CurW-1:0]        oc_phase_limit;
    logic [3:0]             oc_phase_count;
    response_e              oc_phase_response;
    logic [TotW-1:0]        oc_total_limit;
    logic [3:0]             oc_total_count;
    response_e              oc_total_response;
    logic [TempW-1:0]       ot_limit;
    logic [TempW-1:0]       ot_hysteresis;
    response_e              ot_response;
    logic [UsW-1:0]         hiccup_wait_us;
    logic [FaultCountW-1:0] hiccup_max;
    logic [TotW-1:0]        shed_threshold;
    logic [TotW-1:0]        add_threshold;
    logic [UsW-1:0]         shed_dwell_us;
    logic [PhaseIdxW:0]     min_phases;
    logic                   shed_en;
    logic [CurW-1:0]        ilim_limit;
    logic                   ilim_en;
  } limit_cfg_t;

  // Reference settings (boot voltage and rates apply at once, VID is a command)
  typedef struct packed {
    logic [RefW-1:0] vboot;
    logic [RefW-1:0] vid_target;
    logic [7:0]      ss_step;
    logic [7:0]      slew_step;
    logic [8:0]      tick_div;
  } ref_cfg_t;

  // Calibration settings, applied at once
  typedef struct packed {
    logic [CountW-1:0] target_count;
    logic [CountW-1:0] min_count;
    logic [CountW-1:0] max_count;
    logic [7:0]        stall_limit;
    logic [3:0]        glitch_tol;
    logic [7:0]        track_threshold;
    logic [TrimW-1:0]  drift_bound;
    logic [7:0]        bracket_limit;
  } cal_cfg_t;

  // Direct commands, each a one-cycle strobe unless noted
  typedef struct packed {
    logic                rail_en;
    logic                fault_clear;
    logic                log_pop;
    logic                peak_clear;
    logic                cal_start;
    logic [NumLines-1:0] cal_mask;
  } cmd_t;

  // Safe-point strobes returned to the register file
  typedef struct packed {
    logic loop_safe;
    logic timing_safe;
    logic isense_safe;
  } safe_t;

  // ---------------------------------------------------------------------------
  // Bundles between units
  // ---------------------------------------------------------------------------

  // Reference to voltage loop, on-time, fault manager and registers
  typedef struct packed {
    logic [RefW-1:0] code;
    logic            ramping;
    logic            ss_done;
    logic            us_tick;
  } ref_out_t;

  // Voltage loop to phase sequencer
  // shed_cancel marks a sample above BOOST_CFG.ON, armed or not
  typedef struct packed {
    logic trigger;
    logic boost;
    logic boost_armed;
    logic shed_cancel;
  } vloop_seq_t;

  // Voltage loop to fault manager
  typedef struct packed {
    logic                           sample_valid;
    logic signed [ErrW-1:0] sample;
    logic                           ov;
    logic                           uv;
  } vloop_fault_t;

  // Phase sequencer to on-time, calibration, fault and registers
  // A phase is active while its take-out state is IN or DRAIN. shed and recal
  // strobe together when it leaves rotation, for a shed or a cleared PHASE_EN
  // bit alike, and add strobes when its return starts.
  typedef struct packed {
    logic [NumPhases-1:0]     start;
    logic [NumPhases-1:0]     active;
    logic [NumPhases-1:0]     shed;
    logic [NumPhases-1:0]     add;
    logic [NumPhases-1:0]     recal;
    takeout_e [NumPhases-1:0] takeout;
    logic [PhaseIdxW:0]       active_count;
    logic                     pending;
  } seq_out_t;

  // On-time generator to sequencer, calibration and fault manager
  typedef struct packed {
    logic [NumPhases-1:0] on;
    logic [NumPhases-1:0] busy;
    logic [NumPhases-1:0] done;
    logic [NumPhases-1:0] bad_missing;
    logic [NumPhases-1:0] bad_early;
    logic [TonW-1:0]      base_ton;
    logic [VinW-1:0]      vin_avg;
    logic [NumPhases-1:0] eop_level;
  } ontime_out_t;

  // Calibration engine to the fault manager, one attempt result per line
  typedef struct packed {
    logic [NumLines-1:0]             result_valid;
    logic [NumLines-1:0][CauseW-1:0] result_cause;
    logic [NumLines-1:0]             aborted;
    logic                            replica_step;
    logic [NumPhases-1:0]            trim_limit;
  } cal_fault_t;

  // Calibration engine to sequencer and on-time
  typedef struct packed {
    logic [NumPhases-1:0] ready;
    logic [NumPhases-1:0] calibrating;
  } cal_ready_t;

  // One CAL_TABLE entry
  typedef struct packed {
    logic [TrimW-1:0]  code;
    logic [CountW-1:0] count_k;
    logic [CountW-1:0] count_k1;
    cause_e            last_cause;
    logic [RetryW-1:0] retries;
    logic              passed;
    logic              gave_up;
  } cal_entry_t;

  // Calibration status for the register file
  typedef struct packed {
    logic [NumLines-1:0]                         busy;
    logic [NumLines-1:0]                         waiting;
    logic [NumLines-1:0]                         passed;
    logic [NumLines-1:0]                         failed;
    logic [NumLines-1:0]                         skipped;
    logic                                        all_done;
    logic [NumLines-1:0][$bits(cal_entry_t)-1:0] table_entries;
  } cal_status_t;

  // Fault manager to calibration
  // recover strobes at a bad-pulse fallback to start an attempt on that line.
  typedef struct packed {
    logic [NumPhases-1:0] recover;
    logic [NumLines-1:0]  retry;
    logic [NumLines-1:0]  give_up;
    logic                 track_freeze;
  } fault_cal_t;

  // Fault manager to on-time, sequencer, reference and calibration
  typedef struct packed {
    rail_state_e          rail_state;
    logic [NumPhases-1:0] fine_mode;
    logic                 stages_enable;
    logic                 integ_hold;
    logic                 ov_mask;
    logic                 ss_restart;
    logic                 pgood;
  } fault_ctrl_t;

  // One cause-log entry
  typedef struct packed {
    logic [TimestampW-1:0] timestamp;
    source_e               source;
    logic [LineIdxW-1:0]   index;
    cause_e                cause;
    action_e               action;
    logic [RepeatW-1:0]    repeats;
  } log_entry_t;

  // Fault manager status for the register file
  typedef struct packed {
    log_entry_t             head;
    logic [LogLevelW-1:0]   level;
    logic [DropW-1:0]       dropped;
    logic                   logged;
    logic                   drop;
    logic                   alert;
    logic [FaultCountW-1:0] hiccup_count;
    logic                   cal_done;
  } fault_status_t;

  // Current sense to on-time
  typedef struct packed {logic [NumPhases-1:0][BalW-1:0] correction;} balance_t;

  // Current sense to sequencer, fault manager and registers
  typedef struct packed {
    logic [TotW-1:0]      total_filtered;
    logic                 total_valid;
    logic [NumPhases-1:0] oc_phase_now;
    logic [NumPhases-1:0] ilim_phase_now;
    logic [NumPhases-1:0] oc_phase;
    logic                 oc_total;
    logic                 ot;
    logic                 ot_clear;
  } isense_out_t;

  // Telemetry for the register file
  typedef struct packed {
    logic [NumPhases-1:0][CurW-1:0] phase_current;
    logic [TotW-1:0]                total_current;
    logic [TotW-1:0]                total_peak;
    logic [NumPhases-1:0][CurW-1:0] phase_peak;
    logic [VinW-1:0]                vin;
    logic [TempW-1:0]               temperature;
    logic [TempW-1:0]               temperature_peak;
  } telemetry_t;

endpackage
