// Register file

module mrt_regs
  import mrt_pkg::*;
  import mrt_regs_layout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [ApbAddrW-1:0] apb_paddr_i,
    input  logic [ApbDataW-1:0] apb_pwdata_i,
    input  logic [ApbStrbW-1:0] apb_pstrb_i,
    input  logic [         2:0] apb_pprot_i,
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic                apb_pready_o,
    output logic                apb_pslverr_o,

    // Safe points and status from the units
    input safe_t         safe_i,
    input ref_out_t      ref_out_i,
    input vloop_seq_t    vloop_seq_i,
    input seq_out_t      seq_out_i,
    input ontime_out_t   ontime_out_i,
    input cal_ready_t    cal_ready_i,
    input cal_status_t   cal_status_i,
    input fault_ctrl_t   fault_ctrl_i,
    input fault_status_t fault_status_i,
    input telemetry_t    telemetry_i,

    // Live configuration
    output loop_cfg_t   loop_cfg_o,
    output timing_cfg_t timing_cfg_o,
    output isense_cfg_t isense_cfg_o,
    output limit_cfg_t  limit_cfg_o,

    // Direct configuration and commands
    output ref_cfg_t ref_cfg_o,
    output cal_cfg_t cal_cfg_o,
    output cmd_t     cmd_o,
    output logic     irq_o
);

  // APB front end
  reg_sel_t                    apb_regs_sel;
  logic                        apb_regs_write;
  logic          [   RegW-1:0] apb_regs_wdata;
  logic          [   RegW-1:0] apb_regs_lanes;
  logic          [   RegW-1:0] regs_apb_rdata;
  logic          [NumRegs-1:0] regs_write;

  // Stored registers
  reg_ctrl_t                   ctrl_q;
  reg_cal_ctrl_t               cal_ctrl_q;
  ref_regs_t                   ref_regs_q;
  cal_regs_t                   cal_regs_q;
  loop_regs_t                  loop_regs_q;
  timing_regs_t                timing_regs_q;
  isense_regs_t                isense_regs_q;
  limit_regs_t                 limit_regs_q;

  // Commands
  logic                        regs_commit_write;
  logic                        regs_fault_clear_d;
  logic                        regs_log_pop_d;
  logic                        regs_peak_clear_d;
  logic                        regs_cal_start_d;
  logic                        regs_fault_clear_q;
  logic                        regs_log_pop_q;
  logic                        regs_peak_clear_q;
  logic                        regs_cal_start_q;

  // Commit and interrupt
  shadow_group_t               commit_pending;
  shadow_group_t               commit_apply;
  logic                        commit_done;
  reg_irq_t                    irq_status;
  reg_irq_t                    irq_enable;

  logic                        unused_writes;
  logic                        unused_inputs;

  // Bus
  mrt_regs_apb u_apb (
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
      .apb_regs_write_o(apb_regs_write),
      .apb_regs_wdata_o(apb_regs_wdata),
      .apb_regs_lanes_o(apb_regs_lanes)
  );

  // Decode the write
  always_comb begin
    regs_write = '0;
    regs_write[apb_regs_sel.id] = apb_regs_write;
  end

  // Control and calibration control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
    end else if (regs_write[REG_CTRL]) begin
      ctrl_q <= reg_merge(ctrl_q, apb_regs_wdata, apb_regs_lanes, CtrlFields);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_ctrl_q <= '0;
    end else if (regs_write[REG_CAL_CTRL]) begin
      cal_ctrl_q <= reg_merge(cal_ctrl_q, apb_regs_wdata, apb_regs_lanes, CalCtrlFields);
    end
  end

  // Reference and calibration settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_regs_q <= RefRegsReset;
    end else begin
      if (regs_write[REG_VBOOT]) begin
        ref_regs_q.vboot <=
            reg_merge(ref_regs_q.vboot, apb_regs_wdata, apb_regs_lanes, RefCodeFields);
      end
      if (regs_write[REG_VID_TARGET]) begin
        ref_regs_q.vid_target <=
            reg_merge(ref_regs_q.vid_target, apb_regs_wdata, apb_regs_lanes, RefCodeFields);
      end
      if (regs_write[REG_REF_CFG]) begin
        ref_regs_q.ref_cfg <=
            reg_merge(ref_regs_q.ref_cfg, apb_regs_wdata, apb_regs_lanes, RefCfgFields);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_regs_q <= CalRegsReset;
    end else begin
      if (regs_write[REG_CAL_CFG]) begin
        cal_regs_q.cal_cfg <=
            reg_merge(cal_regs_q.cal_cfg, apb_regs_wdata, apb_regs_lanes, CalCfgFields);
      end
      if (regs_write[REG_CAL_TARGET]) begin
        cal_regs_q.cal_target <=
            reg_merge(cal_regs_q.cal_target, apb_regs_wdata, apb_regs_lanes, CalTargetFields);
      end
      if (regs_write[REG_CAL_LIMITS]) begin
        cal_regs_q.cal_limits <=
            reg_merge(cal_regs_q.cal_limits, apb_regs_wdata, apb_regs_lanes, CalLimitsFields);
      end
    end
  end

  // Loop shadow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_regs_q <= LoopRegsReset;
    end else begin
      if (regs_write[REG_PID_KP]) begin
        loop_regs_q.pid_kp <=
            reg_merge(loop_regs_q.pid_kp, apb_regs_wdata, apb_regs_lanes, PidKpFields);
      end
      if (regs_write[REG_PID_KI]) begin
        loop_regs_q.pid_ki <=
            reg_merge(loop_regs_q.pid_ki, apb_regs_wdata, apb_regs_lanes, PidKiFields);
      end
      if (regs_write[REG_PID_KD]) begin
        loop_regs_q.pid_kd <=
            reg_merge(loop_regs_q.pid_kd, apb_regs_wdata, apb_regs_lanes, PidKdFields);
      end
      if (regs_write[REG_PID_INT_LIMIT]) begin
        loop_regs_q.pid_int_limit <=
            reg_merge(loop_regs_q.pid_int_limit, apb_regs_wdata, apb_regs_lanes, PidIntLimitFields);
      end
      if (regs_write[REG_BOOST_CFG]) begin
        loop_regs_q.boost_cfg <=
            reg_merge(loop_regs_q.boost_cfg, apb_regs_wdata, apb_regs_lanes, BoostCfgFields);
      end
      if (regs_write[REG_RAMP1_CFG]) begin
        loop_regs_q.ramp1_cfg <=
            reg_merge(loop_regs_q.ramp1_cfg, apb_regs_wdata, apb_regs_lanes, Ramp1CfgFields);
      end
      if (regs_write[REG_RAMP2_CFG]) begin
        loop_regs_q.ramp2_cfg <=
            reg_merge(loop_regs_q.ramp2_cfg, apb_regs_wdata, apb_regs_lanes, Ramp2CfgFields);
      end
      if (regs_write[REG_RAMP2_FLOOR]) begin
        loop_regs_q.ramp2_floor <=
            reg_merge(loop_regs_q.ramp2_floor, apb_regs_wdata, apb_regs_lanes, Ramp2FloorFields);
      end
    end
  end

  // Timing shadow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_regs_q <= TimingRegsReset;
    end else begin
      if (regs_write[REG_TSW]) begin
        timing_regs_q.tsw <=
            reg_merge(timing_regs_q.tsw, apb_regs_wdata, apb_regs_lanes, TswFields);
      end
      if (regs_write[REG_PULSE_CFG]) begin
        timing_regs_q.pulse_cfg <=
            reg_merge(timing_regs_q.pulse_cfg, apb_regs_wdata, apb_regs_lanes, PulseCfgFields);
      end
      if (regs_write[REG_PHASE_EN]) begin
        timing_regs_q.phase_en <=
            reg_merge(timing_regs_q.phase_en, apb_regs_wdata, apb_regs_lanes, PhaseEnFields);
      end
      if (regs_write[REG_INS_OFFSET_LO]) begin
        timing_regs_q.ins_offset_lo <=
            reg_merge(timing_regs_q.ins_offset_lo, apb_regs_wdata, apb_regs_lanes, InsOffsetFields);
      end
      if (regs_write[REG_INS_OFFSET_HI]) begin
        timing_regs_q.ins_offset_hi <=
            reg_merge(timing_regs_q.ins_offset_hi, apb_regs_wdata, apb_regs_lanes, InsOffsetFields);
      end
    end
  end

  // Current-sense shadow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      isense_regs_q <= IsenseRegsReset;
    end else begin
      for (int phase = 0; phase < NumPhases; phase++) begin
        if (regs_write[REG_ISNS_CAL] && apb_regs_sel.index == LineIdxW'(phase)) begin
          isense_regs_q.isns_cal[phase] <= reg_merge(isense_regs_q.isns_cal[phase], apb_regs_wdata,
                                                     apb_regs_lanes, IsnsCalFields);
        end
      end
      if (regs_write[REG_SHARE_CFG]) begin
        isense_regs_q.share_cfg <=
            reg_merge(isense_regs_q.share_cfg, apb_regs_wdata, apb_regs_lanes, ShareCfgFields);
      end
    end
  end

  // Limits shadow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_regs_q <= LimitRegsReset;
    end else begin
      if (regs_write[REG_OV_CFG]) begin
        limit_regs_q.ov_cfg <=
            reg_merge(limit_regs_q.ov_cfg, apb_regs_wdata, apb_regs_lanes, VoltageCfgFields);
      end
      if (regs_write[REG_UV_CFG]) begin
        limit_regs_q.uv_cfg <=
            reg_merge(limit_regs_q.uv_cfg, apb_regs_wdata, apb_regs_lanes, VoltageCfgFields);
      end
      if (regs_write[REG_OC_PHASE_CFG]) begin
        limit_regs_q.oc_phase_cfg <=
            reg_merge(limit_regs_q.oc_phase_cfg, apb_regs_wdata, apb_regs_lanes, OcPhaseCfgFields);
      end
      if (regs_write[REG_OC_TOTAL_CFG]) begin
        limit_regs_q.oc_total_cfg <=
            reg_merge(limit_regs_q.oc_total_cfg, apb_regs_wdata, apb_regs_lanes, OcTotalCfgFields);
      end
      if (regs_write[REG_OT_CFG]) begin
        limit_regs_q.ot_cfg <=
            reg_merge(limit_regs_q.ot_cfg, apb_regs_wdata, apb_regs_lanes, OtCfgFields);
      end
      if (regs_write[REG_HICCUP_CFG]) begin
        limit_regs_q.hiccup_cfg <=
            reg_merge(limit_regs_q.hiccup_cfg, apb_regs_wdata, apb_regs_lanes, HiccupCfgFields);
      end
      if (regs_write[REG_SHED_CFG]) begin
        limit_regs_q.shed_cfg <=
            reg_merge(limit_regs_q.shed_cfg, apb_regs_wdata, apb_regs_lanes, ShedCfgFields);
      end
      if (regs_write[REG_SHED_DWELL]) begin
        limit_regs_q.shed_dwell <=
            reg_merge(limit_regs_q.shed_dwell, apb_regs_wdata, apb_regs_lanes, ShedDwellFields);
      end
      if (regs_write[REG_ILIM_CFG]) begin
        limit_regs_q.ilim_cfg <=
            reg_merge(limit_regs_q.ilim_cfg, apb_regs_wdata, apb_regs_lanes, IlimCfgFields);
      end
    end
  end

  // Commit shadow groups to the live copies
  assign regs_commit_write = regs_write[REG_CTRL] & (|(apb_regs_wdata & CtrlCommit));

  mrt_regs_commit u_commit (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .regs_commit_write_i(regs_commit_write),
      .unit_regs_safe_i   (safe_i),
      .loop_shadow_i      (loop_view(loop_regs_q)),
      .timing_shadow_i    (timing_view(timing_regs_q)),
      .isense_shadow_i    (isense_view(isense_regs_q)),
      .limit_shadow_i     (limit_view(limit_regs_q)),
      .loop_cfg_o         (loop_cfg_o),
      .timing_cfg_o       (timing_cfg_o),
      .isense_cfg_o       (isense_cfg_o),
      .limit_cfg_o        (limit_cfg_o),
      .commit_pending_o   (commit_pending),
      .commit_apply_o     (commit_apply),
      .commit_done_o      (commit_done)
  );

  assign ref_cfg_o = ref_view(ref_regs_q);
  assign cal_cfg_o = cal_view(cal_regs_q);

  // Command strobes, one cycle after the write
  assign regs_fault_clear_d = regs_write[REG_CTRL] & (|(apb_regs_wdata & CtrlFaultClear));
  assign regs_cal_start_d = regs_write[REG_CAL_CTRL] & (|(apb_regs_wdata & CalCtrlStart));
  assign regs_log_pop_d = regs_write[REG_LOG_POP] & (|(apb_regs_wdata & StrobeBit));
  assign regs_peak_clear_d = regs_write[REG_TEL_PEAK_CLR] & (|(apb_regs_wdata & StrobeBit));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_fault_clear_q <= 1'b0;
      regs_cal_start_q   <= 1'b0;
      regs_log_pop_q     <= 1'b0;
      regs_peak_clear_q  <= 1'b0;
    end else begin
      regs_fault_clear_q <= regs_fault_clear_d;
      regs_cal_start_q   <= regs_cal_start_d;
      regs_log_pop_q     <= regs_log_pop_d;
      regs_peak_clear_q  <= regs_peak_clear_d;
    end
  end

  always_comb begin
    cmd_o.rail_en     = ctrl_q.rail_en;
    cmd_o.fault_clear = regs_fault_clear_q;
    cmd_o.log_pop     = regs_log_pop_q;
    cmd_o.peak_clear  = regs_peak_clear_q;
    cmd_o.cal_start   = regs_cal_start_q;
    cmd_o.cal_mask    = cal_ctrl_q.phases;
  end

  // Interrupts
  mrt_regs_irq u_irq (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .regs_status_write_i  (regs_write[REG_IRQ_STATUS]),
      .regs_enable_write_i  (regs_write[REG_IRQ_ENABLE]),
      .apb_regs_wdata_i     (apb_regs_wdata),
      .apb_regs_lanes_i     (apb_regs_lanes),
      .fault_regs_logged_i  (fault_status_i.logged),
      .fault_regs_pgood_i   (fault_ctrl_i.pgood),
      .commit_regs_done_i   (commit_done),
      .fault_regs_cal_done_i(fault_status_i.cal_done),
      .fault_regs_drop_i    (fault_status_i.drop),
      .irq_status_o         (irq_status),
      .irq_enable_o         (irq_enable),
      .irq_o                (irq_o)
  );

  // Read side
  mrt_regs_read u_read (
      .apb_regs_sel_i  (apb_regs_sel),
      .ctrl_i          (ctrl_q),
      .cal_ctrl_i      (cal_ctrl_q),
      .ref_regs_i      (ref_regs_q),
      .cal_regs_i      (cal_regs_q),
      .loop_regs_i     (loop_regs_q),
      .timing_regs_i   (timing_regs_q),
      .isense_regs_i   (isense_regs_q),
      .limit_regs_i    (limit_regs_q),
      .irq_status_i    (irq_status),
      .irq_enable_i    (irq_enable),
      .commit_pending_i(commit_pending),
      .ref_out_i       (ref_out_i),
      .vloop_seq_i     (vloop_seq_i),
      .seq_out_i       (seq_out_i),
      .ontime_out_i    (ontime_out_i),
      .cal_ready_i     (cal_ready_i),
      .cal_status_i    (cal_status_i),
      .fault_ctrl_i    (fault_ctrl_i),
      .fault_status_i  (fault_status_i),
      .telemetry_i     (telemetry_i),
      .regs_apb_rdata_o(regs_apb_rdata)
  );

  // Read-only registers take no write because the front end refuses it
  assign unused_writes = ^{
      regs_write[REG_NONE],
      regs_write[REG_ID],
      regs_write[REG_STATUS],
      regs_write[REG_REF_STATUS],
      regs_write[REG_TON_STATUS],
      regs_write[REG_CAL_STATUS],
      regs_write[REG_CAL_RESULT],
      regs_write[REG_CAL_TABLE],
      regs_write[REG_CAL_COUNT],
      regs_write[REG_LOG_STATUS],
      regs_write[REG_LOG_TIME],
      regs_write[REG_LOG_ENTRY],
      regs_write[REG_PHASE_STATE],
      regs_write[REG_TEL_PHASE],
      regs_write[REG_TEL_TOTAL],
      regs_write[REG_TEL_VIN],
      regs_write[REG_TEL_TEMP]
  };

  // Protection type is ignored, the apply strobes are kept for the checker
  assign unused_inputs = ^{apb_pprot_i, commit_apply};

endmodule
