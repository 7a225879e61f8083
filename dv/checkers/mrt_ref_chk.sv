// Reference checker

module mrt_ref_chk
  import mrt_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input mrt_pkg::ref_cfg_t    ref_cfg_i,
    // verilator lint_off UNUSEDSIGNAL
    // The control bundle is shared, and the checks read only the rail state
    // and the soft-start restart.
    input mrt_pkg::fault_ctrl_t fault_ctrl_i,
    // verilator lint_on UNUSEDSIGNAL
    input mrt_pkg::ref_out_t    ref_out_i
);

  localparam int unsigned TickW = $bits(ref_cfg_i.tick_div);
  localparam int unsigned GapW = TickW + 1;

  logic             rail_softstart;
  logic             rail_regulate;
  logic             rail_active;
  logic             rail_softstart_q;
  logic             softstart_entry;
  logic [ RefW-1:0] code_limit;
  logic [ RefW-1:0] code_step;
  logic [ RefW-1:0] code_ceiling;
  logic [ GapW-1:0] tick_period;
  logic [ GapW-1:0] tick_gap_q;
  logic             tick_seen_q;
  logic             tick_div_steady_q;
  logic [TickW-1:0] tick_div_q;

  // Derive the expected limits
  assign rail_softstart = (fault_ctrl_i.rail_state == RAIL_SOFTSTART);
  assign rail_regulate = (fault_ctrl_i.rail_state == RAIL_REGULATE);
  assign rail_active = rail_softstart || rail_regulate;
  assign softstart_entry = rail_softstart && !rail_softstart_q;
  assign code_limit = rail_softstart ? ref_cfg_i.vboot : ref_cfg_i.vid_target;
  assign code_step = RefW'(rail_softstart ? ref_cfg_i.ss_step : ref_cfg_i.slew_step);
  assign code_ceiling    = (ref_cfg_i.vboot > ref_cfg_i.vid_target) ? ref_cfg_i.vboot :
                                                                      ref_cfg_i.vid_target;
  assign tick_period = GapW'(ref_cfg_i.tick_div) + 1'b1;

  // Measure the gap between ticks while TICK_DIV holds still
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_softstart_q  <= 1'b0;
      tick_div_q        <= '0;
      tick_gap_q        <= '0;
      tick_seen_q       <= 1'b0;
      tick_div_steady_q <= 1'b0;
    end else begin
      rail_softstart_q <= rail_softstart;
      tick_div_q       <= ref_cfg_i.tick_div;
      if (ref_out_i.us_tick) begin
        tick_gap_q        <= GapW'(1);
        tick_seen_q       <= 1'b1;
        tick_div_steady_q <= 1'b1;
      end else begin
        tick_gap_q <= (tick_gap_q == '1) ? tick_gap_q : tick_gap_q + 1'b1;
        if (ref_cfg_i.tick_div != tick_div_q) begin
          tick_div_steady_q <= 1'b0;
        end
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  // Reset is asynchronous in the design and only disables the checks here
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // Microsecond tick
  tick_period_a :
  assert property (ref_out_i.us_tick && tick_seen_q && tick_div_steady_q && $stable(
      ref_cfg_i.tick_div
  ) |-> tick_gap_q == tick_period)
  else $error("microsecond tick not one cycle in TICK_DIV + 1");

  tick_missing_a :
  assert property (!(tick_seen_q && tick_div_steady_q && $stable(
      ref_cfg_i.tick_div
  ) && tick_gap_q > tick_period))
  else $error("microsecond tick missing");

  // Code outside SOFTSTART and REGULATE
  code_idle_a :
  assert property (!rail_active |=> ref_out_i.code == '0)
  else $error("reference code not 0 outside SOFTSTART and REGULATE");

  // Rising code
  code_rise_a :
  assert property (ref_out_i.code > $past(
      ref_out_i.code
  ) |-> $past(
      ref_out_i.us_tick && rail_active
  ) && ref_out_i.code - $past(
      ref_out_i.code
  ) <= $past(
      code_step
  ) && ref_out_i.code <= $past(
      code_limit
  ))
  else $error("reference code rose off a tick, by more than the step or past its target");

  code_ceiling_a :
  assert property (ref_out_i.code > $past(ref_out_i.code) |-> ref_out_i.code <= $past(code_ceiling))
  else $error("reference code rose above max(VBOOT, VID_TARGET)");

  // Falling code
  code_fall_a :
  assert property (ref_out_i.code < $past(
      ref_out_i.code
  ) |-> ref_out_i.code == '0 || $past(
      softstart_entry
  ) || ($past(
      rail_softstart && ref_out_i.us_tick
  ) && ref_out_i.code == $past(
      ref_cfg_i.vboot
  )) || ($past(
      rail_regulate && ref_out_i.us_tick
  ) && $past(
      ref_out_i.code
  ) - ref_out_i.code <= $past(
      code_step
  ) && ref_out_i.code >= $past(
      ref_cfg_i.vid_target
  )))
  else $error("reference code fell other than by a restart, a lower VBOOT or a slew");

  // Soft-start done and ramping
  ss_done_state_a :
  assert property (ref_out_i.ss_done |-> rail_active)
  else $error("ss_done outside SOFTSTART and REGULATE");

  ss_done_rise_a :
  assert property ($rose(
      ref_out_i.ss_done
  ) |-> $past(
      rail_softstart
  ) && ref_out_i.code == $past(
      ref_cfg_i.vboot
  ))
  else $error("ss_done rose without the code reaching VBOOT in SOFTSTART");

  ss_done_hold_a :
  assert property (ref_out_i.ss_done && !(rail_softstart && fault_ctrl_i.ss_restart) |=>
                   ref_out_i.ss_done || !rail_active)
  else $error("ss_done fell while the rail stayed in SOFTSTART or REGULATE");

  ramping_a :
  assert property (ref_out_i.ramping == (rail_regulate && ref_out_i.code != ref_cfg_i.vid_target))
  else $error("ramping does not show the code away from VID_TARGET in REGULATE");

endmodule
