// Throttle arbiter proof properties

module mrt_dpc_throttle_formal_chk
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input dpc_glb_cfg_t                              regs_thr_glb_i,
    input dpc_thr_cfg_t [NumDomains-1:0]             regs_thr_cfg_i,
    input logic         [NumDomains-1:0][LevelW-1:0] regs_thr_force_i,
    input logic         [NumDomains-1:0][LevelW-1:0] droop_thr_level_i,
    input dpc_health_t  [NumDomains-1:0]             sense_thr_health_i,
    input dpc_meter_t   [NumDomains-1:0]             pwr_thr_meter_i,
    input logic                                      pwr_thr_pkg_trip_i,
    input logic         [NumDomains-1:0]             lim_thr_floor_i,
    input logic         [NumDomains-1:0][LevelW-1:0] thr_level_o,
    input logic         [NumDomains-1:0]             vr_boost_o,
    input logic                                      prochot_no,
    input logic         [NumDomains-1:0][LevelW-1:0] thr_regs_level_o,
    input logic                                      thr_regs_prochot_o
);

  localparam int unsigned GapW = CycleW + 2;

  default clocking cb @(posedge clk_i);
  endclocking

  // Reset is asynchronous in the design and only disables the checks here
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // Rebuild each domain's request from the source table
  logic [NumDomains-1:0]             active;
  logic [NumDomains-1:0][LevelW-1:0] request;
  logic [NumDomains-1:0]             boost_wanted;
  logic [NumDomains-1:0]             prochot_wanted;
  logic                              prochot_any;

  always_comb begin
    for (int d = 0; d < NumDomains; d++) begin
      active[d] = regs_thr_glb_i.enable && regs_thr_glb_i.domain_mask[d];
      request[d] = regs_thr_force_i[d];
      boost_wanted[d] = 1'b0;
      prochot_wanted[d] = lim_thr_floor_i[d];
      if (droop_thr_level_i[d] != '0) begin
        if (regs_thr_cfg_i[d].action[droop_thr_level_i[d]-1].level > request[d]) begin
          request[d] = regs_thr_cfg_i[d].action[droop_thr_level_i[d]-1].level;
        end
        boost_wanted[d] = regs_thr_cfg_i[d].action[droop_thr_level_i[d]-1].boost;
        prochot_wanted[d] = prochot_wanted[d] ||
            regs_thr_cfg_i[d].action[droop_thr_level_i[d]-1].prochot;
      end
      if (pwr_thr_pkg_trip_i) begin
        if (regs_thr_cfg_i[d].pkg_trip_level > request[d]) begin
          request[d] = regs_thr_cfg_i[d].pkg_trip_level;
        end
        prochot_wanted[d] = prochot_wanted[d] || regs_thr_cfg_i[d].pkg_trip_prochot;
      end
      if (pwr_thr_meter_i[d].cur_trip && !pwr_thr_meter_i[d].stale) begin
        if (regs_thr_cfg_i[d].cur_trip_level > request[d]) begin
          request[d] = regs_thr_cfg_i[d].cur_trip_level;
        end
        prochot_wanted[d] = prochot_wanted[d] || regs_thr_cfg_i[d].cur_trip_prochot;
      end
      if (pwr_thr_meter_i[d].stale && (regs_thr_cfg_i[d].stale_level > request[d])) begin
        request[d] = regs_thr_cfg_i[d].stale_level;
      end
      if ((sense_thr_health_i[d].lost || sense_thr_health_i[d].stuck) &&
          (regs_thr_cfg_i[d].blind_level > request[d])) begin
        request[d] = regs_thr_cfg_i[d].blind_level;
      end
      prochot_wanted[d] = prochot_wanted[d] && active[d];
    end
  end

  assign prochot_any = |prochot_wanted;

  // Time PROCHOT from its last request
  logic [  GapW-1:0] since_request_q;
  logic [CycleW-1:0] prochot_min_q;
  logic [  GapW-1:0] prochot_span;
  logic              prochot_on_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_request_q <= '1;
      prochot_min_q   <= '0;
    end else if (!regs_thr_glb_i.enable) begin
      since_request_q <= '1;
      prochot_min_q   <= '0;
    end else if (prochot_any) begin
      since_request_q <= '0;
      prochot_min_q   <= regs_thr_glb_i.prochot_min;
    end else if (since_request_q != '1) begin
      since_request_q <= since_request_q + 1'b1;
    end
  end

  assign prochot_span = (prochot_min_q == '0) ? GapW'(1) : GapW'(prochot_min_q);
  assign prochot_on_next = (since_request_q != '1) && ((since_request_q + 1'b1) < prochot_span);

  thr_regs_prochot :
  assert property (thr_regs_prochot_o == !prochot_no)
  else $error("thr_regs_prochot_o is not the inverse of prochot_no");

  thr_prochot_idle :
  assert property (!regs_thr_glb_i.enable |=> prochot_no)
  else $error("PROCHOT asserted after a disabled cycle");

  thr_prochot_request :
  assert property (regs_thr_glb_i.enable && prochot_any |=> !prochot_no)
  else $error("PROCHOT not asserted after a request");

  thr_prochot_min_time :
  assert property (regs_thr_glb_i.enable && !prochot_any |=> !prochot_no == $past(prochot_on_next))
  else $error("PROCHOT differs from its minimum time");

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    // Count decision cycles since the last reach or fall
    // A fall shows one cycle after its decision, so the count of that cycle
    // is restarted before it is used.
    logic [LevelW-1:0] level_prev_q;
    logic              fall_candidate_q;
    logic [  GapW-1:0] since_q;
    logic              from_reach_q;
    logic [CycleW-1:0] hold_time_q;
    logic              dropped;
    logic [  GapW-1:0] since;
    logic              from_reach;
    logic [  GapW-1:0] release_span;
    logic              reach;
    logic              step_due;

    assign reach = request[d] >= thr_level_o[d];
    assign dropped = fall_candidate_q && (thr_level_o[d] < level_prev_q);
    assign since = dropped ? '0 : since_q;
    assign from_reach = from_reach_q && !dropped;
    assign release_span = (regs_thr_cfg_i[d].release_time == '0) ? GapW'(1) :
        GapW'(regs_thr_cfg_i[d].release_time);
    assign step_due = from_reach ? (since + 1'b1 >= GapW'(hold_time_q) + release_span) :
        (since + 1'b1 >= release_span);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        level_prev_q     <= '0;
        fall_candidate_q <= 1'b0;
        since_q          <= '0;
        from_reach_q     <= 1'b1;
        hold_time_q      <= '0;
      end else begin
        level_prev_q     <= thr_level_o[d];
        fall_candidate_q <= active[d] && !reach;
        if (!active[d]) begin
          since_q      <= '0;
          from_reach_q <= 1'b1;
          hold_time_q  <= '0;
        end else if (reach) begin
          since_q      <= '0;
          from_reach_q <= 1'b1;
          hold_time_q  <= regs_thr_cfg_i[d].hold_time;
        end else begin
          since_q      <= since + 1'b1;
          from_reach_q <= from_reach;
        end
      end
    end

    // Register each decision for the cycle that shows it
    // The checks compare registered copies rather than using past values of
    // names local to this loop, which Verilator's assertions mix up
    // between iterations.
    logic              prev_active_q;
    logic              prev_reach_q;
    logic [LevelW-1:0] prev_request_q;
    logic              prev_boost_q;
    logic              prev_wait_q;
    logic              prev_due_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prev_active_q  <= 1'b0;
        prev_reach_q   <= 1'b0;
        prev_request_q <= '0;
        prev_boost_q   <= 1'b0;
        prev_wait_q    <= 1'b0;
        prev_due_q     <= 1'b0;
      end else begin
        prev_active_q  <= active[d];
        prev_reach_q   <= reach;
        prev_request_q <= request[d];
        prev_boost_q   <= active[d] && boost_wanted[d];
        prev_wait_q    <= active[d] && !reach && !step_due;
        prev_due_q     <= active[d] && !reach && step_due;
      end
    end

    thr_regs_level :
    assert property (thr_regs_level_o[d] == thr_level_o[d])
    else $error("domain %0d thr_regs_level_o differs from thr_level_o", d);

    thr_idle :
    assert property (!prev_active_q |-> thr_level_o[d] == '0)
    else $error("domain %0d output not 0 after an inactive cycle", d);

    thr_never_below :
    assert property (prev_active_q |-> thr_level_o[d] >= prev_request_q)
    else
      $error(
          "domain %0d output %0d below the request %0d of the cycle before",
          d,
          thr_level_o[d],
          prev_request_q
      );

    thr_rise_at_once :
    assert property (prev_active_q && prev_reach_q |-> thr_level_o[d] == prev_request_q)
    else $error("domain %0d output did not take a request at or above it", d);

    thr_hold_release_wait :
    assert property (prev_wait_q |-> thr_level_o[d] == level_prev_q)
    else $error("domain %0d output fell within its hold or release interval", d);

    thr_release_one_level :
    assert property (prev_due_q |-> thr_level_o[d] == level_prev_q - 1'b1)
    else $error("domain %0d output did not fall one level when due", d);

    thr_boost :
    assert property (vr_boost_o[d] == prev_boost_q)
    else $error("domain %0d boost differs from the action of its droop level", d);

    // Count what the run reached
    reach_release_step :
    cover property (prev_due_q);

    reach_release_wait :
    cover property (prev_wait_q && (thr_level_o[d] != '0));
  end

endmodule
