// Voltage loop checker

module mrt_vloop_chk
  import mrt_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         adc_err_valid_i,
    input logic signed           [            ErrW-1:0] adc_err_sample_i,
    // verilator lint_off UNUSEDSIGNAL
    // The bundles are shared, and the checks read only the fields that the
    // loop uses.
    input mrt_pkg::loop_cfg_t                           loop_cfg_i,
    input mrt_pkg::limit_cfg_t                          limit_cfg_i,
    input mrt_pkg::fault_ctrl_t                         fault_ctrl_i,
    input mrt_pkg::ref_out_t                            ref_out_i,
    input mrt_pkg::seq_out_t                            seq_out_i,
    input mrt_pkg::ontime_out_t                         ontime_out_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                         loop_safe_i,
    input mrt_pkg::vloop_seq_t                          vloop_seq_i,
    input mrt_pkg::vloop_fault_t                        vloop_fault_i,
    input logic                                         running_i,
    input logic                                         err_valid_q0_i,
    input logic signed           [            ErrW-1:0] err_sample_q0_i,
    input logic                                         trig_above_i,
    input logic                                         trig_armed_i,
    input logic signed           [           CtrlW-1:0] u_q3_i,
    input logic signed           [           RampW-1:0] ramp_q4_i,
    input logic                                         pid_valid_q1_i,
    input logic signed           [           ProdW-1:0] pid_p_q1_i,
    input logic signed           [           ProdW-1:0] pid_d_q1_i,
    input logic signed           [           ProdW-1:0] pid_iin_q1_i,
    input logic                                         pid_valid_q2_i,
    input logic signed           [          IntegW-1:0] pid_cand_q2_i,
    input logic signed           [PidSumW-PidFracW-1:0] pid_unscaled_q2_i,
    input logic signed           [          IntegW-1:0] integ_i,
    input logic signed           [           ProdW-1:0] dprev_i,
    input logic signed           [  PhaseIdxW+VinW+1:0] ramp_slope_i,
    input logic signed           [       Ramp1AccW-1:0] ramp1_prod_i,
    input logic signed           [       Ramp1AccW-1:0] ramp1_acc_i,
    input logic signed           [       Ramp2AccW-1:0] ramp2_acc_i
);

  localparam int unsigned UnscaledW = PidSumW - PidFracW;
  localparam int unsigned SlopeW = PhaseIdxW + VinW + 2;
  localparam int unsigned CompareW = ErrW + 1;
  localparam int unsigned LimitCountW = $bits(limit_cfg_i.ov_count);
  localparam int unsigned Ramp2FracW = 8;
  localparam int unsigned Ramp1Shift = Ramp1AccW - CtrlW;
  localparam int unsigned Ramp1SumW = Ramp1AccW + 2;
  localparam logic signed [Ramp1AccW-1:0] Ramp1Max = {1'b0, {(Ramp1AccW - 1) {1'b1}}};
  localparam logic signed [Ramp1AccW-1:0] Ramp1Min = {1'b1, {(Ramp1AccW - 1) {1'b0}}};
  localparam logic signed [CtrlW-1:0] CtrlMax = {1'b0, {(CtrlW - 1) {1'b1}}};
  localparam logic signed [CtrlW-1:0] CtrlMin = {1'b1, {(CtrlW - 1) {1'b0}}};

  logic                          rail_active;
  logic                          boost_allowed;
  logic                          integ_frozen;
  logic signed [   CompareW-1:0] err_wide;
  logic signed [   CompareW-1:0] boost_on_level;
  logic signed [   CompareW-1:0] boost_off_level;
  logic signed [   CompareW-1:0] ov_level;
  logic signed [   CompareW-1:0] uv_level;
  logic signed [     IntegW-1:0] integ_limit;
  logic signed [    PidSumW-1:0] pid_sum_expected;
  logic signed [  UnscaledW-1:0] pid_unscaled_expected;
  logic signed [     IntegW-1:0] pid_cand_clamped;
  logic signed [     IntegW-1:0] integ_held;
  logic signed [  Ramp1AccW-1:0] ramp1_prod_expected;
  logic signed [  Ramp2AccW-1:0] ramp2_fallen;
  logic signed [  Ramp2AccW-1:0] ramp2_expected;
  logic signed [      RampW-1:0] ramp_sum_expected;
  logic                          boost_release;
  logic signed [     SlopeW-1:0] ramp_slope_expected;
  logic signed [  Ramp1SumW-1:0] ramp1_leak_expected;
  logic signed [  Ramp1SumW-1:0] ramp1_sum_expected;
  logic signed [     IntegW-1:0] pid_cand_expected;
  logic signed [  Ramp2AccW-1:0] ramp2_floor_level;
  logic signed [  Ramp2AccW-1:0] ramp2_start_level;
  logic signed [  Ramp2AccW-1:0] ramp2_slope_step;
  logic        [           12:0] settle_run_d;
  logic        [           12:0] settle_run_q;
  logic        [           12:0] settle_need;
  logic                          settle_band;
  logic                          boost_armed_q;
  logic        [            2:0] trigger_past_q;
  logic                          loop_saturated;
  logic                          boost_due;
  logic signed [   CompareW-1:0] rise_limit_q;
  logic                          rise_over;
  logic        [LimitCountW-1:0] ov_run_q;
  logic        [LimitCountW-1:0] uv_run_q;
  logic        [LimitCountW-1:0] ov_need;
  logic        [LimitCountW-1:0] uv_need;

  // Saturate S >>> 8 to 16 bits
  function automatic logic signed [CtrlW-1:0] saturate(input logic signed [UnscaledW-1:0] value);
    if (value > UnscaledW'(CtrlMax)) begin
      return CtrlMax;
    end else if (value < UnscaledW'(CtrlMin)) begin
      return CtrlMin;
    end
    return value[CtrlW-1:0];
  endfunction

  // Clamp an integrator value to plus or minus the limit
  function automatic logic signed [IntegW-1:0] clamp(input logic signed [IntegW-1:0] value,
                                                     input logic signed [IntegW-1:0] limit);
    if (value > limit) begin
      return limit;
    end else if (value < -limit) begin
      return -limit;
    end
    return value;
  endfunction

  // Saturate the term-one sum to 32 bits
  function automatic logic signed [Ramp1AccW-1:0] saturate32(
      input logic signed [Ramp1SumW-1:0] value);
    if (value > Ramp1SumW'(Ramp1Max)) begin
      return Ramp1Max;
    end else if (value < Ramp1SumW'(Ramp1Min)) begin
      return Ramp1Min;
    end
    return value[Ramp1AccW-1:0];
  endfunction

  // Decode the rail state
  assign rail_active   = (fault_ctrl_i.rail_state == RAIL_SOFTSTART) ||
                         (fault_ctrl_i.rail_state == RAIL_REGULATE);
  assign boost_allowed = loop_cfg_i.boost_en && (fault_ctrl_i.rail_state == RAIL_REGULATE);

  // Derive the expected levels
  assign integ_frozen = vloop_seq_i.boost || fault_ctrl_i.integ_hold;
  assign err_wide = CompareW'(err_sample_q0_i);
  assign boost_on_level = CompareW'(loop_cfg_i.boost_on);
  assign boost_off_level = CompareW'(loop_cfg_i.boost_off);
  assign ov_level = -CompareW'(limit_cfg_i.ov_threshold);
  assign uv_level = CompareW'(limit_cfg_i.uv_threshold);
  assign integ_limit = IntegW'({loop_cfg_i.int_limit, {PidFracW{1'b0}}});
  assign ramp2_floor_level = Ramp2AccW'(loop_cfg_i.ramp2_floor) <<< Ramp2FracW;
  assign ramp2_start_level = Ramp2AccW'(loop_cfg_i.ramp2_start) <<< Ramp2FracW;
  assign ramp2_slope_step = Ramp2AccW'(loop_cfg_i.ramp2_slope);

  // Sum the five PID terms directly
  assign pid_sum_expected = PidSumW'(pid_p_q1_i) + PidSumW'(pid_d_q1_i) - PidSumW'(dprev_i) +
                            PidSumW'(integ_i) + PidSumW'(pid_iin_q1_i);
  assign pid_cand_expected = integ_i + IntegW'(pid_iin_q1_i);
  assign pid_unscaled_expected = UnscaledW'(pid_sum_expected >>> PidFracW);

  // Clamp the candidate, and the integrator as it stands
  assign pid_cand_clamped = clamp(pid_cand_q2_i, integ_limit);
  assign integ_held = clamp(integ_i, integ_limit);

  // Form s(t) from the phase counts, Vin and the reference
  assign ramp_slope_expected = SlopeW'($countones(
      ontime_out_i.on
  )) * SlopeW'(ontime_out_i.vin_avg) - SlopeW'($countones(
      seq_out_i.active
  )) * SlopeW'(ref_out_i.code >> 3);

  // Accumulate term one with leak, before saturation
  always_comb begin
    ramp1_leak_expected = '0;
    if (loop_cfg_i.ramp1_leak != '0) begin
      ramp1_leak_expected = Ramp1SumW'(ramp1_acc_i) >>> loop_cfg_i.ramp1_leak;
    end
  end

  assign ramp1_sum_expected = Ramp1SumW'(ramp1_acc_i) + Ramp1SumW'(ramp1_prod_i) -
                              ramp1_leak_expected;

  // Scale s(t), step term two and add the terms
  assign ramp1_prod_expected = Ramp1AccW'(ramp_slope_i * $signed({1'b0, loop_cfg_i.ramp1_gain}));
  assign ramp2_fallen = ramp2_acc_i - ramp2_slope_step;
  assign ramp2_expected = (ramp2_fallen < ramp2_floor_level) ? ramp2_floor_level : ramp2_fallen;
  assign ramp_sum_expected = RampW'(ramp1_acc_i >>> Ramp1Shift) + RampW'(ramp2_acc_i >>> Ramp2FracW);

  // Release boost on a sample below OFF or outside REGULATE
  assign boost_release = !boost_allowed || (err_valid_q0_i && err_wide < boost_off_level);

  // Keep the triggers of the last three edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trigger_past_q <= '0;
    end else begin
      trigger_past_q <= {trigger_past_q[1:0], vloop_seq_i.trigger};
    end
  end

  // Triggers registered three edges apart in REGULATE saturate the loop
  assign loop_saturated = vloop_seq_i.trigger && trigger_past_q[2] &&
                          (fault_ctrl_i.rail_state == RAIL_REGULATE);

  // Keep ON above the sample that sets boost
  assign boost_due = err_valid_q0_i && boost_allowed && !vloop_seq_i.boost && boost_armed_q &&
                     !loop_saturated && err_wide > boost_on_level;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rise_limit_q <= '0;
    end else if (boost_due) begin
      rise_limit_q <= err_wide + boost_on_level;
    end
  end

  assign rise_over = err_valid_q0_i && vloop_seq_i.boost && err_wide > rise_limit_q;

  // Count in-band samples in a row with boost low, arm boost on the last one
  // that SETTLE asks for, and disarm it on a sample below -ON, a saturation or
  // a rise past the limit under boost
  assign settle_band = (err_wide <= boost_off_level) && (-err_wide <= boost_off_level) &&
                       (err_wide <= boost_on_level) && (-err_wide <= boost_on_level);
  assign settle_need = 13'((loop_cfg_i.boost_settle + 8'd4) * 16);
  assign settle_run_d = (vloop_seq_i.boost || !settle_band) ? 13'd0 :
                        (settle_run_q == 13'd4096) ? settle_run_q : settle_run_q + 13'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_run_q  <= '0;
      boost_armed_q <= 1'b1;
    end else begin
      if (loop_saturated) begin
        settle_run_q <= '0;
      end else if (err_valid_q0_i) begin
        settle_run_q <= settle_run_d;
      end
      if (loop_saturated) begin
        boost_armed_q <= 1'b0;
      end else if (err_valid_q0_i && -err_wide > boost_on_level) begin
        boost_armed_q <= 1'b0;
      end else if (rise_over) begin
        boost_armed_q <= 1'b0;
      end else if (err_valid_q0_i && settle_run_d >= settle_need) begin
        boost_armed_q <= 1'b1;
      end
    end
  end

  // Take a COUNT of 0 as 1
  assign ov_need = (limit_cfg_i.ov_count == '0) ? LimitCountW'(1) : limit_cfg_i.ov_count;
  assign uv_need = (limit_cfg_i.uv_count == '0) ? LimitCountW'(1) : limit_cfg_i.uv_count;

  // Count runs of samples beyond the voltage limits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ov_run_q <= '0;
      uv_run_q <= '0;
    end else if (err_valid_q0_i) begin
      if (err_wide < ov_level) begin
        ov_run_q <= (ov_run_q == '1) ? ov_run_q : ov_run_q + 1'b1;
      end else begin
        ov_run_q <= '0;
      end
      if (err_wide > uv_level) begin
        uv_run_q <= (uv_run_q == '1) ? uv_run_q : uv_run_q + 1'b1;
      end else begin
        uv_run_q <= '0;
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  // Reset is asynchronous in the design and only disables the checks here
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // Safe point and sample register
  loop_safe_a :
  assert property (loop_safe_i == (adc_err_valid_i || !rail_active))
  else $error("loop_safe_o does not follow the sample strobe and rail state");

  sample_valid_a :
  assert property (vloop_fault_i.sample_valid == $past(adc_err_valid_i))
  else $error("sample_valid is not the registered sample strobe");

  sample_value_a :
  assert property (vloop_fault_i.sample_valid |-> vloop_fault_i.sample == $past(adc_err_sample_i))
  else $error("fault sample is not the registered error sample");

  // Samples one cycle apart would read I and D_prev before the previous
  // sample's update, so the PID needs a gap of at least one cycle.
  sample_spacing_m :
  assume property (adc_err_valid_i |=> !adc_err_valid_i)
  else $error("error samples in consecutive cycles");

  // PID sum and integrator
  pid_sum_a :
  assert property (pid_valid_q1_i |=> pid_unscaled_q2_i == $past(pid_unscaled_expected))
  else $error("registered sum is not (P + D - D_prev + I + I_in) >>> 8");

  pid_cand_a :
  assert property (pid_valid_q1_i |=> pid_cand_q2_i == $past(pid_cand_expected))
  else $error("integrator candidate is not I + I_in");

  integ_update_a :
  assert property (pid_valid_q2_i && running_i |=> integ_i == $past(pid_cand_clamped))
  else $error("integrator is not the clamped candidate");

  // PID output
  u_saturated_a :
  assert property (pid_valid_q2_i && running_i |=> u_q3_i == saturate($past(pid_unscaled_q2_i)))
  else $error("u is not S >>> 8 saturated to 16 bits");

  pid_idle_a :
  assert property (!running_i |=> u_q3_i == '0 && integ_i == '0 && dprev_i == '0)
  else $error("u, I or D_prev not cleared while the rail is not running");

  u_latency_a :
  assert property ($changed(u_q3_i) |-> $past(err_valid_q0_i, 3) || $past(!running_i))
  else $error("u changed other than three edges after a sample");

  integ_limit_a :
  assert property (pid_valid_q2_i && running_i |=> integ_i == clamp(integ_i, $past(integ_limit)))
  else $error("integrator outside plus or minus INT_LIMIT << 8");

  // Sample taken while frozen, with the rail running until its update
  sequence frozen_sample_s; err_valid_q0_i && integ_frozen ##1 running_i ##1 running_i; endsequence

  integ_frozen_a :
  assert property (frozen_sample_s |=> integ_i == $past(integ_held))
  else $error("integrator moved on a sample taken under boost or hold");

  // Ramp terms
  ramp_idle_a :
  assert property (!running_i |=> ramp1_acc_i == '0 && ramp2_acc_i == $past(ramp2_floor_level))
  else $error("ramp accumulators not at rest while the rail is not running");

  ramp_slope_a :
  assert property (ramp_slope_i == $past(ramp_slope_expected))
  else $error("registered s(t) is not n_on x Vavg - n_act x (R >> 3)");

  ramp1_prod_a :
  assert property (ramp1_prod_i == $past(ramp1_prod_expected))
  else $error("ramp term one product is not GAIN x s");

  ramp1_acc_a :
  assert property (running_i |=> ramp1_acc_i == $past(saturate32(ramp1_sum_expected)))
  else $error("ramp term one is not A1 + GAIN x s - leak(A1), saturated to 32 bits");

  ramp2_floor_a :
  assert property (!vloop_seq_i.trigger |=> ramp2_acc_i >= $past(ramp2_floor_level))
  else $error("ramp term two below its floor");

  ramp2_fall_a :
  assert property (running_i && !vloop_seq_i.trigger |=> ramp2_acc_i == $past(ramp2_expected))
  else $error("ramp term two did not fall by SLOPE or stop at the floor");

  ramp2_restart_a :
  assert property (running_i && vloop_seq_i.trigger |=> ramp2_acc_i == $past(ramp2_start_level))
  else $error("ramp term two did not restart at START after a trigger");

  ramp_sum_a :
  assert property (ramp_q4_i == $past(ramp_sum_expected))
  else $error("ramp is not the registered sum of the two terms");

  // Trigger
  trigger_pulse_a :
  assert property (vloop_seq_i.trigger |=> !vloop_seq_i.trigger)
  else $error("trigger wider than one cycle");

  trigger_running_a :
  assert property (!running_i |=> !vloop_seq_i.trigger)
  else $error("trigger while the rail is not running");

  trigger_cause_a :
  assert property (vloop_seq_i.trigger |-> $past(RampW'(u_q3_i) > ramp_q4_i) && $past(trig_armed_i))
  else $error("trigger without u above the ramp while armed");

  trigger_holdoff_a :
  assert property (vloop_seq_i.trigger |=> !vloop_seq_i.trigger ##1 !vloop_seq_i.trigger)
  else $error("trigger within two edges of the last one");

  trigger_rearm_a :
  assert property (vloop_seq_i.trigger |=> ##1 trig_armed_i)
  else $error("comparator not armed again two edges after a trigger");

  trigger_latency_a :
  assert property (err_valid_q0_i ##3 (trig_above_i && running_i && trig_armed_i) |=>
                   vloop_seq_i.trigger)
  else $error("sample above the ramp gave no trigger four edges after it was registered");

  // Boost
  boost_state_a :
  assert property (vloop_seq_i.boost |-> $past(boost_allowed))
  else $error("boost outside REGULATE or with BOOST_CFG.EN clear");

  boost_set_a :
  assert property (err_valid_q0_i && boost_allowed && boost_armed_q && !loop_saturated &&
                   err_wide > boost_on_level |=> vloop_seq_i.boost)
  else $error("boost not set by a sample above ON");

  boost_saturated_a :
  assert property (loop_saturated && !vloop_seq_i.boost |=> !vloop_seq_i.boost)
  else $error("boost set in a cycle with triggers three edges apart");

  boost_saturated_disarm_a :
  assert property (loop_saturated |=> !vloop_seq_i.boost_armed)
  else $error("boost still armed after triggers three edges apart");

  boost_rise_disarm_a :
  assert property (rise_over |=> !vloop_seq_i.boost_armed)
  else $error("boost still armed after the error rose by more than ON under boost");

  boost_armed_a :
  assert property (vloop_seq_i.boost_armed == boost_armed_q)
  else $error("boost arming state differs from the settle run and disarm rules");

  boost_disarmed_a :
  assert property (err_valid_q0_i && !vloop_seq_i.boost && !boost_armed_q |=> !vloop_seq_i.boost)
  else $error("boost set after an overshoot before the error settled");

  boost_clear_a :
  assert property (err_valid_q0_i && boost_allowed && err_wide <= boost_on_level &&
                   err_wide < boost_off_level |=> !vloop_seq_i.boost)
  else $error("boost not cleared by a sample below OFF");

  boost_rise_a :
  assert property ($rose(
      vloop_seq_i.boost
  ) |-> $past(
      err_valid_q0_i && boost_armed_q && !loop_saturated && err_wide > boost_on_level
  ))
  else $error("boost rose without a sample above ON");

  boost_fall_a :
  assert property ($fell(vloop_seq_i.boost) |-> $past(boost_release))
  else $error("boost fell without a sample below OFF");

  // Voltage flags
  ov_flag_a :
  assert property (vloop_fault_i.ov == (ov_run_q >= ov_need))
  else $error("ov flag does not match the run of samples below -THRESHOLD");

  uv_flag_a :
  assert property (vloop_fault_i.uv == (uv_run_q >= uv_need))
  else $error("uv flag does not match the run of samples above THRESHOLD");

endmodule
