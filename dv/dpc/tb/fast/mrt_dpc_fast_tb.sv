// Fast path unit testbench

module mrt_dpc_fast_tb
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumDomains = 4
);

  localparam int unsigned Cycles = 40000;
  localparam int unsigned TickDiv = 9;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Stimulus
  logic          [NumDomains-1:0]             sns_valid;
  logic          [NumDomains-1:0][ VoltW-1:0] sns_volt;
  logic          [NumDomains-1:0][ VoltW-1:0] vr_ref;
  dpc_glb_cfg_t                               glb;
  dpc_time_t                                  time_base;
  dpc_det_cfg_t  [NumDomains-1:0]             det_cfg;
  dpc_thr_cfg_t  [NumDomains-1:0]             thr_cfg;
  logic          [NumDomains-1:0][LevelW-1:0] force_level;
  dpc_meter_t    [NumDomains-1:0]             meter;
  logic                                       pkg_trip;
  logic          [NumDomains-1:0]             floor_req;
  logic          [NumDomains-1:0]             close;

  // Design outputs
  dpc_judge_t    [NumDomains-1:0]             judge;
  dpc_health_t   [NumDomains-1:0]             health;
  dpc_log_req_t  [NumDomains-1:0]             log_lost;
  dpc_log_req_t  [NumDomains-1:0]             log_stuck;
  logic          [NumDomains-1:0][LevelW-1:0] droop_level;
  logic          [NumDomains-1:0]             droop_open;
  dpc_counters_t [NumDomains-1:0]             counters;
  dpc_log_req_t  [NumDomains-1:0]             log_droop;
  logic          [NumDomains-1:0][LevelW-1:0] thr_level;
  logic          [NumDomains-1:0]             boost;
  logic                                       prochot_n;
  logic          [NumDomains-1:0][LevelW-1:0] regs_level;
  logic                                       regs_prochot;

  mrt_dpc_sense #(
      .NumDomains(NumDomains)
  ) u_sense (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .sns_valid_i           (sns_valid),
      .sns_volt_i            (sns_volt),
      .vr_ref_i              (vr_ref),
      .regs_sense_glb_i      (glb),
      .regs_sense_time_i     (time_base),
      .regs_sense_cfg_i      (det_cfg),
      .pwr_sense_meter_i     (meter),
      .sense_droop_judge_q2_o(judge),
      .sense_all_health_q_o  (health),
      .sense_log_lost_o      (log_lost),
      .sense_log_stuck_o     (log_stuck)
  );

  mrt_dpc_droop #(
      .NumDomains(NumDomains)
  ) u_droop (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .regs_droop_glb_i     (glb),
      .regs_droop_time_i    (time_base),
      .regs_droop_cfg_i     (det_cfg),
      .regs_droop_close_i   (close),
      .sense_droop_judge_i  (judge),
      .sense_droop_health_i (health),
      .droop_thr_level_q3_o (droop_level),
      .droop_regs_open_o    (droop_open),
      .droop_regs_counters_o(counters),
      .droop_log_event_o    (log_droop)
  );

  mrt_dpc_throttle #(
      .NumDomains(NumDomains)
  ) u_throttle (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .regs_thr_glb_i    (glb),
      .regs_thr_cfg_i    (thr_cfg),
      .regs_thr_force_i  (force_level),
      .droop_thr_level_i (droop_level),
      .sense_thr_health_i(health),
      .pwr_thr_meter_i   (meter),
      .pwr_thr_pkg_trip_i(pkg_trip),
      .lim_thr_floor_i   (floor_req),
      .thr_level_o       (thr_level),
      .vr_boost_o        (boost),
      .prochot_no        (prochot_n),
      .thr_regs_level_o  (regs_level),
      .thr_regs_prochot_o(regs_prochot)
  );

  // Random numbers
  int unsigned rand_state;

  function automatic int unsigned next_random();
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return rand_state;
  endfunction

  function automatic int unsigned pick(int unsigned span);
    return next_random() % span;
  endfunction

  function automatic bit chance(int unsigned one_in);
    return pick(one_in) == 0;
  endfunction

  // Reference model state, as the specification describes it
  typedef struct {
    bit active;
    int drop;
    bit port_valid;
    int port_volt;
    int port_ref;
    int port_base;
    bit judge_valid;
    int deficit;
    bit over[NumLevels];
    bit under[NumLevels];
    bit slope_trip;
    bit ref_step;
    bit lost;
    bit stuck;
    int silence;
    int run;
    int hist[$];
    int prev_ref;
    bit lost_req;
    bit stuck_req;
    bit tripped[NumLevels];
    int count[NumLevels];
    int level;
    int blank;
    bit open;
    bit merging;
    longint deadline;
    longint start;
    int peak;
    int deep;
    longint first_up;
    longint last_up;
    bit push_req;
    dpc_log_entry_t push_entry;
    longint trips[NumLevels];
    longint residency[NumLevels];
    int out_level;
    longint reach_cycle;
    longint hold_span;
    longint step_cycle;
    bit stepped;
    bit boost;
  } model_t;

  model_t model                 [NumDomains];
  model_t model_idle;
  bit     model_prochot;
  bit     prochot_seen;
  longint prochot_request_cycle;
  longint prochot_span;
  longint cycle;

  // Counts of what the run reached
  int     n_trips;
  int     n_pushes;
  int     n_forced;
  int     n_merged;
  int     n_lost;
  int     n_stuck;
  int     n_slope;
  int     n_blank;
  int     n_falls;
  int     n_prochot;
  int     n_merge_edge;
  int     n_lost_blip;
  int     errors;

  function automatic int sat(longint value, longint top);
    return (value > top) ? int'(top) : int'(value);
  endfunction

  function automatic int highest(bit tripped[NumLevels]);
    int level = 0;
    for (int l = 0; l < NumLevels; l++) begin
      if (tripped[l]) level = l + 1;
    end
    return level;
  endfunction

  // Step the sense model over one cycle
  function automatic void sense_step(int d);
    model_t m = model[d];
    dpc_det_cfg_t c = det_cfg[d];
    int load_current;
    bit blocked;
    int count_seen;
    m.active = glb.enable && glb.domain_mask[d];
    load_current = meter[d].stale ? int'(c.stale_current) : int'(meter[d].current);

    // Judge the port register
    if (!m.active) begin
      m.judge_valid = 0;
      m.deficit = 0;
      m.over = '{default: 0};
      m.under = '{default: 0};
      m.slope_trip = 0;
      m.ref_step = 0;
      m.lost = 0;
      m.stuck = 0;
      m.silence = 0;
      m.run = 0;
      m.hist.delete();
      m.lost_req  = 0;
      m.stuck_req = 0;
    end else begin
      bit lost_next;
      bit stuck_next;
      blocked = m.lost || m.stuck;
      if (blocked) m.hist.delete();
      count_seen = m.hist.size();
      if (m.port_valid) begin
        int span = 1 << int'(c.slope_span);
        int deficit = m.port_base - m.port_volt;
        int move = m.port_ref - m.prev_ref;
        if (move < 0) move = -move;
        m.judge_valid = 1;
        m.deficit = deficit;
        for (int l = 0; l < NumLevels; l++) begin
          m.over[l]  = deficit >= int'(c.threshold[l]);
          m.under[l] = deficit < int'(c.threshold[l]) - int'(c.hysteresis[l]);
        end
        m.slope_trip = c.slope_en && (count_seen >= span) &&
            (m.hist[span-1] - m.port_volt >= int'(c.slope_threshold)) &&
            (deficit > int'(c.slope_floor));
        m.ref_step = (count_seen > 0) && (move > int'(c.blank_step));
        m.hist.push_front(m.port_volt);
        if (m.hist.size() > SlopeHistory) void'(m.hist.pop_back());
        m.prev_ref = m.port_ref;
      end else begin
        m.judge_valid = 0;
        m.over = '{default: 0};
        m.under = '{default: 0};
        m.slope_trip = 0;
        m.ref_step = 0;
      end

      // Lost and stuck marks
      if (m.lost_req && m.port_valid) n_lost_blip++;
      if (m.port_valid) begin
        lost_next = 0;
        m.silence = 0;
      end else begin
        lost_next = m.lost || ((c.sense_timeout != 0) && (m.silence + 1 >= int'(c.sense_timeout)));
        m.silence = sat(m.silence + 1, 65535);
      end
      stuck_next = m.stuck;
      if (m.port_valid) begin
        if (m.port_volt == 0 || m.port_volt == 4095) begin
          stuck_next = m.stuck || ((c.stuck_count != 0) && (m.run + 1 >= int'(c.stuck_count)));
          m.run = sat(m.run + 1, 255);
        end else begin
          stuck_next = 0;
          m.run = 0;
        end
      end
      m.lost_req = lost_next && !m.lost;
      m.stuck_req = stuck_next && !m.stuck;
      m.lost = lost_next;
      m.stuck = stuck_next;
    end

    // Port register and drop
    m.port_valid = sns_valid[d] && m.active;
    if (m.port_valid) begin
      int selected = c.ref_sel_reg ? int'(c.ref_override) : int'(vr_ref[d]);
      int effective = selected - m.drop;
      if (effective < 0) effective = 0;
      m.port_volt = sns_volt[d];
      m.port_ref  = selected;
      m.port_base = effective - int'(c.offset);
    end
    m.drop   = (int'(c.rll) * load_current) >> RllShift;
    model[d] = m;
  endfunction

  // Step the droop model over one cycle, from the sense model's outputs
  function automatic void droop_step(int d, bit judge_valid, int deficit, bit over[NumLevels],
                                     bit under[NumLevels], bit slope_trip, bit ref_step, bit held);
    model_t m = model[d];
    dpc_det_cfg_t c = det_cfg[d];
    int old_level = m.level;
    int new_level;
    bit counted = 0;
    bit push = 0;
    m.push_req = 0;
    if (!m.active) begin
      m.tripped = '{default: 0};
      m.count = '{default: 0};
      m.level = 0;
      m.blank = 0;
      m.open = 0;
      m.merging = 0;
      for (int l = 0; l < NumLevels; l++) begin
        m.trips[l] = 0;
        m.residency[l] = 0;
      end
      model[d] = m;
      return;
    end
    if (close[d]) begin
      m.tripped = '{default: 0};
      m.count   = '{default: 0};
      m.blank   = 0;
    end else if (held) begin
      m.tripped = '{default: 0};
      m.count   = '{default: 0};
      if (m.blank != 0) m.blank--;
    end else begin
      bit start_blank = judge_valid && ref_step && (c.blank_time != 0);
      bit blanked = start_blank || (m.blank != 0);
      if (blanked && judge_valid) n_blank++;
      counted = judge_valid && !blanked;
      if (counted) begin
        for (int l = 0; l < NumLevels; l++) begin
          if (m.tripped[l] ? under[l] : over[l]) begin
            if (m.count[l] >= int'(c.filter_m1[l])) begin
              m.tripped[l] = !m.tripped[l];
              m.count[l]   = 0;
            end else begin
              m.count[l]++;
            end
          end else begin
            m.count[l] = 0;
          end
        end
        if (slope_trip) begin
          if (!m.tripped[0]) n_slope++;
          m.tripped[0] = 1;
          m.count[0]   = 0;
        end
      end
      if (start_blank) m.blank = int'(c.blank_time) - 1;
      else if (m.blank != 0) m.blank--;
    end
    new_level = highest(m.tripped);

    // Event
    if (m.open) begin
      if (close[d]) begin
        push = 1;
        if (old_level != 0) m.last_up = cycle;
        n_forced++;
      end else if (old_level != 0 && new_level == 0) begin
        m.last_up = cycle;
        if (c.merge_time == 0) begin
          push = 1;
        end else begin
          m.merging  = 1;
          m.deadline = cycle + longint'(c.merge_time);
        end
      end else if (old_level == 0 && new_level != 0) begin
        m.merging = 0;
        n_merged++;
        if (cycle == m.deadline) n_merge_edge++;
      end else if (old_level == 0 && new_level == 0 && m.merging && cycle == m.deadline) begin
        push = 1;
      end
      if (push) begin
        longint duration = m.last_up - m.first_up + 1;
        m.push_req = 1;
        m.push_entry = '0;
        m.push_entry.time_stamp = TimeW'(m.start);
        m.push_entry.duration = DurW'(sat(duration, (1 << DurW) - 1));
        m.push_entry.cause = CAUSE_DROOP;
        m.push_entry.domain = DomainIdxW'(d);
        m.push_entry.level = LevelW'(m.peak);
        m.push_entry.deficit = DefW'(m.deep);
        m.open = 0;
        m.merging = 0;
        n_pushes++;
      end else begin
        if (counted && deficit > m.deep) m.deep = deficit;
        if (new_level > m.peak) m.peak = new_level;
      end
    end else if (new_level != 0) begin
      m.open = 1;
      m.merging = 0;
      m.start = longint'(time_base.now);
      m.peak = new_level;
      m.deep = deficit;
      m.first_up = cycle + 1;
    end

    // Counters
    for (int l = 0; l < NumLevels; l++) begin
      if (old_level < l + 1 && new_level >= l + 1) begin
        if (m.trips[l] < 65535) m.trips[l]++;
        n_trips++;
      end
      if (time_base.us_tick && old_level >= l + 1 && m.residency[l] < 64'hFFFF_FFFF) begin
        m.residency[l]++;
      end
    end
    m.level  = new_level;
    model[d] = m;
  endfunction

  // Step the throttle model over one cycle
  function automatic bit throttle_step(int d, int droop, bit blind);
    model_t m = model[d];
    dpc_thr_cfg_t c = thr_cfg[d];
    bit active = glb.enable && glb.domain_mask[d];
    bit cur_trip = meter[d].cur_trip && !meter[d].stale;
    int request = int'(force_level[d]);
    bit wanted = floor_req[d];
    bit boost_next = 0;
    longint release_span = (c.release_time == 0) ? 1 : longint'(c.release_time);
    if (droop != 0) begin
      if (int'(c.action[droop-1].level) > request) request = c.action[droop-1].level;
      wanted |= c.action[droop-1].prochot;
      boost_next = c.action[droop-1].boost;
    end
    if (pkg_trip) begin
      if (int'(c.pkg_trip_level) > request) request = c.pkg_trip_level;
      wanted |= c.pkg_trip_prochot;
    end
    if (cur_trip) begin
      if (int'(c.cur_trip_level) > request) request = c.cur_trip_level;
      wanted |= c.cur_trip_prochot;
    end
    if (meter[d].stale && int'(c.stale_level) > request) request = c.stale_level;
    if (blind && int'(c.blind_level) > request) request = c.blind_level;
    if (!active) begin
      m.out_level = 0;
      m.boost = 0;
      m.reach_cycle = cycle;
      m.stepped = 0;
      model[d] = m;
      return 0;
    end
    if (request >= m.out_level) begin
      m.out_level = request;
      m.reach_cycle = cycle;
      m.hold_span = longint'(c.hold_time);
      m.stepped = 0;
    end else if (m.stepped ? (cycle - m.step_cycle >= release_span) :
                 (cycle - m.reach_cycle >= m.hold_span + release_span)) begin
      m.out_level--;
      m.step_cycle = cycle;
      m.stepped = 1;
      n_falls++;
    end
    m.boost  = boost_next;
    model[d] = m;
    return wanted;
  endfunction

  // Step every model over one cycle
  function automatic void model_step();
    int droop_seen[NumDomains];
    bit blind_seen[NumDomains];
    bit judge_valid[NumDomains];
    int deficit[NumDomains];
    bit over[NumDomains][NumLevels];
    bit under[NumDomains][NumLevels];
    bit slope_trip[NumDomains];
    bit ref_step[NumDomains];
    bit wanted = 0;

    // Take every output visible in this cycle before any state moves
    for (int d = 0; d < NumDomains; d++) begin
      droop_seen[d] = model[d].level;
      blind_seen[d] = model[d].lost || model[d].stuck;
      judge_valid[d] = model[d].judge_valid;
      deficit[d] = model[d].deficit;
      over[d] = model[d].over;
      under[d] = model[d].under;
      slope_trip[d] = model[d].slope_trip;
      ref_step[d] = model[d].ref_step;
    end
    for (int d = 0; d < NumDomains; d++) begin
      sense_step(d);
      droop_step(d, judge_valid[d], deficit[d], over[d], under[d], slope_trip[d], ref_step[d],
                 blind_seen[d]);
      wanted |= throttle_step(d, droop_seen[d], blind_seen[d]);
    end

    // PROCHOT
    if (!glb.enable) begin
      model_prochot = 0;
      prochot_seen  = 0;
    end else begin
      if (wanted) begin
        prochot_seen = 1;
        prochot_request_cycle = cycle;
        prochot_span = (glb.prochot_min == 0) ? 1 : longint'(glb.prochot_min);
        n_prochot++;
      end
      model_prochot = prochot_seen && (cycle - prochot_request_cycle < prochot_span);
    end
  endfunction

  // Compare the design with the model
  task automatic expect_equal(string what, int d, longint got, longint want);
    if (got != want) begin
      errors++;
      if (errors <= 20) begin
        $display("ERROR: cycle %0d domain %0d %s is %0d, model %0d", cycle, d, what, got, want);
      end
    end
  endtask

  task automatic compare();
    for (int d = 0; d < NumDomains; d++) begin
      model_t m = model[d];
      bit active_now = glb.enable && glb.domain_mask[d];
      expect_equal("judge.valid", d, judge[d].valid, m.judge_valid);
      expect_equal("judge.deficit", d, judge[d].deficit, m.deficit);
      for (int l = 0; l < NumLevels; l++) begin
        expect_equal("judge.over", d, judge[d].over[l], m.over[l]);
        expect_equal("judge.under", d, judge[d].under[l], m.under[l]);
        expect_equal("trips", d, counters[d].trips[l], m.trips[l]);
        expect_equal("residency", d, counters[d].residency_us[l], m.residency[l]);
      end
      expect_equal("judge.slope_trip", d, judge[d].slope_trip, m.slope_trip);
      expect_equal("judge.ref_step", d, judge[d].ref_step, m.ref_step);
      expect_equal("health.lost", d, health[d].lost, m.lost);
      expect_equal("health.stuck", d, health[d].stuck, m.stuck);
      expect_equal("log_lost.valid", d, log_lost[d].valid, m.lost_req && active_now);
      expect_equal("log_stuck.valid", d, log_stuck[d].valid, m.stuck_req && active_now);
      if (log_lost[d].valid) begin
        expect_equal("log_lost.time_stamp", d, log_lost[d].entry.time_stamp, time_base.now);
        expect_equal("log_lost.cause", d, log_lost[d].entry.cause, CAUSE_SENSE_LOST);
        n_lost++;
      end
      if (log_stuck[d].valid) begin
        expect_equal("log_stuck.time_stamp", d, log_stuck[d].entry.time_stamp, time_base.now);
        expect_equal("log_stuck.cause", d, log_stuck[d].entry.cause, CAUSE_SENSE_STUCK);
        n_stuck++;
      end
      expect_equal("droop level", d, droop_level[d], m.level);
      expect_equal("droop open", d, droop_open[d], m.open);
      expect_equal("log_droop.valid", d, log_droop[d].valid, m.push_req && active_now);
      if (log_droop[d].valid && m.push_req) begin
        expect_equal("log_droop.time_stamp", d, log_droop[d].entry.time_stamp,
                     m.push_entry.time_stamp);
        expect_equal("log_droop.duration", d, log_droop[d].entry.duration, m.push_entry.duration);
        expect_equal("log_droop.level", d, log_droop[d].entry.level, m.push_entry.level);
        expect_equal("log_droop.deficit", d, $signed(log_droop[d].entry.deficit), $signed(
                     m.push_entry.deficit));
        expect_equal("log_droop.cause", d, log_droop[d].entry.cause, CAUSE_DROOP);
        expect_equal("log_droop.domain", d, log_droop[d].entry.domain, d);
      end
      expect_equal("thr_level", d, thr_level[d], m.out_level);
      expect_equal("thr_regs_level", d, regs_level[d], m.out_level);
      expect_equal("vr_boost", d, boost[d], m.boost);
    end
    expect_equal("prochot_no", 0, prochot_n, !model_prochot);
    expect_equal("thr_regs_prochot", 0, regs_prochot, model_prochot);
  endtask

  // Stimulus state per domain
  int sample_mode[NumDomains];
  int droop_depth[NumDomains];
  int droop_left [NumDomains];
  int rail_left  [NumDomains];
  int reference  [NumDomains];
  int current    [NumDomains];
  int seed;

  function automatic void random_det_cfg(int d);
    dpc_det_cfg_t c = '0;
    for (int l = 0; l < NumLevels; l++) begin
      c.threshold[l]  = ThrW'(20 + 40 * l + pick(40));
      c.filter_m1[l]  = FiltW'(pick(4));
      c.hysteresis[l] = HystW'(pick(20));
    end
    c.slope_en        = chance(2);
    c.slope_span      = dpc_span_e'(pick(4));
    c.slope_threshold = ThrW'(10 + pick(60));
    c.slope_floor     = DefW'(int'(pick(60)) - 30);
    c.blank_step      = ThrW'(4 + pick(20));
    c.blank_time      = CycleW'(pick(4) == 0 ? 0 : pick(30));
    c.merge_time      = CycleW'(pick(4) == 0 ? 0 : pick(60));
    c.ref_sel_reg     = chance(5);
    c.ref_override    = VoltW'(1500 + pick(200));
    c.offset          = OffsetW'(int'(pick(40)) - 20);
    c.rll             = RllW'(pick(400));
    c.stale_current   = CurW'(pick(1200));
    c.sense_timeout   = CycleW'(pick(5) == 0 ? 0 : 10 + pick(60));
    c.stuck_count     = SatCountW'(pick(5) == 0 ? 0 : 1 + pick(8));
    det_cfg[d]        = c;
  endfunction

  function automatic void random_thr_cfg(int d);
    dpc_thr_cfg_t c = '0;
    for (int l = 0; l < NumLevels; l++) begin
      c.action[l].level   = LevelW'(pick(4));
      c.action[l].boost   = chance(2);
      c.action[l].prochot = chance(3);
    end
    c.blind_level      = LevelW'(pick(4));
    c.stale_level      = LevelW'(pick(4));
    c.pkg_trip_level   = LevelW'(pick(4));
    c.pkg_trip_prochot = chance(2);
    c.cur_trip_level   = LevelW'(pick(4));
    c.cur_trip_prochot = chance(2);
    c.hold_time        = CycleW'(pick(4) == 0 ? 0 : pick(40));
    c.release_time     = CycleW'(pick(4) == 0 ? 0 : pick(30));
    thr_cfg[d]         = c;
  endfunction

  // Drive the next cycle's inputs
  function automatic void drive();
    time_base.now = time_base.now + 1'b1;
    time_base.us_tick = (cycle % (TickDiv + 1)) == TickDiv;
    if (chance(4000)) glb.enable = !glb.enable;
    if (!glb.enable && chance(20)) glb.enable = 1;
    if (chance(3000)) begin
      int unsigned flip = pick(NumDomains);
      glb.domain_mask[flip] = !glb.domain_mask[flip];
    end
    if (chance(300)) glb.domain_mask = '1;
    if (chance(200)) glb.prochot_min = CycleW'(pick(4) == 0 ? 0 : pick(50));
    pkg_trip = chance(3) ? pkg_trip : (pick(500) < 3);
    for (int d = 0; d < NumDomains; d++) begin
      int volt;
      close[d] = droop_open[d] ? chance(400) : chance(4000);
      if (chance(1500)) random_det_cfg(d);
      if (chance(1500)) random_thr_cfg(d);
      if (chance(400)) force_level[d] = LevelW'(pick(4) == 0 ? pick(4) : 0);
      floor_req[d] = chance(600);
      meter[d].cur_trip = chance(2) ? meter[d].cur_trip : chance(300);
      if (chance(2500)) meter[d].stale = !meter[d].stale;
      if (chance(20)) current[d] = pick(1200);
      meter[d].current = CurW'(current[d]);
      meter[d].volt = VoltW'(pick(4096));
      meter[d].power = PowW'(pick(1 << 20));

      // Reference, with an occasional step
      if (chance(300)) reference[d] += int'(pick(61)) - 30;
      else if (chance(4)) reference[d] += int'(pick(3)) - 1;
      if (reference[d] < 1200) reference[d] = 1200;
      if (reference[d] > 2000) reference[d] = 2000;
      vr_ref[d] = VoltW'(reference[d]);

      // Sample stream: dense, sparse or silent, with droops and rail runs
      if (chance(700)) sample_mode[d] = pick(10) < 7 ? 0 : (chance(2) ? 1 : 2);
      case (sample_mode[d])
        0: sns_valid[d] = pick(10) != 0;
        1: sns_valid[d] = chance(25);
        default: sns_valid[d] = 0;
      endcase
      if (droop_left[d] == 0 && chance(150)) begin
        droop_depth[d] = pick(260);
        droop_left[d]  = 1 + pick(40);
      end
      if (rail_left[d] == 0 && chance(2500)) rail_left[d] = 1 + pick(20);
      volt = reference[d] - (int'(det_cfg[d].rll) * current[d] >> RllShift) + int'(pick(9)) - 4;
      if (droop_left[d] != 0) begin
        volt -= droop_depth[d];
        if (sns_valid[d]) droop_left[d]--;
      end
      if (volt < 1) volt = 1;
      if (volt > 4094) volt = 4094;
      if (rail_left[d] != 0) begin
        volt = chance(8) ? 0 : 4095;
        if (sns_valid[d]) rail_left[d]--;
      end
      sns_volt[d] = VoltW'(volt);
    end
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rand_state = 32'h9E37_79B9 ^ seed;
    void'(next_random());
    $display("tb_dpc_fast: %0d domains, seed %0d, %0d cycles", NumDomains, seed, Cycles);

    // Start in reset with everything idle
    rst_n = 1'b0;
    sns_valid = '0;
    sns_volt = '0;
    vr_ref = '0;
    glb = '0;
    glb.domain_mask = '1;
    glb.prochot_min = CycleW'(8);
    time_base = '0;
    force_level = '0;
    meter = '0;
    pkg_trip = 0;
    floor_req = '0;
    close = '0;
    for (int d = 0; d < NumDomains; d++) begin
      random_det_cfg(d);
      random_thr_cfg(d);
      reference[d] = 1600;
      current[d] = 400;
      sample_mode[d] = 0;
    end
    model_prochot = 0;
    prochot_seen = 0;
    cycle = 0;
    errors = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    glb.enable = 1'b1;

    // Run: the model steps at each edge, the design is compared after it
    for (int n = 0; n < Cycles; n++) begin
      @(posedge clk);
      model_step();
      cycle++;
      @(negedge clk);
      drive();
      #1;
      compare();

      // Reset in mid-traffic, away from a clock edge
      if (n == Cycles / 2) begin
        $display("tb_dpc_fast: reset at cycle %0d", n);
        rst_n = 1'b0;
        for (int d = 0; d < NumDomains; d++) model[d] = model_idle;
        model_prochot = 0;
        prochot_seen  = 0;
        #1;
        compare();
        repeat (2) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        #1;
        compare();
      end
      if (n % 10000 == 9999) $display("tb_dpc_fast: %0d cycles, %0d errors", n + 1, errors);
    end

    $display("tb_dpc_fast: trips %0d, events %0d (forced %0d, merged %0d), lost %0d, stuck %0d",
             n_trips, n_pushes, n_forced, n_merged, n_lost, n_stuck);
    $display("tb_dpc_fast: slope trips %0d, blanked samples %0d, falls %0d, PROCHOT requests %0d",
             n_slope, n_blank, n_falls, n_prochot);
    $display("tb_dpc_fast: re-trips in the last merge cycle %0d, one-cycle lost marks %0d",
             n_merge_edge, n_lost_blip);
    if (n_trips == 0 || n_pushes == 0 || n_forced == 0 || n_merged == 0 || n_lost == 0 ||
        n_stuck == 0 || n_slope == 0 || n_blank == 0 || n_falls == 0 || n_prochot == 0) begin
      $display("TEST FAILED: the run did not reach every case");
    end else if (errors != 0) begin
      $display("TEST FAILED: %0d mismatches", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
