// Sense path of one domain

module mrt_dpc_sense_domain
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned DomainIndex = 0
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     active_i,
    input  logic         [TimeW-1:0] now_i,
    input  dpc_det_cfg_t             cfg_i,
    input  logic         [ CurW-1:0] meter_current_i,
    input  logic                     meter_stale_i,
    input  logic                     sns_valid_i,
    input  logic         [VoltW-1:0] sns_volt_i,
    input  logic         [VoltW-1:0] vr_ref_i,
    output dpc_judge_t               judge_q2_o,
    output dpc_health_t              health_q_o,
    output dpc_log_req_t             log_lost_o,
    output dpc_log_req_t             log_stuck_o
);

  localparam int unsigned ProductW = RllW + CurW;
  localparam int unsigned LoadDropW = ProductW - RllShift;
  localparam int unsigned RefDiffW = LoadDropW + 1;
  localparam int unsigned FallW = VoltW + 1;
  localparam int unsigned HistCountW = $clog2(SlopeHistory + 1);
  localparam logic [HistCountW-1:0] HistFull = HistCountW'(SlopeHistory);
  localparam logic [CycleW-1:0] SilenceMax = {CycleW{1'b1}};
  localparam logic [SatCountW-1:0] RunMax = {SatCountW{1'b1}};
  localparam logic [DomainIdxW-1:0] DomainId = DomainIdxW'(DomainIndex);

  // Register the load-line drop
  // The drop runs whether or not the domain is active, so the first sample
  // after an enable already sees the drop of the current meter reading.
  logic [CurW-1:0] drop_current;
  logic [ProductW-1:0] drop_product;
  logic [LoadDropW-1:0] drop_q;

  assign drop_current = meter_stale_i ? cfg_i.stale_current : meter_current_i;
  assign drop_product = ProductW'(cfg_i.rll) * ProductW'(drop_current);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
    end else begin
      drop_q <= drop_product[ProductW-1:RllShift];
    end
  end

  // Select the reference and take off the drop and the offset
  logic        [   VoltW-1:0] reference;
  logic signed [RefDiffW-1:0] ref_less_drop;
  logic        [   VoltW-1:0] effective;
  logic signed [    DefW-1:0] base;

  assign reference = cfg_i.ref_sel_reg ? cfg_i.ref_override : vr_ref_i;
  assign ref_less_drop = $signed(RefDiffW'(reference)) - $signed(RefDiffW'(drop_q));
  assign effective = ref_less_drop[RefDiffW-1] ? '0 : ref_less_drop[VoltW-1:0];
  assign base = $signed(DefW'(effective)) - DefW'(cfg_i.offset);

  // Register the port
  logic                    valid_q1;
  logic        [VoltW-1:0] volt_q1;
  logic        [VoltW-1:0] ref_q1;
  logic signed [ DefW-1:0] base_q1;
  logic                    port_en;

  assign port_en = sns_valid_i && active_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
      volt_q1  <= '0;
      ref_q1   <= '0;
      base_q1  <= '0;
    end else begin
      valid_q1 <= port_en;
      if (port_en) begin
        volt_q1 <= sns_volt_i;
        ref_q1  <= reference;
        base_q1 <= base;
      end
    end
  end

  // Health state
  logic lost_q;
  logic stuck_q;
  logic blocked;

  assign blocked = lost_q || stuck_q;

  // Sample history, empty while lost or stuck
  logic [SlopeHistory-1:0][VoltW-1:0] hist_q;
  logic [  HistCountW-1:0]            hist_count_q;
  logic [  HistCountW-1:0]            hist_count;
  logic [       VoltW-1:0]            prev_ref_q;

  assign hist_count = blocked ? '0 : hist_count_q;

  // Compute the deficit and the level compares
  logic signed [DefW-1:0] deficit;
  logic [NumLevels-1:0] over;
  logic [NumLevels-1:0] under;
  logic signed [DefW-1:0] release_limit[NumLevels];

  assign deficit = base_q1 - $signed(DefW'(volt_q1));

  always_comb begin
    for (int l = 0; l < NumLevels; l++) begin
      release_limit[l] = $signed(DefW'(cfg_i.threshold[l])) - $signed(DefW'(cfg_i.hysteresis[l]));
      over[l] = deficit >= $signed(DefW'(cfg_i.threshold[l]));
      under[l] = deficit < release_limit[l];
    end
  end

  // Compare the fall over the span
  logic        [HistCountW-1:0] span_samples;
  logic        [     VoltW-1:0] span_volt;
  logic signed [     FallW-1:0] fall;
  logic                         slope_trip;

  always_comb begin
    case (cfg_i.slope_span)
      SPAN_1: begin
        span_samples = HistCountW'(1);
        span_volt    = hist_q[0];
      end
      SPAN_2: begin
        span_samples = HistCountW'(2);
        span_volt    = hist_q[1];
      end
      SPAN_4: begin
        span_samples = HistCountW'(4);
        span_volt    = hist_q[3];
      end
      default: begin
        span_samples = HistCountW'(8);
        span_volt    = hist_q[7];
      end
    endcase
  end

  assign fall = $signed(FallW'(span_volt)) - $signed(FallW'(volt_q1));
  assign slope_trip = cfg_i.slope_en && (hist_count >= span_samples) && ($signed(
      DefW'(fall)
  ) >= $signed(
      DefW'(cfg_i.slope_threshold)
  )) && (deficit > cfg_i.slope_floor);

  // Detect a reference step
  logic signed [FallW-1:0] ref_diff;
  logic        [VoltW-1:0] ref_move;
  logic                    ref_step;

  assign ref_diff = $signed(FallW'(ref_q1)) - $signed(FallW'(prev_ref_q));
  assign ref_move = ref_diff[FallW-1] ? VoltW'(-ref_diff) : ref_diff[VoltW-1:0];
  assign ref_step = (hist_count != '0) && (ref_move > cfg_i.blank_step);

  // Register the judge
  dpc_judge_t judge_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      judge_q2 <= '0;
    end else if (!active_i) begin
      judge_q2 <= '0;
    end else if (valid_q1) begin
      judge_q2.valid      <= 1'b1;
      judge_q2.deficit    <= deficit;
      judge_q2.over       <= over;
      judge_q2.under      <= under;
      judge_q2.slope_trip <= slope_trip;
      judge_q2.ref_step   <= ref_step;
    end else begin
      judge_q2.valid      <= 1'b0;
      judge_q2.over       <= '0;
      judge_q2.under      <= '0;
      judge_q2.slope_trip <= 1'b0;
      judge_q2.ref_step   <= 1'b0;
    end
  end

  // Shift the history
  logic [HistCountW-1:0] hist_count_next;

  assign hist_count_next = (hist_count == HistFull) ? HistFull : hist_count + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_q       <= '0;
      hist_count_q <= '0;
      prev_ref_q   <= '0;
    end else if (!active_i) begin
      hist_count_q <= '0;
    end else if (valid_q1) begin
      hist_q       <= {hist_q[SlopeHistory-2:0], volt_q1};
      hist_count_q <= hist_count_next;
      prev_ref_q   <= ref_q1;
    end else if (blocked) begin
      hist_count_q <= '0;
    end
  end

  // Count silent cycles
  logic [CycleW-1:0] silence_q;
  logic [  CycleW:0] silence_next;
  logic              lost_d;

  assign silence_next = {1'b0, silence_q} + 1'b1;
  assign lost_d = !valid_q1 && (lost_q ||
      ((cfg_i.sense_timeout != '0) && (silence_next >= {1'b0, cfg_i.sense_timeout})));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      silence_q <= '0;
    end else if (!active_i || valid_q1) begin
      silence_q <= '0;
    end else if (silence_q != SilenceMax) begin
      silence_q <= silence_next[CycleW-1:0];
    end
  end

  // Count rail samples in a row
  logic [SatCountW-1:0] run_q;
  logic [  SatCountW:0] run_next;
  logic                 rail;
  logic                 stuck_d;

  assign rail = (volt_q1 == '0) || (volt_q1 == VoltMax);
  assign run_next = {1'b0, run_q} + 1'b1;

  always_comb begin
    stuck_d = stuck_q;
    if (valid_q1) begin
      stuck_d = rail && (stuck_q ||
          ((cfg_i.stuck_count != '0) && (run_next >= {1'b0, cfg_i.stuck_count})));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else if (!active_i) begin
      run_q <= '0;
    end else if (valid_q1) begin
      if (!rail) begin
        run_q <= '0;
      end else if (run_q != RunMax) begin
        run_q <= run_next[SatCountW-1:0];
      end
    end
  end

  // Register the marks and their rising edges
  logic lost_rise_q;
  logic stuck_rise_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q       <= 1'b0;
      stuck_q      <= 1'b0;
      lost_rise_q  <= 1'b0;
      stuck_rise_q <= 1'b0;
    end else if (!active_i) begin
      lost_q       <= 1'b0;
      stuck_q      <= 1'b0;
      lost_rise_q  <= 1'b0;
      stuck_rise_q <= 1'b0;
    end else begin
      lost_q       <= lost_d;
      stuck_q      <= stuck_d;
      lost_rise_q  <= lost_d && !lost_q;
      stuck_rise_q <= stuck_d && !stuck_q;
    end
  end

  // Build the log requests
  dpc_log_entry_t lost_entry;
  dpc_log_entry_t stuck_entry;

  always_comb begin
    lost_entry            = '0;
    lost_entry.time_stamp = now_i;
    lost_entry.cause      = CAUSE_SENSE_LOST;
    lost_entry.domain     = DomainId;
    stuck_entry           = lost_entry;
    stuck_entry.cause     = CAUSE_SENSE_STUCK;
  end

  always_comb begin
    log_lost_o  = '0;
    log_stuck_o = '0;
    if (active_i && lost_rise_q) begin
      log_lost_o.valid = 1'b1;
      log_lost_o.entry = lost_entry;
    end
    if (active_i && stuck_rise_q) begin
      log_stuck_o.valid = 1'b1;
      log_stuck_o.entry = stuck_entry;
    end
  end

  // Fields read by the droop detector, and the dropped product bits
  logic unused_inputs;

  assign unused_inputs = ^{cfg_i.filter_m1, cfg_i.blank_time, cfg_i.merge_time,
                           drop_product[RllShift-1:0]};

  assign judge_q2_o = judge_q2;
  assign health_q_o.lost = lost_q;
  assign health_q_o.stuck = stuck_q;

endmodule
