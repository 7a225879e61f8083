// Throttle arbiter checker

module mrt_dpc_throttle_chk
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

  logic chk_active_q;

  // Track reset as data so that the properties sample no reset pin
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_active_q <= 1'b0;
    end else begin
      chk_active_q <= 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || !chk_active_q);

  // Rebuild each domain's request from the inputs
  logic [NumDomains-1:0]             active;
  logic [NumDomains-1:0][LevelW-1:0] request;
  logic [NumDomains-1:0]             prochot_wanted;
  logic [NumDomains-1:0]             boost_wanted;
  logic                              prochot_any;

  always_comb begin
    dpc_thr_cfg_t cfg;
    logic [LevelW-1:0] droop;
    logic cur_trip;
    for (int d = 0; d < NumDomains; d++) begin
      cfg = regs_thr_cfg_i[d];
      droop = droop_thr_level_i[d];
      cur_trip = pwr_thr_meter_i[d].cur_trip && !pwr_thr_meter_i[d].stale;
      active[d] = regs_thr_glb_i.enable && regs_thr_glb_i.domain_mask[d];
      request[d] = regs_thr_force_i[d];
      prochot_wanted[d] = lim_thr_floor_i[d];
      boost_wanted[d] = 1'b0;
      if (droop != '0) begin
        if (cfg.action[droop-1].level > request[d]) request[d] = cfg.action[droop-1].level;
        prochot_wanted[d] |= cfg.action[droop-1].prochot;
        boost_wanted[d] = cfg.action[droop-1].boost;
      end
      if (pwr_thr_pkg_trip_i) begin
        if (cfg.pkg_trip_level > request[d]) request[d] = cfg.pkg_trip_level;
        prochot_wanted[d] |= cfg.pkg_trip_prochot;
      end
      if (cur_trip) begin
        if (cfg.cur_trip_level > request[d]) request[d] = cfg.cur_trip_level;
        prochot_wanted[d] |= cfg.cur_trip_prochot;
      end
      if (pwr_thr_meter_i[d].stale && (cfg.stale_level > request[d])) begin
        request[d] = cfg.stale_level;
      end
      if ((sense_thr_health_i[d].lost || sense_thr_health_i[d].stuck) &&
          (cfg.blind_level > request[d])) begin
        request[d] = cfg.blind_level;
      end
      prochot_wanted[d] &= active[d];
    end
  end

  assign prochot_any = |prochot_wanted;

  // The safe point copy is the output itself
  a_regs_level :
  assert property (thr_regs_level_o == thr_level_o)
  else $error("thr_regs_level_o differs from thr_level_o");

  a_regs_prochot :
  assert property (thr_regs_prochot_o == !prochot_no)
  else $error("thr_regs_prochot_o is not the inverse of prochot_no");

  // Outputs idle while disabled
  a_prochot_idle :
  assert property (!regs_thr_glb_i.enable |=> prochot_no)
  else $error("PROCHOT asserted after a disabled cycle");

  // PROCHOT follows its requests and keeps its minimum time
  logic [GapW-1:0] since_request_q;
  logic [GapW-1:0] prochot_span_q;
  logic [  GapW:0] prochot_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_request_q <= '1;
      prochot_span_q  <= '0;
    end else if (!regs_thr_glb_i.enable) begin
      since_request_q <= '1;
      prochot_span_q  <= '0;
    end else if (prochot_any) begin
      since_request_q <= '0;
      prochot_span_q  <= (regs_thr_glb_i.prochot_min == '0) ? GapW'(1) :
          GapW'(regs_thr_glb_i.prochot_min);
    end else if (since_request_q != '1) begin
      since_request_q <= since_request_q + 1'b1;
    end
  end

  assign prochot_left = {1'b0, since_request_q} + 1'b1;

  a_prochot_request :
  assert property (regs_thr_glb_i.enable && prochot_any |=> !prochot_no)
  else $error("PROCHOT not asserted after a request");

  a_prochot_min_time :
  assert property (regs_thr_glb_i.enable && !prochot_any |=> (!prochot_no == $past(
      prochot_left < {1'b0, prochot_span_q}
  )))
  else $error("PROCHOT assertion differs from its minimum time");

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    // Count cycles since the last reach or fall decision
    // A fall is seen one cycle after its decision, so the count of that
    // cycle is corrected before it is compared. The hold time is taken at the
    // reach, as the arbiter does, so a forced commit during a hold is judged
    // by the old value.
    logic [LevelW-1:0] level_prev_q;
    logic [  GapW-1:0] gap_q;
    logic              after_reach_q;
    logic [  GapW-1:0] gap_now;
    logic              after_reach_now;
    logic              dropped;
    logic [  GapW-1:0] hold_span_q;
    logic [  GapW-1:0] release_span;
    logic              reach;
    logic              fall;
    logic              step_due;

    assign reach = request[d] >= thr_level_o[d];
    assign dropped = thr_level_o[d] < level_prev_q;
    assign gap_now = dropped ? GapW'(1) : gap_q;
    assign after_reach_now = after_reach_q && !dropped;
    assign release_span = (regs_thr_cfg_i[d].release_time == '0) ? GapW'(1) :
        GapW'(regs_thr_cfg_i[d].release_time);
    assign fall = active[d] && !reach;
    assign step_due = after_reach_now ? (gap_now >= hold_span_q + release_span) :
        (gap_now >= release_span);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        level_prev_q  <= '0;
        gap_q         <= '0;
        after_reach_q <= 1'b1;
        hold_span_q   <= '0;
      end else begin
        level_prev_q <= thr_level_o[d];
        if (!active[d] || reach) begin
          gap_q         <= GapW'(1);
          after_reach_q <= 1'b1;
          hold_span_q   <= GapW'(regs_thr_cfg_i[d].hold_time);
        end else begin
          gap_q         <= (gap_now == '1) ? gap_now : gap_now + 1'b1;
          after_reach_q <= after_reach_now;
        end
      end
    end

    // Output idle while disabled or masked
    a_level_idle :
    assert property (!active[d] |=> (thr_level_o[d] == '0) && !vr_boost_o[d])
    else $error("domain %0d output not idle after an inactive cycle", d);

    // Never below the request, and up to it at once
    a_level_reaches_request :
    assert property (active[d] |=> thr_level_o[d] >= $past(request[d]))
    else $error("domain %0d output below the request of the cycle before", d);

    a_level_follows_rise :
    assert property (active[d] && reach |=> thr_level_o[d] == $past(request[d]))
    else $error("domain %0d output did not take a request at or above it", d);

    // A fall is one level, after the hold and one release interval
    // The verdict of each cycle is registered and compared with the output of
    // the next one.
    logic              hold_expected_q;
    logic              step_expected_q;
    logic [LevelW-1:0] level_before_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_expected_q <= 1'b0;
        step_expected_q <= 1'b0;
        level_before_q  <= '0;
      end else begin
        hold_expected_q <= fall && !step_due;
        step_expected_q <= fall && step_due;
        level_before_q  <= thr_level_o[d];
      end
    end

    a_fall_early :
    assert property (hold_expected_q |-> thr_level_o[d] == level_before_q)
    else $error("domain %0d output fell within its hold or release interval", d);

    a_fall_due :
    assert property (step_expected_q |-> thr_level_o[d] == level_before_q - 1'b1)
    else $error("domain %0d output did not fall one level when due", d);

    // Boost follows the droop level's action
    a_boost :
    assert property (active[d] |=> vr_boost_o[d] == $past(boost_wanted[d]))
    else $error("domain %0d boost differs from the action of its droop level", d);
  end

endmodule
