// Limiter cap proof properties

module mrt_dpc_limit_formal_chk
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input dpc_glb_cfg_t                                regs_lim_glb_i,
    input dpc_lim_pkg_cfg_t                            regs_lim_pkg_cfg_i,
    input dpc_lim_dom_cfg_t [NumDomains-1:0]           regs_lim_dom_cfg_i,
    input dpc_meter_t       [NumDomains-1:0]           pwr_lim_meter_i,
    input logic                                        lim_regs_apply_o,
    input logic             [NumDomains-1:0][CapW-1:0] cap_value_o,
    input logic             [NumDomains-1:0]           cap_update_o,
    input logic             [NumDomains-1:0][CapW-1:0] lim_all_cap_o
);

  // Register the caps in cycle T + C + 5 of a pass, C loops
  localparam int unsigned CapStep = NumPkgLoops + NumDomains + 5;
  localparam int unsigned StepW = 5;

  default clocking cb @(posedge clk_i);
  endclocking

  // Reset is asynchronous in the design and only disables the checks here
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // Count the cycles of a pass from its control tick
  logic [StepW-1:0] since_tick_q;
  logic [StepW-1:0] since_tick;

  assign since_tick = lim_regs_apply_o ? '0 : since_tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_tick_q <= '1;
    end else if (!regs_lim_glb_i.enable) begin
      since_tick_q <= '1;
    end else if (since_tick != '1) begin
      since_tick_q <= since_tick + 1'b1;
    end
  end

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    // Take the domain's stale flag and mask in the tick cycle
    logic            stale_tick_q;
    logic            in_pass_q;
    logic            live;
    logic            cap_cycle;
    logic [  CapW:0] rise_sum;
    logic [CapW-1:0] rise;
    logic [CapW-1:0] rise_bound;
    logic [CapW-1:0] sw_bound;
    logic [CapW-1:0] failsafe_bound;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stale_tick_q <= 1'b0;
        in_pass_q    <= 1'b0;
      end else if (lim_regs_apply_o) begin
        stale_tick_q <= pwr_lim_meter_i[d].stale;
        in_pass_q    <= regs_lim_glb_i.domain_mask[d];
      end
    end

    assign live = regs_lim_glb_i.enable && regs_lim_glb_i.domain_mask[d];
    assign cap_cycle = live && in_pass_q && (since_tick == StepW'(CapStep));

    // Form the bounds from the settings of the cycle
    assign rise_sum = {1'b0, cap_value_o[d]} + {1'b0, regs_lim_pkg_cfg_i.raise_step};
    assign rise = rise_sum[CapW] ? CapNone : rise_sum[CapW-1:0];
    assign rise_bound = (rise > regs_lim_dom_cfg_i[d].cap_floor) ? rise :
        regs_lim_dom_cfg_i[d].cap_floor;
    assign sw_bound = (regs_lim_dom_cfg_i[d].sw_max > regs_lim_dom_cfg_i[d].cap_floor) ?
        regs_lim_dom_cfg_i[d].sw_max : regs_lim_dom_cfg_i[d].cap_floor;
    assign failsafe_bound =
        (regs_lim_dom_cfg_i[d].failsafe_cap > regs_lim_dom_cfg_i[d].cap_floor) ?
        regs_lim_dom_cfg_i[d].failsafe_cap : regs_lim_dom_cfg_i[d].cap_floor;

    // Register each cycle's bounds for the cycle that shows its cap
    // The checks compare registered copies rather than using past values of
    // names local to this loop, which Verilator's assertions mix up
    // between iterations.
    logic            prev_live_q;
    logic            prev_cap_cycle_q;
    logic            prev_stale_q;
    logic [CapW-1:0] prev_cap_q;
    logic [CapW-1:0] prev_floor_q;
    logic [CapW-1:0] prev_rise_bound_q;
    logic [CapW-1:0] prev_sw_bound_q;
    logic [CapW-1:0] prev_failsafe_bound_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prev_live_q           <= 1'b0;
        prev_cap_cycle_q      <= 1'b0;
        prev_stale_q          <= 1'b0;
        prev_cap_q            <= CapNone;
        prev_floor_q          <= '0;
        prev_rise_bound_q     <= CapNone;
        prev_sw_bound_q       <= CapNone;
        prev_failsafe_bound_q <= CapNone;
      end else begin
        prev_live_q           <= live;
        prev_cap_cycle_q      <= cap_cycle;
        prev_stale_q          <= stale_tick_q;
        prev_cap_q            <= cap_value_o[d];
        prev_floor_q          <= regs_lim_dom_cfg_i[d].cap_floor;
        prev_rise_bound_q     <= rise_bound;
        prev_sw_bound_q       <= sw_bound;
        prev_failsafe_bound_q <= failsafe_bound;
      end
    end

    lim_same_cap :
    assert property (lim_all_cap_o[d] == cap_value_o[d])
    else $error("domain %0d lim_all_cap_o differs from cap_value_o", d);

    lim_clear :
    assert property (!prev_live_q |-> cap_value_o[d] == CapNone)
    else $error("domain %0d cap not 255 after a cleared cycle", d);

    lim_cap_once_per_tick :
    assert property (prev_live_q && !prev_cap_cycle_q |-> cap_value_o[d] == prev_cap_q)
    else $error("domain %0d cap changed outside the cap cycle of a pass", d);

    lim_cap_floor :
    assert property (prev_cap_cycle_q |-> cap_value_o[d] >= prev_floor_q)
    else $error("domain %0d cap %0d below its floor %0d", d, cap_value_o[d], prev_floor_q);

    lim_cap_sw_max :
    assert property (prev_cap_cycle_q |-> cap_value_o[d] <= prev_sw_bound_q)
    else $error("domain %0d cap %0d above its software maximum and floor", d, cap_value_o[d]);

    lim_cap_failsafe :
    assert property (prev_cap_cycle_q && prev_stale_q |-> cap_value_o[d] <= prev_failsafe_bound_q)
    else
      $error("domain %0d cap %0d above its fail-safe cap and floor while stale", d, cap_value_o[d]);

    lim_raise_limit :
    assert property (prev_live_q |-> cap_value_o[d] <= prev_rise_bound_q)
    else
      $error(
          "domain %0d cap rose from %0d to %0d, more than the raise step",
          d,
          prev_cap_q,
          cap_value_o[d]
      );

    lim_update_strobe :
    assert property (cap_update_o[d] == (prev_live_q && (cap_value_o[d] != prev_cap_q)))
    else $error("domain %0d update strobe differs from a change of the cap", d);

    // Count what the run reached
    reach_rise_limited :
    cover property (prev_cap_cycle_q && (cap_value_o[d] == prev_rise_bound_q) &&
                    (cap_value_o[d] > prev_cap_q) && (cap_value_o[d] != CapNone));

    reach_floor :
    cover property (prev_cap_cycle_q && (cap_value_o[d] == prev_floor_q));

    reach_failsafe :
    cover property (prev_cap_cycle_q && prev_stale_q && (cap_value_o[d] == prev_failsafe_bound_q));
  end

endmodule
