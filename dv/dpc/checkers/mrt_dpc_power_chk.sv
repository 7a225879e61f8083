// Power meter checker

// verilator lint_off SYNCASYNCNET
// The assertions are disabled by the asynchronous reset of the design they watch.

module mrt_dpc_power_chk
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // verilator lint_off UNUSEDSIGNAL
    // Bundles are bound whole, and only the fields under check are read.
    input dpc_glb_cfg_t                  regs_pwr_glb_i,
    input dpc_time_t                     regs_pwr_time_i,
    input dpc_pwr_cfg_t [NumDomains-1:0] regs_pwr_cfg_i,
    input dpc_pkg_cfg_t                  regs_pwr_pkg_cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input dpc_meter_t   [NumDomains-1:0]           pwr_all_meter_o,
    input logic                                    pwr_all_pkg_trip_o,
    input logic         [   PkgPowW-1:0]           pwr_regs_pkg_power_o,
    input logic         [   EnergyW-1:0]           pwr_regs_energy_o,
    input dpc_pkg_avg_t                            pwr_all_pkg_avg_o,
    input logic         [NumDomains-1:0][CurW-1:0] pwr_all_cur_avg_o,
    input logic                                    pwr_lim_avg_done_o,
    input dpc_log_req_t [NumDomains-1:0]           pwr_log_telem_lost_o,
    input dpc_log_req_t [NumDomains-1:0]           pwr_log_telem_returned_o,
    input dpc_log_req_t [NumDomains-1:0]           pwr_log_cur_trip_o,
    input dpc_log_req_t                            pwr_log_pkg_trip_o,

    // Internal: the live package power
    input logic [PkgPowW-1:0] pkg_power_q
);

  // Count clock edges in reset
  // The reset check waits for one edge in reset, because the flops take an
  // asynchronous reset only after the evaluation in which the reset falls, and
  // from a random start they take it at the first edge.
  logic [1:0] chk_reset_edges_q;

  initial chk_reset_edges_q = '0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      chk_reset_edges_q <= '0;
    end else if (chk_reset_edges_q != 2'd3) begin
      chk_reset_edges_q <= chk_reset_edges_q + 2'd1;
    end
  end

  // Results in reset
  logic chk_log_valid;

  always_comb begin
    chk_log_valid = pwr_log_pkg_trip_o.valid;
    for (int d = 0; d < NumDomains; d++) begin
      chk_log_valid |= pwr_log_telem_lost_o[d].valid | pwr_log_telem_returned_o[d].valid |
          pwr_log_cur_trip_o[d].valid;
    end
  end

  a_reset_clear :
  assert property (@(posedge clk_i) (!rst_ni && chk_reset_edges_q != '0) |->
      (pwr_all_meter_o == '0 && !pwr_all_pkg_trip_o && pwr_regs_pkg_power_o == '0 &&
       pwr_regs_energy_o == '0 && pwr_all_pkg_avg_o == '0 && pwr_all_cur_avg_o == '0 &&
       !pwr_lim_avg_done_o && !chk_log_valid))
  else $error("power meter results not clear in reset");

  localparam int unsigned HalfW = EnergyW / 2;
  localparam int unsigned UpdateCycles = NumDomains + 8;
  localparam int unsigned GapW = $clog2(UpdateCycles + 1);

  // Values of the cycle before
  logic                                    chk_enable_q;
  logic         [   EnergyW-1:0]           chk_energy_q;
  logic         [   PkgPowW-1:0]           chk_copy_power_q;
  dpc_pkg_avg_t                            chk_pkg_avg_q;
  logic         [NumDomains-1:0][CurW-1:0] chk_cur_avg_q;
  logic                                    chk_trip_q;
  logic         [   PkgPowW-1:0]           chk_power_q;
  logic         [   PkgPowW-1:0]           chk_peak_q;
  logic         [      GapW-1:0]           chk_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_enable_q     <= 1'b0;
      chk_energy_q     <= '0;
      chk_copy_power_q <= '0;
      chk_pkg_avg_q    <= '0;
      chk_cur_avg_q    <= '0;
      chk_trip_q       <= 1'b0;
      chk_power_q      <= '0;
      chk_peak_q       <= '0;
      chk_gap_q        <= GapW'(UpdateCycles);
    end else begin
      chk_enable_q     <= regs_pwr_glb_i.enable;
      chk_energy_q     <= pwr_regs_energy_o;
      chk_copy_power_q <= pwr_regs_pkg_power_o;
      chk_pkg_avg_q    <= pwr_all_pkg_avg_o;
      chk_cur_avg_q    <= pwr_all_cur_avg_o;
      chk_trip_q       <= pwr_all_pkg_trip_o;
      chk_power_q      <= pkg_power_q;
      chk_peak_q       <= regs_pwr_pkg_cfg_i.peak_power;
      if (pwr_lim_avg_done_o) begin
        chk_gap_q <= '0;
      end else if (chk_gap_q != GapW'(UpdateCycles)) begin
        chk_gap_q <= chk_gap_q + 1'b1;
      end
    end
  end

  // Both halves of the energy copy change together, only with a finished update,
  // and then by exactly the package power copied with them
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_enable_q && regs_pwr_glb_i.enable && !pwr_lim_avg_done_o |->
      pwr_regs_energy_o == chk_energy_q)
  else $error("power: energy copy changed outside an update");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_enable_q && regs_pwr_glb_i.enable && pwr_lim_avg_done_o |->
      pwr_regs_energy_o == chk_energy_q + EnergyW'(pwr_regs_pkg_power_o))
  else $error("power: energy copy is not the old copy plus the package power");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_enable_q && regs_pwr_glb_i.enable && !pwr_lim_avg_done_o &&
      pwr_regs_energy_o[HalfW-1:0] != chk_energy_q[HalfW-1:0] |->
      pwr_regs_energy_o[EnergyW-1:HalfW] == chk_energy_q[EnergyW-1:HalfW])
  else $error("power: energy copy halves written in different cycles");

  // Averages and copies change once per update
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_enable_q && regs_pwr_glb_i.enable && !pwr_lim_avg_done_o |->
      pwr_regs_pkg_power_o == chk_copy_power_q && pwr_all_pkg_avg_o == chk_pkg_avg_q)
  else $error("power: package copies changed outside an update");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pwr_lim_avg_done_o |-> chk_gap_q >= GapW'(UpdateCycles - 1))
  else $error("power: updates closer than one engine pass");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !chk_enable_q |-> pwr_regs_energy_o == '0 && !pwr_lim_avg_done_o && !pwr_all_pkg_trip_o &&
      pwr_regs_pkg_power_o == '0 && pwr_all_pkg_avg_o == '0)
  else $error("power: not cleared while disabled");

  // Package trip follows the live power, and logs each rise
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_enable_q |-> pwr_all_pkg_trip_o == (chk_power_q > chk_peak_q))
  else $error("power: package trip does not match the package power");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_enable_q |-> pwr_log_pkg_trip_o.valid == (pwr_all_pkg_trip_o && !chk_trip_q))
  else $error("power: package trip log does not match a rise");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pwr_log_pkg_trip_o.valid |-> pwr_log_pkg_trip_o.entry.cause == CAUSE_PKG_POWER &&
      pwr_log_pkg_trip_o.entry.time_stamp == regs_pwr_time_i.now)
  else $error("power: package trip log entry malformed");

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    logic chk_active;
    logic chk_active_q;
    logic chk_stale_q;
    logic chk_cur_trip_q;

    assign chk_active = regs_pwr_glb_i.enable && regs_pwr_glb_i.domain_mask[d];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chk_active_q <= 1'b0;
        chk_stale_q <= 1'b0;
        chk_cur_trip_q <= 1'b0;
      end else begin
        chk_active_q <= chk_active;
        chk_stale_q <= pwr_all_meter_o[d].stale;
        chk_cur_trip_q <= pwr_all_meter_o[d].cur_trip;
      end
    end

    // Idle while disabled or masked
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !chk_active_q |-> pwr_all_meter_o[d] == '0 && pwr_all_cur_avg_o[d] == '0 &&
        !pwr_log_telem_lost_o[d].valid && !pwr_log_telem_returned_o[d].valid &&
        !pwr_log_cur_trip_o[d].valid)
    else $error("power: domain %0d not cleared", d);

    // No current trip while stale
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pwr_all_meter_o[d].stale |-> !pwr_all_meter_o[d].cur_trip)
    else $error("power: domain %0d current trip while stale", d);

    // The current average copy changes only with an update
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_active_q && chk_active && !pwr_lim_avg_done_o |-> pwr_all_cur_avg_o[d] == chk_cur_avg_q[d])
    else $error("power: domain %0d current average changed outside an update", d);

    // Log requests match the edges of stale and the rises of the trip
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        chk_active_q && chk_active |->
        pwr_log_telem_lost_o[d].valid == (pwr_all_meter_o[d].stale && !chk_stale_q) &&
        pwr_log_telem_returned_o[d].valid == (!pwr_all_meter_o[d].stale && chk_stale_q) &&
        pwr_log_cur_trip_o[d].valid == (pwr_all_meter_o[d].cur_trip && !chk_cur_trip_q))
    else $error("power: domain %0d log request does not match its flag", d);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pwr_log_telem_lost_o[d].valid |->
        pwr_log_telem_lost_o[d].entry.cause == CAUSE_TELEM_LOST &&
        pwr_log_telem_lost_o[d].entry.domain == DomainIdxW'(d) &&
        pwr_log_telem_lost_o[d].entry.time_stamp == regs_pwr_time_i.now)
    else $error("power: domain %0d telemetry lost entry malformed", d);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pwr_log_telem_returned_o[d].valid |->
        pwr_log_telem_returned_o[d].entry.cause == CAUSE_TELEM_RETURNED &&
        pwr_log_telem_returned_o[d].entry.domain == DomainIdxW'(d) &&
        pwr_log_telem_returned_o[d].entry.time_stamp == regs_pwr_time_i.now)
    else $error("power: domain %0d telemetry returned entry malformed", d);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pwr_log_cur_trip_o[d].valid |->
        pwr_log_cur_trip_o[d].entry.cause == CAUSE_DOM_CURRENT &&
        pwr_log_cur_trip_o[d].entry.domain == DomainIdxW'(d) &&
        pwr_log_cur_trip_o[d].entry.time_stamp == regs_pwr_time_i.now)
    else $error("power: domain %0d current trip entry malformed", d);
  end

endmodule
