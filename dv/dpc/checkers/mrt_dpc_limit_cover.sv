// Limiter cover points

module mrt_dpc_limit_cover
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumDomains = 4,
    parameter int unsigned LoopW      = $clog2(NumPkgLoops + MaxDomains),
    parameter int unsigned OutW       = 2 * CoefW + 1 - 16
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                                                  clear,
    input logic             [NumDomains-1:0]                     clear_domain,
    input logic                                                  pwr_lim_avg_done_i,
    input logic                                                  period_wrap,
    input logic                                                  busy_q,
    input logic                                                  step_last,
    input logic                                                  lim_regs_apply_o,
    input dpc_lim_pkg_cfg_t                                      regs_lim_pkg_cfg_i,
    input dpc_lim_dom_cfg_t [NumDomains-1:0]                     regs_lim_dom_cfg_i,
    input logic             [NumDomains-1:0]                     stale_q,
    input logic             [NumDomains-1:0][CapW-1:0]           cap_value_o,
    input logic             [NumDomains-1:0]                     cap_update_o,
    input logic             [NumDomains-1:0]                     lim_thr_floor_o,
    input logic                                                  write,
    input logic             [     LoopW-1:0]                     write_loop,
    input logic                                                  hold,
    input logic signed      [      OutW-1:0]                     write_out,
    input logic             [      CapW-1:0]                     applied,
    input logic             [      CapW-1:0]                     write_rise,
    input logic                                                  write_pos,
    input logic                                                  write_loop_in_pass
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Keep the caps and floor requests of the cycle before
  logic [NumDomains-1:0][CapW-1:0] cap_q;
  logic [NumDomains-1:0]           floor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_q   <= '1;
      floor_q <= '0;
    end else begin
      cap_q   <= cap_value_o;
      floor_q <= lim_thr_floor_o;
    end
  end

  // Classify each cap change
  logic [CapW:0] raise_limit [NumDomains];
  logic          cap_fall;
  logic          cap_fall_past_step;
  logic          cap_raise_limited;
  logic          cap_raise_short;
  logic          cap_to_floor;
  logic          cap_to_failsafe;
  logic          cap_to_sw_max;
  logic          floor_released;

  always_comb begin
    cap_fall           = 1'b0;
    cap_fall_past_step = 1'b0;
    cap_raise_limited  = 1'b0;
    cap_raise_short    = 1'b0;
    cap_to_floor       = 1'b0;
    cap_to_failsafe    = 1'b0;
    cap_to_sw_max      = 1'b0;
    floor_released     = 1'b0;
    for (int d = 0; d < NumDomains; d++) begin
      raise_limit[d] = {1'b0, cap_q[d]} + {1'b0, regs_lim_pkg_cfg_i.raise_step};
      if (cap_update_o[d]) begin
        if (cap_value_o[d] < cap_q[d]) begin
          cap_fall = 1'b1;
          if ({1'b0, cap_value_o[d]} + {1'b0, regs_lim_pkg_cfg_i.raise_step} < {1'b0, cap_q[d]}) begin
            cap_fall_past_step = 1'b1;
          end
        end else if ({1'b0, cap_value_o[d]} == raise_limit[d]) begin
          cap_raise_limited = 1'b1;
        end else begin
          cap_raise_short = 1'b1;
        end
        if (cap_value_o[d] == regs_lim_dom_cfg_i[d].cap_floor) begin
          cap_to_floor = 1'b1;
        end
        if (stale_q[d] && regs_lim_dom_cfg_i[d].failsafe_cap != CapNone &&
            cap_value_o[d] == regs_lim_dom_cfg_i[d].failsafe_cap) begin
          cap_to_failsafe = 1'b1;
        end
        if (regs_lim_dom_cfg_i[d].sw_max != CapNone &&
            cap_value_o[d] == regs_lim_dom_cfg_i[d].sw_max) begin
          cap_to_sw_max = 1'b1;
        end
      end
      if (!clear && !clear_domain[d] && floor_q[d] && !lim_thr_floor_o[d]) begin
        floor_released = 1'b1;
      end
    end
  end

  // Control tick
  lim_control_tick : cover property (@(posedge clk_i) disable iff (!rst_ni) lim_regs_apply_o);
  lim_tick_skipped : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && pwr_lim_avg_done_i && period_wrap && busy_q && !step_last);

  // Cap changes
  lim_cap_fall : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && cap_fall);
  lim_cap_fall_past_step : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && cap_fall_past_step);
  lim_cap_raise_limited : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && regs_lim_pkg_cfg_i.raise_step != '0 && cap_raise_limited);
  lim_cap_raise_short : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && cap_raise_short);
  lim_cap_at_floor : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && cap_to_floor);
  lim_cap_at_failsafe : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && cap_to_failsafe);
  lim_cap_at_sw_max : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && cap_to_sw_max);

  // Floor request
  lim_floor_request : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && (lim_thr_floor_o & ~floor_q) != '0);
  lim_floor_release : cover property (@(posedge clk_i) disable iff (!rst_ni) floor_released);

  // Integrator write-back
  lim_loop_held_pkg : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && write && hold && write_loop < LoopW'(NumPkgLoops));
  lim_loop_held_cur : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && write && hold && write_loop >= LoopW'(NumPkgLoops) && write_loop_in_pass);
  lim_loop_below_cap : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && write && !hold && write_loop_in_pass && write_out < $signed(OutW'(applied)));
  lim_loop_integrates : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && write && !hold && write_loop_in_pass && write_out == $signed(OutW'(applied)) && applied < write_rise);
  lim_loop_headroom : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && write && !hold && write_loop_in_pass && write_out >= $signed(OutW'(applied)) && !(write_out == $signed(OutW'(applied)) && applied < write_rise) && write_pos);

endmodule
