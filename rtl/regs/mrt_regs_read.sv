// Register read side

module mrt_regs_read
  import mrt_pkg::*;
  import mrt_reg_pkg::*;
  import mrt_regs_layout_pkg::*;
(
    // Selected register
    input reg_sel_t apb_regs_sel_i,

    // Stored registers
    input reg_ctrl_t     ctrl_i,
    input reg_cal_ctrl_t cal_ctrl_i,
    input ref_regs_t     ref_regs_i,
    input cal_regs_t     cal_regs_i,
    input loop_regs_t    loop_regs_i,
    input timing_regs_t  timing_regs_i,
    input isense_regs_t  isense_regs_i,
    input limit_regs_t   limit_regs_i,
    input reg_irq_t      irq_status_i,
    input reg_irq_t      irq_enable_i,
    input shadow_group_t commit_pending_i,

    // Status from the units
    input ref_out_t      ref_out_i,
    input vloop_seq_t    vloop_seq_i,
    input seq_out_t      seq_out_i,
    input ontime_out_t   ontime_out_i,
    input cal_ready_t    cal_ready_i,
    input cal_status_t   cal_status_i,
    input fault_ctrl_t   fault_ctrl_i,
    input fault_status_t fault_status_i,
    input telemetry_t    telemetry_i,

    // Read data of the selected register
    output logic [RegW-1:0] regs_apb_rdata_o
);

  // Read-only words
  reg_status_t                      status_word;
  reg_ref_status_t                  ref_status_word;
  reg_ton_status_t                  ton_status_word;
  reg_cal_status_t                  cal_status_word;
  reg_cal_result_t                  cal_result_word;
  reg_cal_table_t   [ NumLines-1:0] cal_table_word;
  reg_cal_count_t   [ NumLines-1:0] cal_count_word;
  reg_log_status_t                  log_status_word;
  logic             [     RegW-1:0] log_time_word;
  reg_log_entry_t                   log_entry_word;
  reg_phase_state_t                 phase_state_word;
  reg_tel_phase_t   [NumPhases-1:0] tel_phase_word;
  reg_tel_total_t                   tel_total_word;
  reg_tel_vin_t                     tel_vin_word;
  reg_tel_temp_t                    tel_temp_word;
  logic                             unused_inputs;

  // Status words
  always_comb begin
    status_word                = '0;
    status_word.rail_state     = fault_ctrl_i.rail_state;
    status_word.pgood          = fault_ctrl_i.pgood;
    status_word.commit_pending = |commit_pending_i;
    status_word.boost          = vloop_seq_i.boost;
    status_word.alert          = fault_status_i.alert;
    status_word.cal_done       = fault_status_i.cal_done;
    status_word.hiccup_count   = fault_status_i.hiccup_count;
    status_word.boost_armed    = vloop_seq_i.boost_armed;

    ref_status_word            = '0;
    ref_status_word.code       = ref_out_i.code;
    ref_status_word.ramping    = ref_out_i.ramping;
    ref_status_word.ss_done    = ref_out_i.ss_done;

    ton_status_word            = '0;
    ton_status_word.base_ton   = ontime_out_i.base_ton;
    ton_status_word.vin_avg    = ontime_out_i.vin_avg;
  end

  // Calibration words
  always_comb begin
    cal_entry_t entry;

    cal_status_word = '0;
    cal_status_word.busy = cal_status_i.busy;
    cal_status_word.done    = ((cal_status_i.busy | cal_status_i.waiting) == '0) &&
        ((cal_status_i.passed | cal_status_i.failed) != '0);
    cal_status_word.skipped = cal_status_i.skipped;

    cal_result_word = '0;
    cal_result_word.passed = cal_status_i.passed;
    cal_result_word.failed = cal_status_i.failed;

    for (int line = 0; line < NumLines; line++) begin
      entry                         = cal_entry_t'(cal_status_i.table_entries[line]);
      cal_table_word[line]          = '0;
      cal_table_word[line].code     = entry.code;
      cal_table_word[line].cause    = entry.last_cause;
      cal_table_word[line].retries  = entry.retries;
      cal_table_word[line].passed   = entry.passed;
      cal_table_word[line].gave_up  = entry.gave_up;
      cal_count_word[line]          = '0;
      cal_count_word[line].count_k  = entry.count_k;
      cal_count_word[line].count_k1 = entry.count_k1;
    end
  end

  // Cause log words, the head reads as zero while the log is empty
  always_comb begin
    logic log_valid;

    log_valid               = fault_status_i.level != '0;
    log_status_word         = '0;
    log_status_word.level   = fault_status_i.level;
    log_status_word.dropped = fault_status_i.dropped;

    log_time_word           = log_valid ? fault_status_i.head.timestamp : '0;

    log_entry_word          = '0;
    if (log_valid) begin
      log_entry_word.valid   = 1'b1;
      log_entry_word.source  = fault_status_i.head.source;
      log_entry_word.index   = fault_status_i.head.index;
      log_entry_word.cause   = fault_status_i.head.cause;
      log_entry_word.action  = fault_status_i.head.action;
      log_entry_word.repeats = fault_status_i.head.repeats;
    end
  end

  // Phase state and telemetry words
  always_comb begin
    phase_state_word.active      = seq_out_i.active;
    phase_state_word.fine        = fault_ctrl_i.fine_mode;
    phase_state_word.ready       = cal_ready_i.ready;
    phase_state_word.calibrating = cal_ready_i.calibrating;

    for (int phase = 0; phase < NumPhases; phase++) begin
      tel_phase_word[phase]         = '0;
      tel_phase_word[phase].current = telemetry_i.phase_current[phase];
      tel_phase_word[phase].peak    = telemetry_i.phase_peak[phase];
    end

    tel_total_word.current = telemetry_i.total_current;
    tel_total_word.peak    = telemetry_i.total_peak;

    tel_vin_word           = '0;
    tel_vin_word.vin       = telemetry_i.vin;

    tel_temp_word          = '0;
    tel_temp_word.temp     = telemetry_i.temperature;
    tel_temp_word.peak     = telemetry_i.temperature_peak;
  end

  // Read mux, registered by the front end
  always_comb begin
    regs_apb_rdata_o = '0;
    case (apb_regs_sel_i.id)
      REG_ID: regs_apb_rdata_o = IdValue;
      REG_CTRL: regs_apb_rdata_o = ctrl_i;
      REG_STATUS: regs_apb_rdata_o = status_word;
      REG_IRQ_STATUS: regs_apb_rdata_o = irq_status_i;
      REG_IRQ_ENABLE: regs_apb_rdata_o = irq_enable_i;
      REG_VBOOT: regs_apb_rdata_o = ref_regs_i.vboot;
      REG_VID_TARGET: regs_apb_rdata_o = ref_regs_i.vid_target;
      REG_REF_CFG: regs_apb_rdata_o = ref_regs_i.ref_cfg;
      REG_REF_STATUS: regs_apb_rdata_o = ref_status_word;
      REG_PID_KP: regs_apb_rdata_o = loop_regs_i.pid_kp;
      REG_PID_KI: regs_apb_rdata_o = loop_regs_i.pid_ki;
      REG_PID_KD: regs_apb_rdata_o = loop_regs_i.pid_kd;
      REG_PID_INT_LIMIT: regs_apb_rdata_o = loop_regs_i.pid_int_limit;
      REG_BOOST_CFG: regs_apb_rdata_o = loop_regs_i.boost_cfg;
      REG_RAMP1_CFG: regs_apb_rdata_o = loop_regs_i.ramp1_cfg;
      REG_RAMP2_CFG: regs_apb_rdata_o = loop_regs_i.ramp2_cfg;
      REG_RAMP2_FLOOR: regs_apb_rdata_o = loop_regs_i.ramp2_floor;
      REG_TSW: regs_apb_rdata_o = timing_regs_i.tsw;
      REG_PULSE_CFG: regs_apb_rdata_o = timing_regs_i.pulse_cfg;
      REG_PHASE_EN: regs_apb_rdata_o = timing_regs_i.phase_en;
      REG_INS_OFFSET_LO: regs_apb_rdata_o = timing_regs_i.ins_offset_lo;
      REG_INS_OFFSET_HI: regs_apb_rdata_o = timing_regs_i.ins_offset_hi;
      REG_TON_STATUS: regs_apb_rdata_o = ton_status_word;
      REG_OV_CFG: regs_apb_rdata_o = limit_regs_i.ov_cfg;
      REG_UV_CFG: regs_apb_rdata_o = limit_regs_i.uv_cfg;
      REG_OC_PHASE_CFG: regs_apb_rdata_o = limit_regs_i.oc_phase_cfg;
      REG_OC_TOTAL_CFG: regs_apb_rdata_o = limit_regs_i.oc_total_cfg;
      REG_OT_CFG: regs_apb_rdata_o = limit_regs_i.ot_cfg;
      REG_HICCUP_CFG: regs_apb_rdata_o = limit_regs_i.hiccup_cfg;
      REG_SHED_CFG: regs_apb_rdata_o = limit_regs_i.shed_cfg;
      REG_SHED_DWELL: regs_apb_rdata_o = limit_regs_i.shed_dwell;
      REG_ILIM_CFG: regs_apb_rdata_o = limit_regs_i.ilim_cfg;
      REG_ISNS_CAL: regs_apb_rdata_o = isense_regs_i.isns_cal[apb_regs_sel_i.index[PhaseIdxW-1:0]];
      REG_SHARE_CFG: regs_apb_rdata_o = isense_regs_i.share_cfg;
      REG_CAL_CTRL: regs_apb_rdata_o = cal_ctrl_i;
      REG_CAL_STATUS: regs_apb_rdata_o = cal_status_word;
      REG_CAL_RESULT: regs_apb_rdata_o = cal_result_word;
      REG_CAL_CFG: regs_apb_rdata_o = cal_regs_i.cal_cfg;
      REG_CAL_TARGET: regs_apb_rdata_o = cal_regs_i.cal_target;
      REG_CAL_LIMITS: regs_apb_rdata_o = cal_regs_i.cal_limits;
      REG_CAL_TABLE: begin
        if (apb_regs_sel_i.index < LineIdxW'(NumLines)) begin
          regs_apb_rdata_o = cal_table_word[apb_regs_sel_i.index];
        end
      end
      REG_CAL_COUNT: begin
        if (apb_regs_sel_i.index < LineIdxW'(NumLines)) begin
          regs_apb_rdata_o = cal_count_word[apb_regs_sel_i.index];
        end
      end
      REG_LOG_STATUS: regs_apb_rdata_o = log_status_word;
      REG_LOG_TIME: regs_apb_rdata_o = log_time_word;
      REG_LOG_ENTRY: regs_apb_rdata_o = log_entry_word;
      REG_PHASE_STATE: regs_apb_rdata_o = phase_state_word;
      REG_TEL_PHASE: regs_apb_rdata_o = tel_phase_word[apb_regs_sel_i.index[PhaseIdxW-1:0]];
      REG_TEL_TOTAL: regs_apb_rdata_o = tel_total_word;
      REG_TEL_VIN: regs_apb_rdata_o = tel_vin_word;
      REG_TEL_TEMP: regs_apb_rdata_o = tel_temp_word;
      default: regs_apb_rdata_o = '0;
    endcase
  end

  // Bundle members that no register shows
  assign unused_inputs = ^{
      ref_out_i.us_tick,
      vloop_seq_i.trigger,
      vloop_seq_i.shed_cancel,
      seq_out_i.start,
      seq_out_i.shed,
      seq_out_i.add,
      seq_out_i.recal,
      seq_out_i.takeout,
      seq_out_i.active_count,
      seq_out_i.pending,
      ontime_out_i.on,
      ontime_out_i.busy,
      ontime_out_i.done,
      ontime_out_i.bad_missing,
      ontime_out_i.bad_early,
      ontime_out_i.eop_level,
      cal_status_i.all_done,
      fault_ctrl_i.stages_enable,
      fault_ctrl_i.integ_hold,
      fault_ctrl_i.ov_mask,
      fault_ctrl_i.ss_restart,
      fault_status_i.logged,
      fault_status_i.drop
  };


endmodule
