// Limiter

module mrt_dpc_limit
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Settings and time base
    input dpc_glb_cfg_t                      regs_lim_glb_i,
    input dpc_time_t                         regs_lim_time_i,
    input dpc_lim_pkg_cfg_t                  regs_lim_pkg_cfg_i,
    input dpc_lim_dom_cfg_t [NumDomains-1:0] regs_lim_dom_cfg_i,

    // Meter
    input dpc_meter_t   [NumDomains-1:0]           pwr_lim_meter_i,
    input dpc_pkg_avg_t                            pwr_lim_pkg_avg_i,
    input logic         [NumDomains-1:0][CurW-1:0] pwr_lim_cur_avg_i,
    input logic                                    pwr_lim_avg_done_i,

    // Results
    output logic                                    lim_regs_apply_o,
    output logic         [NumDomains-1:0][CapW-1:0] cap_value_o,
    output logic         [NumDomains-1:0]           cap_update_o,
    output logic         [NumDomains-1:0][CapW-1:0] lim_all_cap_o,
    output logic         [NumDomains-1:0]           lim_thr_floor_o,
    output dpc_log_req_t [NumDomains-1:0]           lim_log_floor_o
);

  // Order loops: long and short package windows, then one per domain
  localparam int unsigned LoopLong = 0;
  localparam int unsigned LoopShort = 1;
  localparam int unsigned LoopCur = NumPkgLoops;
  localparam int unsigned NumLoops = NumPkgLoops + NumDomains;
  localparam int unsigned LoopW = $clog2(NumPkgLoops + MaxDomains);
  localparam int unsigned NumSlots = 1 << LoopW;

  // Keep integrators in 2^-16 cap codes
  localparam int unsigned IntFracW = 16;
  localparam int unsigned IntW = CapW + IntFracW;
  localparam int unsigned PropW = 2 * CoefW;
  localparam int unsigned SumW = PropW + 1;
  localparam int unsigned OutW = SumW - IntFracW;
  localparam logic [IntW-1:0] IntReset = {CapNone, {IntFracW{1'b0}}};
  localparam logic signed [SumW-1:0] IntMax = SumW'((1 << IntW) - 1);

  // Schedule the pass, in cycles after the control tick
  localparam int unsigned StepW = 5;
  localparam int unsigned StepIssue = 1;
  localparam int unsigned StepPkgCap = 7;
  localparam int unsigned StepDomCap = NumLoops + 5;
  localparam int unsigned StepWrite = NumLoops + 6;
  localparam int unsigned StepLast = 2 * NumLoops + 5;

  typedef enum logic [1:0] {
    BIND_LONG    = 2'd0,
    BIND_SHORT   = 2'd1,
    BIND_CURRENT = 2'd2
  } bind_e;

  function automatic logic [CapW-1:0] clip_cap(input logic signed [OutW-1:0] out);
    if (out < 0) begin
      return '0;
    end else if (out > $signed(OutW'(CapNone))) begin
      return CapNone;
    end
    return out[CapW-1:0];
  endfunction

  function automatic logic [CapW-1:0] min_cap(input logic [CapW-1:0] a, input logic [CapW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  function automatic logic [IntW-1:0] clip_integrator(input logic signed [SumW-1:0] sum);
    if (sum < 0) begin
      return '0;
    end else if (sum > IntMax) begin
      return IntMax[IntW-1:0];
    end
    return sum[IntW-1:0];
  endfunction

  // Bound a rise, formed in 9 bits
  function automatic logic [CapW-1:0] raise_bound(input logic [CapW-1:0] cap,
                                                  input logic [CapW-1:0] step);
    logic [CapW:0] sum;
    sum = {1'b0, cap} + {1'b0, step};
    return sum[CapW] ? CapNone : sum[CapW-1:0];
  endfunction

  // Clear with the enable and the mask
  logic                  clear;
  logic [NumDomains-1:0] clear_domain;

  assign clear = !regs_lim_glb_i.enable;
  assign clear_domain = ~regs_lim_glb_i.domain_mask[NumDomains-1:0];

  // Count updates to the control tick, skipped while a pass runs
  logic [CtlPeriodW-1:0] period_count_q;
  logic                  period_wrap;
  logic                  apply_d;
  logic                  apply_q;
  logic                  busy_q;
  logic [     StepW-1:0] step_q;
  logic                  step_last;

  assign period_wrap = period_count_q >= regs_lim_pkg_cfg_i.ctl_period_m1;
  assign step_last = step_q == StepW'(StepLast);
  assign apply_d = pwr_lim_avg_done_i && period_wrap && (!busy_q || step_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_count_q <= '0;
    end else if (clear) begin
      period_count_q <= '0;
    end else if (pwr_lim_avg_done_i) begin
      period_count_q <= period_wrap ? '0 : period_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q <= 1'b0;
      busy_q  <= 1'b0;
      step_q  <= '0;
    end else if (clear) begin
      apply_q <= 1'b0;
      busy_q  <= 1'b0;
      step_q  <= '0;
    end else begin
      apply_q <= apply_d;
      if (apply_d) begin
        busy_q <= 1'b1;
        step_q <= '0;
      end else if (busy_q) begin
        busy_q <= !step_last;
        step_q <= step_last ? '0 : step_q + 1'b1;
      end
    end
  end

  // Sample stale and unmasked domains in the tick cycle
  // A domain unmasked in the middle of a pass waits for the next pass, so a
  // pass never registers a cap or an integrator of a domain masked at its tick.
  logic [NumDomains-1:0] stale_q;
  logic [NumDomains-1:0] in_pass_q;
  logic                  pkg_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q   <= '0;
      in_pass_q <= '0;
    end else if (clear) begin
      stale_q   <= '0;
      in_pass_q <= '0;
    end else if (apply_q) begin
      for (int unsigned d = 0; d < NumDomains; d++) begin
        stale_q[d]   <= pwr_lim_meter_i[d].stale && !clear_domain[d];
        in_pass_q[d] <= !clear_domain[d];
      end
    end
  end

  assign pkg_hold = |stale_q;

  // Gather the operands of every loop slot
  logic       [NumSlots-1:0][PkgPowW-1:0] loop_limit;
  logic       [NumSlots-1:0][PkgPowW-1:0] loop_average;
  dpc_gains_t [NumSlots-1:0]              loop_gains;
  logic       [NumSlots-1:0][   IntW-1:0] integrator_q;

  always_comb begin
    loop_limit              = '0;
    loop_average            = '0;
    loop_gains              = '0;

    loop_limit[LoopLong]    = regs_lim_pkg_cfg_i.long_limit;
    loop_average[LoopLong]  = pwr_lim_pkg_avg_i.long_power;
    loop_gains[LoopLong]    = regs_lim_pkg_cfg_i.long_gains;

    loop_limit[LoopShort]   = regs_lim_pkg_cfg_i.short_limit;
    loop_average[LoopShort] = pwr_lim_pkg_avg_i.short_power;
    loop_gains[LoopShort]   = regs_lim_pkg_cfg_i.short_gains;

    for (int unsigned d = 0; d < NumDomains; d++) begin
      loop_limit[LoopCur+d]   = PkgPowW'(regs_lim_dom_cfg_i[d].cur_limit);
      loop_average[LoopCur+d] = PkgPowW'(pwr_lim_cur_avg_i[d]);
      loop_gains[LoopCur+d]   = regs_lim_dom_cfg_i[d].cur_gains;
    end
  end

  // Issue one loop per cycle to the PI engine
  logic                    issue;
  logic        [LoopW-1:0] issue_loop;
  logic                    valid_q4;
  logic        [LoopW-1:0] loop_q4;
  logic signed [PropW-1:0] prop_q4;
  logic        [ IntW-1:0] icand_q4;
  logic                    err_neg_q4;
  logic                    err_pos_q4;

  assign issue = busy_q && (step_q >= StepW'(StepIssue)) && (step_q < StepW'(StepIssue + NumLoops));
  assign issue_loop = LoopW'(step_q - StepW'(StepIssue));

  mrt_dpc_limit_pi #(
      .LoopW(LoopW),
      .IntW (IntW),
      .PropW(PropW)
  ) u_pi (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .issue_i     (issue),
      .issue_loop_i(issue_loop),
      .limit_i     (loop_limit),
      .average_i   (loop_average),
      .gains_i     (loop_gains),
      .integrator_i(integrator_q),
      .valid_q4_o  (valid_q4),
      .loop_q4_o   (loop_q4),
      .prop_q4_o   (prop_q4),
      .icand_q4_o  (icand_q4),
      .err_neg_q4_o(err_neg_q4),
      .err_pos_q4_o(err_pos_q4)
  );

  // Form each loop's output and keep it until write-back
  logic signed [SumW-1:0] out_sum;
  logic signed [OutW-1:0] out_full;

  assign out_sum = $signed(
      {prop_q4[PropW-1], prop_q4}
  ) + $signed(
      {{(SumW - IntW) {1'b0}}, icand_q4}
  );
  assign out_full = OutW'(out_sum >>> IntFracW);

  logic signed [NumSlots-1:0][ OutW-1:0] result_out_q;
  logic signed [NumSlots-1:0][PropW-1:0] result_prop_q;
  logic        [NumSlots-1:0][ IntW-1:0] result_icand_q;
  logic        [NumSlots-1:0]            result_neg_q;
  logic        [NumSlots-1:0]            result_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_out_q   <= '0;
      result_prop_q  <= '0;
      result_icand_q <= '0;
      result_neg_q   <= '0;
      result_pos_q   <= '0;
    end else if (clear) begin
      result_out_q   <= '0;
      result_prop_q  <= '0;
      result_icand_q <= '0;
      result_neg_q   <= '0;
      result_pos_q   <= '0;
    end else if (valid_q4) begin
      result_out_q[loop_q4]   <= out_full;
      result_prop_q[loop_q4]  <= prop_q4;
      result_icand_q[loop_q4] <= icand_q4;
      result_neg_q[loop_q4]   <= err_neg_q4;
      result_pos_q[loop_q4]   <= err_pos_q4;
    end
  end

  logic [CapW-1:0] out_long;
  logic [CapW-1:0] out_short;

  assign out_long  = clip_cap(result_out_q[LoopLong]);
  assign out_short = clip_cap(result_out_q[LoopShort]);

  // Set the package cap, before any domain's own limits, and keep its rate limit
  logic [CapW-1:0] pkg_cap_q;
  logic [CapW-1:0] pkg_rise;
  logic [CapW-1:0] pkg_rise_q;

  assign pkg_rise = raise_bound(pkg_cap_q, regs_lim_pkg_cfg_i.raise_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkg_cap_q <= CapNone;
    end else if (clear) begin
      pkg_cap_q <= CapNone;
    end else if (busy_q && (step_q == StepW'(StepPkgCap))) begin
      pkg_cap_q <= min_cap(min_cap(out_long, out_short), pkg_rise);
    end
  end

  // Keep the rate limit for the write-back, which a clear ends before it reads it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkg_rise_q <= CapNone;
    end else if (busy_q && (step_q == StepW'(StepPkgCap))) begin
      pkg_rise_q <= pkg_rise;
    end
  end

  // Register the package cap plus the raise step
  // The sum is registered a cycle after its cap to keep one add in the
  // write-back stage. The enable clear needs no term here, because the first
  // write-back after it comes long after the sum has followed its cap.
  logic [CapW-1:0] pkg_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkg_target_q <= CapNone;
    end else begin
      pkg_target_q <= raise_bound(pkg_cap_q, regs_lim_pkg_cfg_i.raise_step);
    end
  end

  // Set domain caps and detect floors
  logic  [NumDomains-1:0][       CapW-1:0] cap_q;
  logic  [NumDomains-1:0][       CapW-1:0] target_q;
  logic  [NumDomains-1:0][       CapW-1:0] rise_q;
  logic  [NumDomains-1:0]                  update_q;
  logic  [NumDomains-1:0]                  floor_q;
  logic  [NumDomains-1:0]                  floor_rise_q;
  logic  [NumDomains-1:0][FloorTicksW-1:0] floor_count_q;
  bind_e [NumDomains-1:0]                  floor_loop_q;
  logic                                    dom_cap_step;

  assign dom_cap_step = busy_q && (step_q == StepW'(StepDomCap));

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    logic  [       CapW-1:0] out_cur;
    logic  [       CapW-1:0] bound;
    logic  [       CapW-1:0] cap_d;
    logic  [       CapW-1:0] rise;
    bind_e                   binding;
    logic                    bind_neg;
    logic                    latched_pos;
    logic                    qualify;
    logic  [FloorTicksW-1:0] count_next;
    logic                    release_floor;
    logic                    raise_floor;

    // Bound and rate-limit the cap
    assign out_cur = clip_cap(result_out_q[LoopCur+d]);
    assign bound = min_cap(
        min_cap(
            pkg_cap_q, out_cur
        ),
        min_cap(
            regs_lim_dom_cfg_i[d].sw_max, stale_q[d] ? regs_lim_dom_cfg_i[d].failsafe_cap : CapNone)
    );
    assign rise = raise_bound(cap_q[d], regs_lim_pkg_cfg_i.raise_step);
    assign cap_d = (min_cap(
        bound, rise
    ) < regs_lim_dom_cfg_i[d].cap_floor) ? regs_lim_dom_cfg_i[d].cap_floor : min_cap(
        bound, rise
    );

    // Find the binding loop, long on a tie
    always_comb begin
      if (out_cur < min_cap(out_long, out_short)) begin
        binding  = BIND_CURRENT;
        bind_neg = result_neg_q[LoopCur+d];
      end else if (out_short < out_long) begin
        binding  = BIND_SHORT;
        bind_neg = result_neg_q[LoopShort];
      end else begin
        binding  = BIND_LONG;
        bind_neg = result_neg_q[LoopLong];
      end
    end

    always_comb begin
      case (floor_loop_q[d])
        BIND_SHORT:   latched_pos = result_pos_q[LoopShort];
        BIND_CURRENT: latched_pos = result_pos_q[LoopCur+d];
        default:      latched_pos = result_pos_q[LoopLong];
      endcase
    end

    // Raise or release the floor request
    assign qualify = !stale_q[d] && (cap_d == regs_lim_dom_cfg_i[d].cap_floor) && bind_neg;
    assign count_next = !qualify ? '0 :
        (floor_count_q[d] == {FloorTicksW{1'b1}}) ? floor_count_q[d] : floor_count_q[d] + 1'b1;
    assign release_floor = floor_q[d] && (stale_q[d] || latched_pos);
    assign raise_floor = !floor_q[d] && qualify && (regs_lim_pkg_cfg_i.floor_ticks != '0) &&
        (count_next >= regs_lim_pkg_cfg_i.floor_ticks);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cap_q[d]         <= CapNone;
        update_q[d]      <= 1'b0;
        floor_q[d]       <= 1'b0;
        floor_rise_q[d]  <= 1'b0;
        floor_count_q[d] <= '0;
        floor_loop_q[d]  <= BIND_LONG;
      end else if (clear || clear_domain[d]) begin
        cap_q[d]         <= CapNone;
        update_q[d]      <= 1'b0;
        floor_q[d]       <= 1'b0;
        floor_rise_q[d]  <= 1'b0;
        floor_count_q[d] <= '0;
        floor_loop_q[d]  <= BIND_LONG;
      end else if (dom_cap_step && in_pass_q[d]) begin
        cap_q[d]         <= cap_d;
        update_q[d]      <= cap_d != cap_q[d];
        floor_rise_q[d]  <= raise_floor;
        floor_count_q[d] <= release_floor ? '0 : count_next;
        if (release_floor) begin
          floor_q[d] <= 1'b0;
        end else if (raise_floor) begin
          floor_q[d]      <= 1'b1;
          floor_loop_q[d] <= binding;
        end
      end else begin
        update_q[d]     <= 1'b0;
        floor_rise_q[d] <= 1'b0;
      end
    end

    // Keep the rate limit for the write-back
    // A clear needs no term here. It sets the cap to 255, which is never below
    // a rate limit, so the write-back then ignores this value.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rise_q[d] <= CapNone;
      end else if (dom_cap_step && in_pass_q[d]) begin
        rise_q[d] <= rise;
      end
    end

    // Register the cap plus the raise step
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        target_q[d] <= CapNone;
      end else if (clear || clear_domain[d]) begin
        target_q[d] <= CapNone;
      end else begin
        target_q[d] <= raise_bound(cap_q[d], regs_lim_pkg_cfg_i.raise_step);
      end
    end
  end

  // Write back one integrator per cycle
  logic                    write;
  logic        [LoopW-1:0] write_loop;
  logic        [ CapW-1:0] applied;
  logic        [ CapW-1:0] target;
  logic        [ CapW-1:0] write_rise;
  logic                    hold;
  logic                    write_loop_in_pass;
  logic signed [ OutW-1:0] write_out;
  logic signed [PropW-1:0] write_prop;
  logic                    write_pos;
  logic signed [ SumW-1:0] track_applied_sum;
  logic signed [ SumW-1:0] track_target_sum;
  logic        [ IntW-1:0] track_applied;
  logic        [ IntW-1:0] track_target;
  logic        [ IntW-1:0] integrator_d;

  assign write = busy_q && (step_q >= StepW'(StepWrite));
  assign write_loop = LoopW'(step_q - StepW'(StepWrite));
  assign write_out = result_out_q[write_loop];
  assign write_prop = result_prop_q[write_loop];
  assign write_pos = result_pos_q[write_loop];

  always_comb begin
    applied            = pkg_cap_q;
    target             = pkg_target_q;
    write_rise         = pkg_rise_q;
    hold               = pkg_hold;
    write_loop_in_pass = 1'b1;
    for (int unsigned d = 0; d < NumDomains; d++) begin
      if (write_loop == LoopW'(LoopCur + d)) begin
        applied            = cap_q[d];
        target             = target_q[d];
        write_rise         = rise_q[d];
        hold               = stale_q[d];
        write_loop_in_pass = in_pass_q[d];
      end
    end
  end

  // Form both pull-back values in parallel, one add each
  assign track_applied_sum = $signed(
      {{(SumW - IntW) {1'b0}}, applied, {IntFracW{1'b0}}}
  ) - $signed(
      {write_prop[PropW-1], write_prop}
  );
  assign track_target_sum = $signed(
      {{(SumW - IntW) {1'b0}}, target, {IntFracW{1'b0}}}
  ) - $signed(
      {write_prop[PropW-1], write_prop}
  );
  assign track_applied = clip_integrator(track_applied_sum);
  assign track_target = clip_integrator(track_target_sum);

  // Integrate the loop that set the cap under its rate limit, and track every other loop
  // Only a loop with a positive error is kept a raise step above the cap. A
  // loop whose error turns negative must be able to take the cap at once.
  always_comb begin
    if (hold) begin
      integrator_d = integrator_q[write_loop];
    end else if (write_out < $signed(OutW'(applied))) begin
      integrator_d = track_applied;
    end else if ((write_out == $signed(OutW'(applied))) && (applied < write_rise)) begin
      integrator_d = result_icand_q[write_loop];
    end else if (write_pos) begin
      integrator_d = track_target;
    end else begin
      integrator_d = track_applied;
    end
  end

  for (genvar i = 0; i < NumSlots; i++) begin : g_integrator
    logic clear_loop;

    if (i >= LoopCur && i < NumLoops) begin : g_domain_clear
      assign clear_loop = clear_domain[i-LoopCur];
    end else begin : g_no_domain_clear
      assign clear_loop = 1'b0;
    end

    if (i < NumLoops) begin : g_used
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          integrator_q[i] <= IntReset;
        end else if (clear || clear_loop) begin
          integrator_q[i] <= IntReset;
        end else if (write && write_loop_in_pass && (write_loop == LoopW'(i))) begin
          integrator_q[i] <= integrator_d;
        end
      end
    end else begin : g_unused
      logic unused_clear;
      assign integrator_q[i] = IntReset;
      assign unused_clear = clear_loop;
    end
  end

  // Drive the outputs
  assign lim_regs_apply_o = apply_q;
  assign cap_value_o      = cap_q;
  assign cap_update_o     = update_q;
  assign lim_all_cap_o    = cap_q;
  assign lim_thr_floor_o  = floor_q;

  for (genvar d = 0; d < NumDomains; d++) begin : g_log
    always_comb begin
      lim_log_floor_o[d]                  = '0;
      lim_log_floor_o[d].valid            = floor_rise_q[d];
      lim_log_floor_o[d].entry.time_stamp = regs_lim_time_i.now;
      lim_log_floor_o[d].entry.cause      = CAUSE_CAP_FLOOR;
      lim_log_floor_o[d].entry.domain     = DomainIdxW'(d);
    end
  end

  // Sink the inputs that the limiter does not use
  logic unused_inputs;

  always_comb begin
    unused_inputs = regs_lim_time_i.us_tick ^ (^regs_lim_glb_i.tick_div) ^
        (^regs_lim_glb_i.prochot_min);
    for (int unsigned d = 0; d < NumDomains; d++) begin
      unused_inputs ^= ^{
        pwr_lim_meter_i[d].volt,
        pwr_lim_meter_i[d].current,
        pwr_lim_meter_i[d].power,
        pwr_lim_meter_i[d].cur_trip
      };
    end
    for (int unsigned d = NumDomains; d < MaxDomains; d++) begin
      unused_inputs ^= regs_lim_glb_i.domain_mask[d];
    end
  end

endmodule
