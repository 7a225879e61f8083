// Throttle arbiter proof harness

module mrt_dpc_throttle_props
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned Domains = 2
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input dpc_glb_cfg_t                           glb_i,
    input dpc_thr_cfg_t [Domains-1:0]             cfg_i,
    input logic         [Domains-1:0][LevelW-1:0] force_i,
    input logic         [Domains-1:0][LevelW-1:0] droop_level_i,
    input dpc_health_t  [Domains-1:0]             health_i,
    input dpc_meter_t   [Domains-1:0]             meter_i,
    input logic                                   pkg_trip_i,
    input logic         [Domains-1:0]             floor_i
);

  localparam int unsigned GapW = CycleW + 2;

  logic                           init_q = 1'b1;

  logic [Domains-1:0][LevelW-1:0] level;
  logic [Domains-1:0]             boost;
  logic                           prochot_n;
  logic [Domains-1:0][LevelW-1:0] regs_level;
  logic                           regs_prochot;

  mrt_dpc_throttle #(
      .NumDomains(Domains)
  ) u_throttle (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .regs_thr_glb_i    (glb_i),
      .regs_thr_cfg_i    (cfg_i),
      .regs_thr_force_i  (force_i),
      .droop_thr_level_i (droop_level_i),
      .sense_thr_health_i(health_i),
      .pwr_thr_meter_i   (meter_i),
      .pwr_thr_pkg_trip_i(pkg_trip_i),
      .lim_thr_floor_i   (floor_i),
      .thr_level_o       (level),
      .vr_boost_o        (boost),
      .prochot_no        (prochot_n),
      .thr_regs_level_o  (regs_level),
      .thr_regs_prochot_o(regs_prochot)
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

  // Rebuild each domain's request from the source table
  logic [Domains-1:0]             active;
  logic [Domains-1:0][LevelW-1:0] request;
  logic [Domains-1:0]             boost_wanted;
  logic [Domains-1:0]             prochot_wanted;
  logic                           prochot_any;

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      active[d] = glb_i.enable && glb_i.domain_mask[d];
      request[d] = force_i[d];
      boost_wanted[d] = 1'b0;
      prochot_wanted[d] = floor_i[d];
      if (droop_level_i[d] != '0) begin
        if (cfg_i[d].action[droop_level_i[d]-1].level > request[d]) begin
          request[d] = cfg_i[d].action[droop_level_i[d]-1].level;
        end
        boost_wanted[d]   = cfg_i[d].action[droop_level_i[d]-1].boost;
        prochot_wanted[d] = prochot_wanted[d] || cfg_i[d].action[droop_level_i[d]-1].prochot;
      end
      if (pkg_trip_i) begin
        if (cfg_i[d].pkg_trip_level > request[d]) begin
          request[d] = cfg_i[d].pkg_trip_level;
        end
        prochot_wanted[d] = prochot_wanted[d] || cfg_i[d].pkg_trip_prochot;
      end
      if (meter_i[d].cur_trip && !meter_i[d].stale) begin
        if (cfg_i[d].cur_trip_level > request[d]) begin
          request[d] = cfg_i[d].cur_trip_level;
        end
        prochot_wanted[d] = prochot_wanted[d] || cfg_i[d].cur_trip_prochot;
      end
      if (meter_i[d].stale && (cfg_i[d].stale_level > request[d])) begin
        request[d] = cfg_i[d].stale_level;
      end
      if ((health_i[d].lost || health_i[d].stuck) && (cfg_i[d].blind_level > request[d])) begin
        request[d] = cfg_i[d].blind_level;
      end
      prochot_wanted[d] = prochot_wanted[d] && active[d];
    end
  end

  assign prochot_any = |prochot_wanted;

  // Time PROCHOT from its last request
  logic [  GapW-1:0] since_request_q;
  logic [CycleW-1:0] prochot_min_q;
  logic [  GapW-1:0] prochot_span;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_request_q <= '1;
      prochot_min_q   <= '0;
    end else if (!glb_i.enable) begin
      since_request_q <= '1;
      prochot_min_q   <= '0;
    end else if (prochot_any) begin
      since_request_q <= '0;
      prochot_min_q   <= glb_i.prochot_min;
    end else if (since_request_q != '1) begin
      since_request_q <= since_request_q + 1'b1;
    end
  end

  assign prochot_span = (prochot_min_q == '0) ? GapW'(1) : GapW'(prochot_min_q);

  logic prev_enable_q;
  logic prev_prochot_any_q;
  logic prev_prochot_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_enable_q      <= 1'b0;
      prev_prochot_any_q <= 1'b0;
      prev_prochot_on_q  <= 1'b0;
    end else begin
      prev_enable_q      <= glb_i.enable;
      prev_prochot_any_q <= prochot_any;
      prev_prochot_on_q  <= (since_request_q != '1) && ((since_request_q + 1'b1) < prochot_span);
    end
  end

  always_comb begin
    if (!init_q && rst_ni) begin
      thr_regs_prochot : assert (regs_prochot == !prochot_n);
      thr_prochot_idle : assert (prev_enable_q || prochot_n);
      thr_prochot_request : assert (!(prev_enable_q && prev_prochot_any_q) || !prochot_n);
      thr_prochot_min_time :
      assert (!prev_enable_q || prev_prochot_any_q || (!prochot_n == prev_prochot_on_q));
    end
  end

  // Check each domain's hold and release
  for (genvar d = 0; d < Domains; d++) begin : g_domain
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

    assign reach = request[d] >= level[d];
    assign dropped = fall_candidate_q && (level[d] < level_prev_q);
    assign since = dropped ? '0 : since_q;
    assign from_reach = from_reach_q && !dropped;
    assign release_span = (cfg_i[d].release_time == '0) ? GapW'(1) : GapW'(cfg_i[d].release_time);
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
        level_prev_q     <= level[d];
        fall_candidate_q <= active[d] && !reach;
        if (!active[d]) begin
          since_q      <= '0;
          from_reach_q <= 1'b1;
          hold_time_q  <= '0;
        end else if (reach) begin
          since_q      <= '0;
          from_reach_q <= 1'b1;
          hold_time_q  <= cfg_i[d].hold_time;
        end else begin
          since_q      <= since + 1'b1;
          from_reach_q <= from_reach;
        end
      end
    end

    // Register each decision for the cycle that shows it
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

    always_comb begin
      if (!init_q && rst_ni) begin
        thr_regs_level : assert (regs_level[d] == level[d]);
        thr_idle : assert (prev_active_q || (level[d] == '0));
        thr_never_below : assert (!prev_active_q || (level[d] >= prev_request_q));
        thr_rise_at_once :
        assert (!(prev_active_q && prev_reach_q) || (level[d] == prev_request_q));
        thr_hold_release_wait : assert (!prev_wait_q || (level[d] == level_prev_q));
        thr_release_one_level : assert (!prev_due_q || (level[d] == level_prev_q - 1'b1));
        thr_boost : assert (boost[d] == prev_boost_q);
      end
    end

`ifdef MRT_DPC_THR_LEMMAS
    // Tie the arbiter's counters to the harness counts
    always_comb begin
      if (!init_q && rst_ni) begin
        lemma_level_prev : assert (!fall_candidate_q || (level_prev_q != '0));
        lemma_hold :
        assert (!from_reach || (u_throttle.g_domain[d].u_domain.hold_q == '0) ||
                (GapW'(u_throttle.g_domain[d].u_domain.hold_q) + since == GapW'(hold_time_q)));
        lemma_release_after_hold :
        assert (!from_reach || (u_throttle.g_domain[d].u_domain.hold_q != '0) ||
                (GapW'(u_throttle.g_domain[d].u_domain.release_q) + GapW'(hold_time_q) == since));
        lemma_release_after_fall :
        assert (from_reach || ((u_throttle.g_domain[d].u_domain.hold_q == '0) &&
                               (GapW'(u_throttle.g_domain[d].u_domain.release_q) == since)));
        lemma_fall_seen :
        assert (!dropped || ((u_throttle.g_domain[d].u_domain.hold_q == '0) &&
                             (u_throttle.g_domain[d].u_domain.release_q == '0)));
        lemma_since_bound : assert (since_q < GapW'(2 ** (CycleW + 1)));
      end
    end
`endif

`ifdef MRT_DPC_THR_REACH
    // Show two falls of one level, the first after a hold of two or more
    // cycles and each after a release interval of two or more: the task
    // expects the assertion to fail
    logic [1:0] reach_falls_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reach_falls_q <= '0;
      end else if (active[d] && !reach && step_due && (cfg_i[d].release_time >= CycleW'(2)) &&
                   (!from_reach || (hold_time_q >= CycleW'(2))) && (reach_falls_q != 2'd2)) begin
        reach_falls_q <= reach_falls_q + 1'b1;
      end
    end

    always_comb begin
      if (!init_q && rst_ni) begin
        reach_two_falls : assert (reach_falls_q != 2'd2);
      end
    end
`endif
  end

`ifdef MRT_DPC_THR_LEMMAS
  // Tie the PROCHOT counter to the harness count
  always_comb begin
    if (!init_q && rst_ni) begin
      lemma_prochot_flag :
      assert (prochot_n == !((since_request_q != '1) && (since_request_q < prochot_span)));
      lemma_prochot_left :
      assert ((since_request_q == '1) || (u_throttle.prochot_left_q ==
                                          ((since_request_q >= GapW'(prochot_min_q)) ? '0 :
          CycleW'(GapW'(prochot_min_q) - since_request_q))));
      lemma_prochot_idle : assert ((since_request_q != '1) || (u_throttle.prochot_left_q == '0));
    end
  end
`endif

endmodule
