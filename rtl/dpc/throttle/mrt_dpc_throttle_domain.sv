// Throttle request, hold and release of one domain

module mrt_dpc_throttle_domain
  import mrt_dpc_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      active_i,
    input  dpc_thr_cfg_t              cfg_i,
    input  logic         [LevelW-1:0] force_i,
    input  logic         [LevelW-1:0] droop_level_i,
    input  dpc_health_t               health_i,
    input  logic                      stale_i,
    input  logic                      cur_trip_i,
    input  logic                      pkg_trip_i,
    input  logic                      floor_i,
    output logic         [LevelW-1:0] level_q_o,
    output logic                      boost_q_o,
    output logic                      prochot_req_o
);

  // Pick the action of the droop level
  dpc_action_t action;
  logic        droop_on;

  assign droop_on = droop_level_i != '0;

  always_comb begin
    action = '0;
    for (int l = 0; l < NumLevels; l++) begin
      if (droop_level_i == LevelW'(l + 1)) begin
        action = cfg_i.action[l];
      end
    end
  end

  // Take the highest request
  logic [LevelW-1:0] sources       [6];
  logic [LevelW-1:0] request;
  logic              cur_trip_live;

  assign cur_trip_live = cur_trip_i && !stale_i;

  always_comb begin
    sources[0] = action.level;
    sources[1] = pkg_trip_i ? cfg_i.pkg_trip_level : '0;
    sources[2] = cur_trip_live ? cfg_i.cur_trip_level : '0;
    sources[3] = force_i;
    sources[4] = stale_i ? cfg_i.stale_level : '0;
    sources[5] = (health_i.lost || health_i.stuck) ? cfg_i.blind_level : '0;
    request    = '0;
    for (int s = 0; s < 6; s++) begin
      if (sources[s] > request) begin
        request = sources[s];
      end
    end
  end

  // Hold, then release one level per interval
  logic [LevelW-1:0] level_q;
  logic [CycleW-1:0] hold_q;
  logic [CycleW-1:0] release_q;
  logic [  CycleW:0] release_next;
  logic              reach;
  logic              step;

  assign reach = request >= level_q;
  assign release_next = {1'b0, release_q} + 1'b1;
  assign step = !reach && (hold_q == '0) && (release_next >= {1'b0, cfg_i.release_time});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q   <= '0;
      hold_q    <= '0;
      release_q <= '0;
    end else if (!active_i) begin
      level_q   <= '0;
      hold_q    <= '0;
      release_q <= '0;
    end else if (reach) begin
      level_q   <= request;
      hold_q    <= cfg_i.hold_time;
      release_q <= '0;
    end else if (hold_q != '0) begin
      hold_q    <= hold_q - 1'b1;
      release_q <= '0;
    end else if (step) begin
      level_q   <= level_q - 1'b1;
      release_q <= '0;
    end else begin
      release_q <= release_next[CycleW-1:0];
    end
  end

  // Register the boost request
  logic boost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      boost_q <= 1'b0;
    end else begin
      boost_q <= active_i && droop_on && action.boost;
    end
  end

  // Gather the PROCHOT request
  assign prochot_req_o = active_i && ((droop_on && action.prochot) ||
      (pkg_trip_i && cfg_i.pkg_trip_prochot) || (cur_trip_live && cfg_i.cur_trip_prochot) ||
      floor_i);

  assign level_q_o = level_q;
  assign boost_q_o = boost_q;

endmodule
