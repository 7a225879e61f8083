// Voltage loop

module mrt_vloop
  import mrt_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             adc_err_valid_i,
    input  logic signed           [ErrW-1:0] adc_err_sample_i,
    input  mrt_pkg::loop_cfg_t               loop_cfg_i,
    // verilator lint_off UNUSEDSIGNAL
    // The bundles below are shared with other units, and this one reads only
    // the voltage limits, the active mask, the pulse flops, the averaged Vin,
    // the reference code and the rail controls.
    input  mrt_pkg::limit_cfg_t              limit_cfg_i,
    input  mrt_pkg::ref_out_t                ref_out_i,
    input  mrt_pkg::seq_out_t                seq_out_i,
    input  mrt_pkg::ontime_out_t             ontime_out_i,
    input  mrt_pkg::fault_ctrl_t             fault_ctrl_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                             loop_safe_o,
    output mrt_pkg::vloop_seq_t              vloop_seq_o,
    output mrt_pkg::vloop_fault_t            vloop_fault_o
);

  localparam int unsigned CompareW = ErrW + 1;
  localparam int unsigned LimitCountW = $bits(limit_cfg_i.ov_count);
  localparam logic [LimitCountW-1:0] LimitCountMax = '1;
  localparam int unsigned SettleW = 12;

  logic                          rail_active;
  logic                          rail_running;
  logic                          rail_regulate;
  logic                          pid_integ_freeze;

  logic                          adc_err_valid_q0;
  logic signed [       ErrW-1:0] adc_err_sample_q0;

  logic                          boost_allowed;
  logic                          boost_above_on;
  logic                          boost_set;
  logic                          boost_clear;
  logic                          boost_en;
  logic                          boost_d;
  logic                          vloop_seq_boost_q1;
  logic        [       ErrW-2:0] settle_band;
  logic signed [   CompareW-1:0] settle_low;
  logic signed [   CompareW-1:0] settle_high;
  logic                          settle_in_band;
  logic        [    SettleW-1:0] settle_need;
  logic        [    SettleW-1:0] settle_count_d;
  logic        [    SettleW-1:0] settle_count_q1;
  logic                          boost_armed_en;
  logic signed [   CompareW-1:0] boost_rise_limit_q1;
  logic                          boost_rise_over;
  logic                          boost_armed_d;
  logic                          boost_armed_q1;
  logic                          step_seen;
  logic                          vloop_seq_shed_cancel_q1;
  logic signed [   CompareW-1:0] err_wide;
  logic signed [   CompareW-1:0] ov_level;
  logic signed [   CompareW-1:0] uv_level;
  logic                          ov_hit;
  logic                          uv_hit;
  logic        [LimitCountW-1:0] ov_count_d;
  logic        [LimitCountW-1:0] uv_count_d;
  logic        [LimitCountW-1:0] ov_count_q1;
  logic        [LimitCountW-1:0] uv_count_q1;
  logic        [LimitCountW-1:0] ov_count_need;
  logic        [LimitCountW-1:0] uv_count_need;

  logic signed [      CtrlW-1:0] pid_trig_u_q3;
  logic signed [      RampW-1:0] ramp_trig_ramp_q4;

  logic                          trig_above;
  logic                          trig_hold_q5;
  logic                          trig_hold_q6;
  logic                          trig_hold_q7;
  logic                          trig_saturated;
  logic                          trig_armed;
  logic                          vloop_seq_trigger_d;
  logic                          vloop_seq_trigger_q4;

  // Decode the rail state
  assign rail_active  = (fault_ctrl_i.rail_state == RAIL_SOFTSTART) ||
                        (fault_ctrl_i.rail_state == RAIL_REGULATE);
  assign rail_running = rail_active && fault_ctrl_i.stages_enable;
  assign rail_regulate = fault_ctrl_i.rail_state == RAIL_REGULATE;

  // Mark the loop group's safe point
  assign loop_safe_o = adc_err_valid_i || !rail_active;

  // Register the error sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adc_err_valid_q0 <= 1'b0;
    end else begin
      adc_err_valid_q0 <= adc_err_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adc_err_sample_q0 <= '0;
    end else if (adc_err_valid_i) begin
      adc_err_sample_q0 <= adc_err_sample_i;
    end
  end

  // Compensate the error, with the integrator frozen under boost or hold
  assign pid_integ_freeze = vloop_seq_boost_q1 || fault_ctrl_i.integ_hold;

  mrt_vloop_pid u_pid (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .running_i      (rail_running),
      .err_valid_q0_i (adc_err_valid_q0),
      .err_sample_q0_i(adc_err_sample_q0),
      .integ_freeze_i (pid_integ_freeze),
      .kp_i           (loop_cfg_i.kp),
      .ki_i           (loop_cfg_i.ki),
      .kd_i           (loop_cfg_i.kd),
      .int_limit_i    (loop_cfg_i.int_limit),
      .pid_trig_u_q3_o(pid_trig_u_q3)
  );

  // Evaluate boost with hysteresis
  assign err_wide       = CompareW'(adc_err_sample_q0);
  assign boost_allowed  = loop_cfg_i.boost_en && rail_regulate;
  assign boost_above_on = err_wide > $signed({2'b00, loop_cfg_i.boost_on});
  assign boost_set      = boost_armed_q1 && !trig_saturated && boost_above_on;
  assign boost_clear    = err_wide < $signed({2'b00, loop_cfg_i.boost_off});
  assign boost_en       = adc_err_valid_q0 || !boost_allowed;
  assign boost_d        = boost_allowed && (boost_set || (vloop_seq_boost_q1 && !boost_clear));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vloop_seq_boost_q1 <= 1'b0;
    end else if (boost_en) begin
      vloop_seq_boost_q1 <= boost_d;
    end
  end

  // Disarm boost on an overshoot, a saturated loop or a rise under boost, and
  // arm it again once the error has settled
  // A boost that could set again on the dip after an overshoot would start
  // every phase together on each dip and can sustain a limit cycle. A loop
  // that triggers as fast as the hold-off allows is already answering a step,
  // and a boost on top of it would add the charge of every remaining phase.
  // An error that still rises by more than ON after boost has set is a step
  // that the boost starts could not stop, and a second boost on the slow dip
  // that follows would add that charge again.
  assign settle_band    = (loop_cfg_i.boost_off < loop_cfg_i.boost_on) ? loop_cfg_i.boost_off :
                                                                        loop_cfg_i.boost_on;
  assign settle_high = $signed({2'b00, settle_band});
  assign settle_low = -settle_high;
  assign settle_in_band = (err_wide >= settle_low) && (err_wide <= settle_high);

  // Compare the count before this sample against (SETTLE + 4) x 16 - 1, so that
  // the sample completing the run arms boost
  assign settle_need = {8'(loop_cfg_i.boost_settle) + 8'd3, 4'hF};

  always_comb begin
    settle_count_d = settle_count_q1;
    boost_armed_d  = boost_armed_q1;
    if (trig_saturated || vloop_seq_boost_q1 || !settle_in_band) begin
      settle_count_d = '0;
    end else if (settle_count_q1 != '1) begin
      settle_count_d = settle_count_q1 + 1'b1;
    end
    if (trig_saturated) begin
      boost_armed_d = 1'b0;
    end else if (err_wide < -$signed({2'b00, loop_cfg_i.boost_on})) begin
      boost_armed_d = 1'b0;
    end else if (boost_rise_over) begin
      boost_armed_d = 1'b0;
    end else if (!vloop_seq_boost_q1 && settle_in_band && (settle_count_q1 >= settle_need)) begin
      boost_armed_d = 1'b1;
    end
  end

  // Register the rise limit on the sample that sets boost
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boost_rise_limit_q1 <= '0;
    end else if (adc_err_valid_q0 && !vloop_seq_boost_q1 && boost_d) begin
      boost_rise_limit_q1 <= err_wide + $signed({2'b00, loop_cfg_i.boost_on});
    end
  end

  assign boost_rise_over = vloop_seq_boost_q1 && (err_wide > boost_rise_limit_q1);

  // Update on every sample, and at any edge the loop saturates
  assign boost_armed_en  = adc_err_valid_q0 || trig_saturated;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_count_q1 <= '0;
      boost_armed_q1  <= 1'b1;
    end else if (boost_armed_en) begin
      settle_count_q1 <= settle_count_d;
      boost_armed_q1  <= boost_armed_d;
    end
  end

  // Flag a sample above the boost threshold for the shedding logic
  // Shed phases come back on such a sample even while boost is disabled or
  // disarmed, because a step that finds the rail shed must not wait for boost.
  assign step_seen = adc_err_valid_q0 && (fault_ctrl_i.rail_state == RAIL_REGULATE) &&
                     (err_wide > $signed(
      {2'b00, loop_cfg_i.boost_on}
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vloop_seq_shed_cancel_q1 <= 1'b0;
    end else begin
      vloop_seq_shed_cancel_q1 <= step_seen;
    end
  end

  // Count samples beyond the voltage limits
  assign ov_level = -$signed({2'b00, limit_cfg_i.ov_threshold});
  assign uv_level = $signed({2'b00, limit_cfg_i.uv_threshold});
  assign ov_hit   = err_wide < ov_level;
  assign uv_hit   = err_wide > uv_level;

  always_comb begin
    ov_count_d = '0;
    uv_count_d = '0;
    if (ov_hit) begin
      ov_count_d = (ov_count_q1 == LimitCountMax) ? ov_count_q1 : ov_count_q1 + 1'b1;
    end
    if (uv_hit) begin
      uv_count_d = (uv_count_q1 == LimitCountMax) ? uv_count_q1 : uv_count_q1 + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ov_count_q1 <= '0;
      uv_count_q1 <= '0;
    end else if (adc_err_valid_q0) begin
      ov_count_q1 <= ov_count_d;
      uv_count_q1 <= uv_count_d;
    end
  end

  // Raise a flag once the count reaches max(COUNT, 1)
  assign ov_count_need = (limit_cfg_i.ov_count == '0) ? LimitCountW'(1) : limit_cfg_i.ov_count;
  assign uv_count_need = (limit_cfg_i.uv_count == '0) ? LimitCountW'(1) : limit_cfg_i.uv_count;

  // Build the ramp
  mrt_vloop_ramp u_ramp (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .running_i          (rail_running),
      .trigger_i          (vloop_seq_trigger_q4),
      .pulse_on_i         (ontime_out_i.on),
      .phase_active_i     (seq_out_i.active),
      .vin_avg_i          (ontime_out_i.vin_avg),
      .ref_code_i         (ref_out_i.code),
      .ramp1_gain_i       (loop_cfg_i.ramp1_gain),
      .ramp1_leak_i       (loop_cfg_i.ramp1_leak),
      .ramp2_start_i      (loop_cfg_i.ramp2_start),
      .ramp2_slope_i      (loop_cfg_i.ramp2_slope),
      .ramp2_floor_i      (loop_cfg_i.ramp2_floor),
      .ramp_trig_ramp_q4_o(ramp_trig_ramp_q4)
  );

  // Compare the control against the ramp
  assign trig_above          = RampW'(pid_trig_u_q3) > ramp_trig_ramp_q4;
  assign vloop_seq_trigger_d = trig_above && rail_running && trig_armed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vloop_seq_trigger_q4 <= 1'b0;
    end else begin
      vloop_seq_trigger_q4 <= vloop_seq_trigger_d;
    end
  end

  // Hold off the two edges after a trigger
  // The registered ramp shows the restarted term two only from then on, and a
  // comparison against the old ramp would chatter near the crossing. Holding
  // off for a fixed time, instead of until the comparison goes false, keeps
  // triggers coming while the control stays far above the ramp.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_hold_q5 <= 1'b0;
      trig_hold_q6 <= 1'b0;
      trig_hold_q7 <= 1'b0;
    end else begin
      trig_hold_q5 <= vloop_seq_trigger_q4;
      trig_hold_q6 <= trig_hold_q5;
      trig_hold_q7 <= trig_hold_q6;
    end
  end

  assign trig_armed                 = !vloop_seq_trigger_q4 && !trig_hold_q5;

  // Flag triggers three edges apart in REGULATE, the fastest the hold-off allows
  // Soft-start steps of the reference saturate the loop as well, and would
  // leave boost disarmed into regulation with a long SETTLE run.
  assign trig_saturated             = vloop_seq_trigger_q4 && trig_hold_q7 && rail_regulate;

  // Drive the outputs
  assign vloop_seq_o.trigger        = vloop_seq_trigger_q4;
  assign vloop_seq_o.boost          = vloop_seq_boost_q1;
  assign vloop_seq_o.boost_armed    = boost_armed_q1;
  assign vloop_seq_o.shed_cancel    = vloop_seq_shed_cancel_q1;
  assign vloop_fault_o.sample_valid = adc_err_valid_q0;
  assign vloop_fault_o.sample       = adc_err_sample_q0;
  assign vloop_fault_o.ov           = (ov_count_q1 >= ov_count_need);
  assign vloop_fault_o.uv           = (uv_count_q1 >= uv_count_need);

endmodule
