// On-time phase pulse

module mrt_ontime_phase
  import mrt_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [   TonW-1:0] base_i,
    input  logic [CoarseW-1:0] min_on_i,
    input  logic [   BalW-1:0] balance_i,
    input  logic [   InsW-1:0] offset_i,
    input  logic               start_i,
    input  logic               fine_mode_i,
    input  logic               stages_enable_i,
    input  logic               eop_i,
    output logic               pwm_o,
    output logic [   TapW-1:0] tap_o,
    output logic               launch_o,
    output logic               on_o,
    output logic               busy_o,
    output logic               done_o,
    output logic               bad_missing_o,
    output logic               bad_early_o,
    output logic               eop_level_o
);

  // On-time widths
  localparam int unsigned SumW = TonW + 2;
  localparam int unsigned RoundW = SumW - TapW;
  localparam logic [CoarseW-1:0] CoarseMax = {CoarseW{1'b1}};
  localparam logic signed [SumW-1:0] SumMax = SumW'(TonMax);
  localparam logic signed [SumW-1:0] HalfCycle = SumW'(1) <<< (TapW - 1);
  localparam logic signed [RoundW-1:0] RoundMax = RoundW'(CoarseMax);

  // The counter is loaded with C + 3, so it reads 4, 2 and 0 in the cycles
  // before the launch, fine clear and pulse-done edges. C is at least 1.
  localparam int unsigned LeftW = CoarseW + 1;
  localparam logic [LeftW-1:0] LeftBias = LeftW'(3);
  localparam logic [LeftW-1:0] LeftAtLaunch = LeftW'(4);
  localparam logic [LeftW-1:0] LeftAtFineClear = LeftW'(2);
  localparam logic [LeftW-1:0] LeftAtDone = LeftW'(0);

  // On-time registers
  logic        [   TonW-1:0] ontime_fine_q8;
  logic        [CoarseW-1:0] ontime_coarse_q8;

  logic signed [   SumW-1:0] ontime_base;
  logic signed [   SumW-1:0] ontime_balance;
  logic signed [   SumW-1:0] ontime_offset;
  logic signed [   SumW-1:0] ontime_floor;
  logic signed [   SumW-1:0] ontime_fine_sum;
  logic signed [   SumW-1:0] ontime_coarse_sum;
  logic signed [ RoundW-1:0] ontime_coarse_round;
  logic signed [ RoundW-1:0] ontime_coarse_floor;
  logic        [   TonW-1:0] ontime_fine;
  logic        [CoarseW-1:0] ontime_coarse;

  // Pulse state
  logic                      pulse_q;
  logic                      launch_q;
  logic                      armed_q;
  logic                      busy_q;
  logic                      fine_q;
  logic        [  LeftW-1:0] left_q;
  logic        [   TapW-1:0] tap_q;
  logic                      eop_early_q;
  logic                      eop_seen_q;
  logic                      done_q;
  logic                      bad_missing_q;
  logic                      cut_q;
  logic                      bad_early_q;

  logic                      eop_level;
  logic                      eop_seen;
  logic                      start_accept;
  logic        [CoarseW-1:0] start_coarse;
  logic        [  LeftW-1:0] left_load;
  logic                      at_launch;
  logic                      at_clear;
  logic                      at_done;
  logic                      pulse_set;
  logic                      pulse_clear;
  logic                      launch_set;
  logic                      launch_clear;
  logic                      armed_set;

  // Extend the terms, balance with its sign
  assign ontime_base = $signed(SumW'(base_i));
  assign ontime_balance = SumW'($signed(balance_i));
  assign ontime_offset = $signed(SumW'(offset_i));
  assign ontime_floor = $signed(SumW'({min_on_i, TapW'(0)}));
  assign ontime_coarse_floor = $signed(RoundW'(min_on_i));

  // Clamp the fine on-time
  assign ontime_fine_sum = ontime_base + ontime_balance - ontime_offset;

  always_comb begin
    ontime_fine = ontime_fine_sum[TonW-1:0];
    if (ontime_fine_sum < ontime_floor) begin
      ontime_fine = ontime_floor[TonW-1:0];
    end else if (ontime_fine_sum > SumMax) begin
      ontime_fine = TonMax;
    end
  end

  // Round the coarse-only count
  // Rounding before the clamp gives the same count, because rounding is
  // monotonic and takes the bounds MIN_ON x 16 and 8191 to MIN_ON and 512.
  assign ontime_coarse_sum   = ontime_base + ontime_balance + HalfCycle;
  assign ontime_coarse_round = RoundW'(ontime_coarse_sum >>> TapW);

  always_comb begin
    ontime_coarse = ontime_coarse_round[CoarseW-1:0];
    if (ontime_coarse_round < ontime_coarse_floor) begin
      ontime_coarse = min_on_i;
    end else if (ontime_coarse_round > RoundMax) begin
      ontime_coarse = CoarseMax;
    end
  end

  // Register the on-times at the edge that registers BASE_TON, so that a start
  // latches the on-time formed from the BASE_TON of the cycle before it
  // These registers have no reset and load during reset as well, from the
  // reset BASE_TON, so a start in the first cycle after reset gets the on-time
  // of that cycle rather than a fixed reset value.
  always_ff @(posedge clk_i) begin
    ontime_fine_q8   <= ontime_fine;
    ontime_coarse_q8 <= ontime_coarse;
  end

  // Synchronize end of pulse
  mrt_sync #(
      .Width(1)
  ) u_eop_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(eop_i),
      .data_o(eop_level)
  );

  // Ignore a start while busy
  // The sequencer never sends one, and a restart could set the pulse flop
  // while armed is still high.
  assign start_accept = start_i && !busy_q;

  // Decode the pulse edges
  assign start_coarse = fine_mode_i ? ontime_fine_q8[TonW-1:TapW] : ontime_coarse_q8;
  assign left_load = LeftW'(start_coarse) + LeftBias;

  assign at_launch = busy_q && (left_q == LeftAtLaunch);
  assign at_done = busy_q && (left_q == LeftAtDone);
  assign at_clear = busy_q && (left_q == (fine_q ? LeftAtFineClear : LeftAtLaunch));

  assign pulse_set = start_accept && stages_enable_i;
  assign pulse_clear = at_clear || !stages_enable_i;
  assign launch_set = at_launch && fine_q && pulse_q && stages_enable_i;
  assign launch_clear = (at_clear && fine_q) || !stages_enable_i;
  assign armed_set = at_launch && fine_q;

  // Latch the pulse at start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fine_q <= 1'b0;
      left_q <= '0;
    end else if (start_accept) begin
      fine_q <= fine_mode_i;
      left_q <= left_load;
    end else if (busy_q && !at_done) begin
      left_q <= left_q - LeftW'(1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (start_accept || at_done) begin
      busy_q <= start_accept;
    end
  end

  // Load the tap on a fine start, hold it otherwise
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_q <= '0;
    end else if (start_accept && fine_mode_i) begin
      tap_q <= ontime_fine_q8[TapW-1:0];
    end
  end

  // Drive the pulse, launch and armed flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_q <= 1'b0;
    end else if (pulse_set || pulse_clear) begin
      pulse_q <= pulse_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_q <= 1'b0;
    end else if (launch_set || launch_clear) begin
      launch_q <= launch_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
    end else if (armed_set || at_done) begin
      armed_q <= armed_set;
    end
  end

  // Watch the line
  assign eop_seen = eop_seen_q || (armed_q && eop_level);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eop_early_q <= 1'b0;
    end else if (start_accept) begin
      eop_early_q <= 1'b0;
    end else if (at_launch) begin
      eop_early_q <= eop_level;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eop_seen_q <= 1'b0;
    end else if (start_accept) begin
      eop_seen_q <= 1'b0;
    end else if (armed_q) begin
      eop_seen_q <= eop_seen;
    end
  end

  // Note a pulse cut by disabled stages, which gets no verdict
  // Only a start refused by the disable or a pulse flop cleared by it is a
  // cut. A disable after the flop has cleared at C+2 keeps the verdict, so a
  // stopped line is still judged when the rail drops just after its pulse.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q <= 1'b0;
    end else if (start_accept) begin
      cut_q <= !stages_enable_i;
    end else if (pulse_q && !stages_enable_i) begin
      cut_q <= 1'b1;
    end
  end

  // Strobe pulse-done and the verdict
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q        <= 1'b0;
      bad_early_q   <= 1'b0;
      bad_missing_q <= 1'b0;
    end else begin
      done_q        <= at_done;
      bad_early_q   <= at_done && fine_q && !cut_q && eop_early_q;
      bad_missing_q <= at_done && fine_q && !cut_q && !eop_early_q && !eop_seen;
    end
  end

  // Form the output with the pulse gate
  mrt_pulse_gate u_pulse_gate (
      .pulse_i(pulse_q),
      .eop_i  (eop_i),
      .armed_i(armed_q),
      .pwm_o  (pwm_o)
  );

  assign tap_o = tap_q;
  assign launch_o = launch_q;
  assign on_o = pulse_q;
  assign busy_o = busy_q;
  assign done_o = done_q;
  assign bad_missing_o = bad_missing_q;
  assign bad_early_o = bad_early_q;
  assign eop_level_o = eop_level;

endmodule
