// Droop detector of one domain

module mrt_dpc_droop_domain
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned DomainIndex = 0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       active_i,
    input  dpc_time_t                  time_i,
    input  dpc_det_cfg_t               cfg_i,
    input  logic                       close_i,
    input  dpc_judge_t                 judge_i,
    input  dpc_health_t                health_i,
    output logic          [LevelW-1:0] level_q3_o,
    output logic                       open_o,
    output dpc_counters_t              counters_o,
    output dpc_log_req_t               log_event_o
);

  localparam logic [DomainIdxW-1:0] DomainId = DomainIdxW'(DomainIndex);
  localparam logic [DurW-1:0] DurMax = {DurW{1'b1}};
  localparam logic [TripCountW-1:0] TripMax = {TripCountW{1'b1}};
  localparam logic [ResidW-1:0] ResidMax = {ResidW{1'b1}};

  // Decide which judge counts
  logic              held;
  logic              blank_start;
  logic              blanked;
  logic              counted;
  logic [CycleW-1:0] blank_q;

  assign held = health_i.lost || health_i.stuck;
  assign blank_start = !close_i && !held && judge_i.valid && judge_i.ref_step &&
      (cfg_i.blank_time != '0);
  assign blanked = blank_start || (blank_q != '0);
  assign counted = judge_i.valid && !close_i && !held && !blanked;

  // Run the trip and release filters
  logic [NumLevels-1:0]            tripped_q;
  logic [NumLevels-1:0]            tripped_d;
  logic [NumLevels-1:0][FiltW-1:0] count_q;
  logic [NumLevels-1:0][FiltW-1:0] count_d;

  always_comb begin
    tripped_d = tripped_q;
    count_d   = count_q;
    if (close_i || held) begin
      tripped_d = '0;
      count_d   = '0;
    end else if (counted) begin
      for (int l = 0; l < NumLevels; l++) begin
        if (tripped_q[l] ? judge_i.under[l] : judge_i.over[l]) begin
          if (count_q[l] >= cfg_i.filter_m1[l]) begin
            tripped_d[l] = !tripped_q[l];
            count_d[l]   = '0;
          end else begin
            count_d[l] = count_q[l] + 1'b1;
          end
        end else begin
          count_d[l] = '0;
        end
      end
      if (judge_i.slope_trip) begin
        tripped_d[0] = 1'b1;
        count_d[0]   = '0;
      end
    end
  end

  // Take the highest tripped level
  logic [LevelW-1:0] level_q;
  logic [LevelW-1:0] level_d;

  always_comb begin
    level_d = '0;
    for (int l = 0; l < NumLevels; l++) begin
      if (tripped_d[l]) begin
        level_d = LevelW'(l + 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tripped_q <= '0;
      count_q   <= '0;
      level_q   <= '0;
    end else if (!active_i) begin
      tripped_q <= '0;
      count_q   <= '0;
      level_q   <= '0;
    end else begin
      tripped_q <= tripped_d;
      count_q   <= count_d;
      level_q   <= level_d;
    end
  end

  // Count down the blanking time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blank_q <= '0;
    end else if (!active_i || close_i) begin
      blank_q <= '0;
    end else if (blank_start) begin
      blank_q <= cfg_i.blank_time - 1'b1;
    end else if (blank_q != '0) begin
      blank_q <= blank_q - 1'b1;
    end
  end

  // Classify the cycle for the event
  logic open_q;
  logic opening;
  logic returning;
  logic merging;
  logic merge_last;
  logic push;
  logic [CycleW-1:0] merge_left_q;

  assign opening = !open_q && (level_d != '0);
  assign returning = open_q && (level_q != '0) && (level_d == '0);
  assign merging = open_q && (level_q == '0) && (level_d == '0);
  assign merge_last = merging && (merge_left_q == '0);
  assign push = open_q && (close_i || (returning && (cfg_i.merge_time == '0)) || merge_last);

  // Track the event record
  logic        [ TimeW-1:0] start_q;
  logic        [LevelW-1:0] peak_q;
  logic signed [  DefW-1:0] deep_q;
  logic        [  DurW-1:0] run_q;
  logic        [  DurW-1:0] dur_q;
  logic        [  DurW-1:0] duration;

  assign duration = (level_q != '0) ? run_q : dur_q;

  // The record is loaded when an event opens and is not cleared when it
  // closes, so the close decision, which comes late in the cycle, drives only
  // the open flag and the request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      start_q      <= '0;
      peak_q       <= '0;
      deep_q       <= '0;
      run_q        <= '0;
      dur_q        <= '0;
      merge_left_q <= '0;
    end else if (!active_i) begin
      open_q       <= 1'b0;
      start_q      <= '0;
      peak_q       <= '0;
      deep_q       <= '0;
      run_q        <= '0;
      dur_q        <= '0;
      merge_left_q <= '0;
    end else begin
      open_q <= opening || (open_q && !push);
      if (opening) begin
        start_q <= time_i.now;
        peak_q  <= level_d;
        deep_q  <= judge_i.deficit;
        run_q   <= DurW'(1);
      end else if (open_q) begin
        if (level_d > peak_q) begin
          peak_q <= level_d;
        end
        if (counted && (judge_i.deficit > deep_q)) begin
          deep_q <= judge_i.deficit;
        end
        if (run_q != DurMax) begin
          run_q <= run_q + 1'b1;
        end
        if (returning) begin
          dur_q        <= run_q;
          merge_left_q <= cfg_i.merge_time - 1'b1;
        end else if (merging) begin
          merge_left_q <= merge_left_q - 1'b1;
        end
      end
    end
  end

  // Register the log request
  logic           log_valid_q;
  dpc_log_entry_t log_entry_q;

  // The entry is taken every cycle, since it is read only in the cycle after
  // the push.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_entry_q <= '0;
    end else if (!active_i) begin
      log_valid_q <= 1'b0;
      log_entry_q <= '0;
    end else begin
      log_valid_q            <= push;
      log_entry_q.time_stamp <= start_q;
      log_entry_q.duration   <= duration;
      log_entry_q.cause      <= CAUSE_DROOP;
      log_entry_q.domain     <= DomainId;
      log_entry_q.level      <= peak_q;
      log_entry_q.deficit    <= deep_q;
    end
  end

  always_comb begin
    log_event_o = '0;
    if (active_i && log_valid_q) begin
      log_event_o.valid = 1'b1;
      log_event_o.entry = log_entry_q;
    end
  end

  // Count trips and residency
  dpc_counters_t counters_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_q <= '0;
    end else if (!active_i) begin
      counters_q <= '0;
    end else begin
      for (int l = 0; l < NumLevels; l++) begin
        if ((level_q < LevelW'(l + 1)) && (level_d >= LevelW'(l + 1)) &&
            (counters_q.trips[l] != TripMax)) begin
          counters_q.trips[l] <= counters_q.trips[l] + 1'b1;
        end
        if (time_i.us_tick && (level_q >= LevelW'(l + 1)) &&
            (counters_q.residency_us[l] != ResidMax)) begin
          counters_q.residency_us[l] <= counters_q.residency_us[l] + 1'b1;
        end
      end
    end
  end

  // Fields read by the sense unit
  logic unused_inputs;

  assign unused_inputs = ^{cfg_i.threshold, cfg_i.hysteresis, cfg_i.slope_en, cfg_i.slope_span,
                           cfg_i.slope_threshold, cfg_i.slope_floor, cfg_i.blank_step,
                           cfg_i.ref_sel_reg, cfg_i.ref_override, cfg_i.offset, cfg_i.rll,
                           cfg_i.stale_current, cfg_i.sense_timeout, cfg_i.stuck_count};

  assign level_q3_o = level_q;
  assign open_o = open_q;
  assign counters_o = counters_q;

endmodule
