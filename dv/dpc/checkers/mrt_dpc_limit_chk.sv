// Limiter checker

// verilator lint_off SYNCASYNCNET
// The assertions are disabled by the asynchronous reset of the design they watch.

module mrt_dpc_limit_chk
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // verilator lint_off UNUSEDSIGNAL
    // Bundles are bound whole, and only the fields under check are read.
    input dpc_glb_cfg_t                      regs_lim_glb_i,
    input dpc_time_t                         regs_lim_time_i,
    input dpc_lim_pkg_cfg_t                  regs_lim_pkg_cfg_i,
    input dpc_lim_dom_cfg_t [NumDomains-1:0] regs_lim_dom_cfg_i,
    input logic                              pwr_lim_avg_done_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic                                    lim_regs_apply_o,
    input logic         [NumDomains-1:0][CapW-1:0] cap_value_o,
    input logic         [NumDomains-1:0]           cap_update_o,
    input logic         [NumDomains-1:0][CapW-1:0] lim_all_cap_o,
    input logic         [NumDomains-1:0]           lim_thr_floor_o,
    input dpc_log_req_t [NumDomains-1:0]           lim_log_floor_o,

    // Internal: the cycle in which caps are computed, and stale and unmasked as sampled at the tick
    input logic                  dom_cap_step,
    input logic [NumDomains-1:0] stale_q,
    input logic [NumDomains-1:0] in_pass_q,

    // Internal: the integrator write-back of one loop
    input logic                         write,
    input logic                         write_loop_in_pass,
    input logic                         hold,
    input logic        [      CapW-1:0] applied,
    input logic signed [2*CoefW-1:0]    write_prop,
    input logic                         write_pos,
    input logic        [CapW+16-1:0]    integrator_d
);

  logic [NumDomains-1:0] chk_active;

  assign chk_active = {NumDomains{regs_lim_glb_i.enable}} & regs_lim_glb_i.domain_mask[NumDomains-1:0];

  logic chk_done_q;
  logic chk_apply_q;
  logic chk_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_done_q   <= 1'b0;
      chk_apply_q  <= 1'b0;
      chk_enable_q <= 1'b0;
    end else begin
      chk_done_q   <= pwr_lim_avg_done_i;
      chk_apply_q  <= lim_regs_apply_o;
      chk_enable_q <= regs_lim_glb_i.enable;
    end
  end

  // Count cycles since the last pass started
  localparam int unsigned PassCycles = 2 * (NumDomains + NumPkgLoops) + 6;
  localparam int unsigned GapW = $clog2(PassCycles + 1);

  logic [GapW-1:0] chk_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_gap_q <= GapW'(PassCycles);
    end else if (lim_regs_apply_o) begin
      chk_gap_q <= '0;
    end else if (!regs_lim_glb_i.enable) begin
      chk_gap_q <= GapW'(PassCycles);
    end else if (chk_gap_q != GapW'(PassCycles)) begin
      chk_gap_q <= chk_gap_q + 1'b1;
    end
  end

  // Passes never overlap
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lim_regs_apply_o |-> chk_gap_q >= GapW'(PassCycles - 1))
  else $error("limiter: a pass started while the last one ran");

  // Ticks follow the average updates, one cycle long, only while enabled
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lim_regs_apply_o |-> chk_done_q && !chk_apply_q && chk_enable_q)
  else $error("limiter: apply without a preceding average update");

  // After a write, a loop's output with the same proportional term lies from
  // its applied value to one raise step above it, and at the applied value
  // unless its error is positive, unless the integrator clipped
  localparam int unsigned ChkIntW = CapW + 16;
  localparam int unsigned ChkSumW = 2 * CoefW + 1;

  logic        [        CapW:0] chk_target;
  logic signed [ ChkSumW-1:0] chk_sum;
  logic signed [ChkSumW-17:0] chk_out;
  logic                         chk_clipped;

  assign chk_target = !write_pos ? {1'b0, applied} :
      ({1'b0, applied} + {1'b0, regs_lim_pkg_cfg_i.raise_step} > 9'd255) ? 9'd255 :
      {1'b0, applied} + {1'b0, regs_lim_pkg_cfg_i.raise_step};
  assign chk_sum = $signed({write_prop[2*CoefW-1], write_prop}) + $signed({1'b0, integrator_d});
  assign chk_out = chk_sum[ChkSumW-1:16];
  assign chk_clipped = integrator_d == '0 || integrator_d == {ChkIntW{1'b1}};

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write && write_loop_in_pass && !hold && !chk_clipped |->
      chk_out >= $signed({1'b0, applied}) && chk_out <= $signed({1'b0, chk_target}))
  else
    $error(
        "limiter: loop output %0d after write-back outside %0d to %0d", chk_out, applied, chk_target
    );

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    logic            chk_active_q;
    logic            chk_step_q;
    logic            chk_stale_q;
    logic [CapW-1:0] chk_cap_q;
    logic [CapW-1:0] chk_floor_q;
    logic [CapW-1:0] chk_sw_max_q;
    logic [CapW-1:0] chk_failsafe_q;
    logic [  CapW:0] chk_raise_bound_q;
    logic            chk_request_q;
    logic            chk_update_q;
    logic            chk_steady;
    logic            chk_written;

    // Values of the cycle before
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chk_active_q      <= 1'b0;
        chk_step_q        <= 1'b0;
        chk_stale_q       <= 1'b0;
        chk_cap_q         <= CapNone;
        chk_floor_q       <= '0;
        chk_sw_max_q      <= CapNone;
        chk_failsafe_q    <= CapNone;
        chk_raise_bound_q <= '0;
        chk_request_q     <= 1'b0;
        chk_update_q      <= 1'b0;
      end else begin
        chk_active_q      <= chk_active[d];
        chk_step_q        <= dom_cap_step && in_pass_q[d];
        chk_stale_q       <= stale_q[d];
        chk_cap_q         <= cap_value_o[d];
        chk_floor_q       <= regs_lim_dom_cfg_i[d].cap_floor;
        chk_sw_max_q      <= regs_lim_dom_cfg_i[d].sw_max;
        chk_failsafe_q    <= regs_lim_dom_cfg_i[d].failsafe_cap;
        chk_raise_bound_q <= {1'b0, cap_value_o[d]} + {1'b0, regs_lim_pkg_cfg_i.raise_step};
        chk_request_q     <= lim_thr_floor_o[d];
        chk_update_q      <= cap_update_o[d];
      end
    end

    assign chk_steady  = chk_active_q && chk_active[d];
    assign chk_written = chk_steady && chk_step_q;

    // Both cap ports carry the same value
    assert property (@(posedge clk_i) disable iff (!rst_ni) lim_all_cap_o[d] == cap_value_o[d])
    else $error("limiter: domain %0d cap ports differ", d);

    // Idle while disabled or masked
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !chk_active_q |->
        cap_value_o[d] == CapNone && !cap_update_o[d] && !lim_thr_floor_o[d] && !lim_log_floor_o[d].valid)
    else $error("limiter: domain %0d not idle after a clear", d);

    // A new cap lies between the floor and 255, and under the software maximum
    // and the fail-safe cap unless the floor is above them
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_written |-> cap_value_o[d] >= chk_floor_q &&
        (cap_value_o[d] <= chk_sw_max_q || cap_value_o[d] == chk_floor_q))
    else
      $error(
          "limiter: domain %0d cap %0d outside its floor or software maximum", d, cap_value_o[d]
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_written && chk_stale_q |->
        cap_value_o[d] <= chk_failsafe_q || cap_value_o[d] == chk_floor_q)
    else
      $error("limiter: domain %0d cap %0d above its fail-safe cap while stale", d, cap_value_o[d]);

    // A cap changes only with a pass, and rises by at most the raise step or to the floor
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_steady && !chk_step_q |-> cap_value_o[d] == chk_cap_q)
    else $error("limiter: domain %0d cap changed outside a pass", d);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_steady |-> {1'b0, cap_value_o[d]} <= chk_raise_bound_q || cap_value_o[d] == chk_floor_q)
    else $error("limiter: domain %0d cap rose by more than the raise step", d);

    // The strobe marks exactly the changes of an active domain, for one cycle
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_steady |-> cap_update_o[d] == (cap_value_o[d] != chk_cap_q))
    else $error("limiter: domain %0d strobe does not match a change of its cap", d);

    assert property (@(posedge clk_i) disable iff (!rst_ni) chk_update_q |-> !cap_update_o[d])
    else $error("limiter: domain %0d strobe longer than one cycle", d);

    // A floor request changes only with a pass, and logs each rise
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_steady && !chk_step_q |-> lim_thr_floor_o[d] == chk_request_q)
    else $error("limiter: domain %0d floor request changed outside a pass", d);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_steady |-> lim_log_floor_o[d].valid == (lim_thr_floor_o[d] && !chk_request_q))
    else $error("limiter: domain %0d floor log does not match a rise", d);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lim_log_floor_o[d].valid |->
        lim_log_floor_o[d].entry.cause == CAUSE_CAP_FLOOR &&
        lim_log_floor_o[d].entry.domain == DomainIdxW'(d) &&
        lim_log_floor_o[d].entry.time_stamp == regs_lim_time_i.now &&
        lim_log_floor_o[d].entry.duration == '0 && lim_log_floor_o[d].entry.level == '0 &&
        lim_log_floor_o[d].entry.deficit == '0)
    else $error("limiter: domain %0d floor log entry malformed", d);

    // A stale domain never holds a floor request after a pass
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_written && chk_stale_q |-> !lim_thr_floor_o[d])
    else $error("limiter: domain %0d floor request while stale", d);
  end

endmodule
