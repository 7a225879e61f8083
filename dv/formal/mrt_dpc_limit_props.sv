// Limiter cap proof harness

module mrt_dpc_limit_props
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned Domains = 1
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input dpc_glb_cfg_t                             glb_i,
    input dpc_time_t                                time_i,
    input dpc_lim_pkg_cfg_t                         pkg_cfg_i,
    input dpc_lim_dom_cfg_t [Domains-1:0]           dom_cfg_i,
    input dpc_meter_t       [Domains-1:0]           meter_i,
    input dpc_pkg_avg_t                             pkg_avg_i,
    input logic             [Domains-1:0][CurW-1:0] cur_avg_i,
    input logic                                     avg_done_i
);

  // Register the caps in cycle T + C + 5 of a pass, C loops
  localparam int unsigned CapStep = NumPkgLoops + Domains + 5;
  localparam int unsigned StepW = 5;

  logic                                 init_q = 1'b1;

  logic                                 apply;
  logic         [Domains-1:0][CapW-1:0] cap;
  logic         [Domains-1:0]           update;
  logic         [Domains-1:0][CapW-1:0] all_cap;
  logic         [Domains-1:0]           floor_request;
  dpc_log_req_t [Domains-1:0]           floor_log;

  mrt_dpc_limit #(
      .NumDomains(Domains)
  ) u_limit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .regs_lim_glb_i    (glb_i),
      .regs_lim_time_i   (time_i),
      .regs_lim_pkg_cfg_i(pkg_cfg_i),
      .regs_lim_dom_cfg_i(dom_cfg_i),
      .pwr_lim_meter_i   (meter_i),
      .pwr_lim_pkg_avg_i (pkg_avg_i),
      .pwr_lim_cur_avg_i (cur_avg_i),
      .pwr_lim_avg_done_i(avg_done_i),
      .lim_regs_apply_o  (apply),
      .cap_value_o       (cap),
      .cap_update_o      (update),
      .lim_all_cap_o     (all_cap),
      .lim_thr_floor_o   (floor_request),
      .lim_log_floor_o   (floor_log)
  );

  // Start in reset
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Count the cycles of a pass from its control tick
  logic [StepW-1:0] since_tick_q;
  logic [StepW-1:0] since_tick;

  assign since_tick = apply ? '0 : since_tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_tick_q <= '1;
    end else if (!glb_i.enable) begin
      since_tick_q <= '1;
    end else if (since_tick != '1) begin
      since_tick_q <= since_tick + 1'b1;
    end
  end

`ifdef MRT_DPC_LIM_LEMMAS
  always_comb begin
    if (!init_q && rst_ni) begin
      lemma_step : assert (!u_limit.busy_q || (since_tick_q == StepW'(u_limit.step_q)) || apply);
      lemma_idle :
      assert (u_limit.busy_q || (since_tick_q > StepW'(2 * (NumPkgLoops + Domains) + 5)));
      lemma_step_bound : assert (u_limit.step_q <= StepW'(2 * (NumPkgLoops + Domains) + 5));
      lemma_apply : assert (!apply || (u_limit.busy_q && (u_limit.step_q == '0)));
    end
  end
`endif

  for (genvar d = 0; d < Domains; d++) begin : g_domain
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
      end else if (apply) begin
        stale_tick_q <= meter_i[d].stale;
        in_pass_q    <= glb_i.domain_mask[d];
      end
    end

    assign live = glb_i.enable && glb_i.domain_mask[d];
    assign cap_cycle = live && in_pass_q && (since_tick == StepW'(CapStep));

    // Form the bounds from the settings of the cycle
    assign rise_sum = {1'b0, cap[d]} + {1'b0, pkg_cfg_i.raise_step};
    assign rise = rise_sum[CapW] ? CapNone : rise_sum[CapW-1:0];
    assign rise_bound = (rise > dom_cfg_i[d].cap_floor) ? rise : dom_cfg_i[d].cap_floor;
    assign sw_bound = (dom_cfg_i[d].sw_max > dom_cfg_i[d].cap_floor) ? dom_cfg_i[d].sw_max :
        dom_cfg_i[d].cap_floor;
    assign failsafe_bound = (dom_cfg_i[d].failsafe_cap > dom_cfg_i[d].cap_floor) ?
        dom_cfg_i[d].failsafe_cap : dom_cfg_i[d].cap_floor;

    // Register each cycle's bounds for the cycle that shows its cap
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
        prev_cap_q            <= cap[d];
        prev_floor_q          <= dom_cfg_i[d].cap_floor;
        prev_rise_bound_q     <= rise_bound;
        prev_sw_bound_q       <= sw_bound;
        prev_failsafe_bound_q <= failsafe_bound;
      end
    end

`ifndef MRT_DPC_LIM_REACH
    always_comb begin
      if (!init_q && rst_ni) begin
        lim_same_cap : assert (all_cap[d] == cap[d]);
        lim_clear : assert (prev_live_q || (cap[d] == CapNone));
        lim_cap_once_per_tick : assert (!prev_live_q || prev_cap_cycle_q || (cap[d] == prev_cap_q));
        lim_cap_floor : assert (!prev_cap_cycle_q || (cap[d] >= prev_floor_q));
        lim_cap_sw_max : assert (!prev_cap_cycle_q || (cap[d] <= prev_sw_bound_q));
        lim_cap_failsafe :
        assert (!(prev_cap_cycle_q && prev_stale_q) || (cap[d] <= prev_failsafe_bound_q));
        lim_raise_limit : assert (!prev_live_q || (cap[d] <= prev_rise_bound_q));
        lim_update_strobe : assert (update[d] == (prev_live_q && (cap[d] != prev_cap_q)));
      end
    end

`ifdef MRT_DPC_LIM_LEMMAS
    // Tie the pass timing and the tick samples to the limiter's registers
    // They name internal signals, so a renamed register fails the proof
    // rather than weakening it.
    always_comb begin
      if (!init_q && rst_ni) begin
        lemma_in_pass :
        assert (!u_limit.busy_q || !glb_i.enable || apply || (in_pass_q == u_limit.in_pass_q[d]));
        lemma_stale :
        assert (!u_limit.busy_q || !glb_i.enable || apply || !in_pass_q ||
                (stale_tick_q == u_limit.stale_q[d]));
      end
    end
`endif
`else
    // Show a cap that falls and then rises by exactly its raise step, below
    // 255 and above its floor: the task expects the assertion to fail
    logic reach_fall_q;
    logic reach_rise_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reach_fall_q <= 1'b0;
        reach_rise_q <= 1'b0;
      end else begin
        reach_fall_q <= reach_fall_q || (prev_cap_cycle_q && (cap[d] < prev_cap_q));
        reach_rise_q <= reach_rise_q || (reach_fall_q && prev_cap_cycle_q &&
            (cap[d] == prev_rise_bound_q) && (cap[d] > prev_cap_q) && (cap[d] != CapNone) &&
            (cap[d] > prev_floor_q));
      end
    end

    always_comb begin
      if (!init_q && rst_ni) begin
        reach_fall_and_rise : assert (!reach_rise_q);
      end
    end
`endif
  end

endmodule
