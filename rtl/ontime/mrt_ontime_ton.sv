// Base on-time arithmetic

module mrt_ontime_ton
  import mrt_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               vin_valid_i,
    input  logic [   VinW-1:0] vin_sample_i,
    input  logic [   RefW-1:0] ref_code_i,
    input  logic [   TswW-1:0] tsw_i,
    input  logic [CoarseW-1:0] min_on_i,
    output logic [   VinW-1:0] vin_avg_o,
    output logic [   TonW-1:0] base_ton_o,
    output logic [   TonW-1:0] phase_base_o,
    output logic [CoarseW-1:0] phase_min_on_o
);

  // BASE_TON follows a new reference code or TSW after 8 edges, a new MIN_ON
  // after 3 and a new VIN_AVG after 23, of which 16 are the reciprocal's steps.

  // Average widths
  localparam int unsigned BlockLog = 2;
  localparam int unsigned VinSumW = VinW + BlockLog;
  localparam logic [VinW-1:0] VinAvgReset = VinW'(3000);

  // Product widths
  localparam int unsigned RtW = RefW + TswW;
  localparam int unsigned SplitW = 16;
  localparam int unsigned RtHiW = RtW - SplitW;
  localparam int unsigned RecipHiW = RecipW - SplitW;
  localparam int unsigned LhW = SplitW + RecipHiW;
  localparam int unsigned HlW = RtHiW + SplitW;
  localparam int unsigned HhW = RtHiW + RecipHiW;
  localparam int unsigned CrossW = ((LhW > HlW) ? LhW : HlW) + 1;
  localparam int unsigned FullW = RtW + RecipW;
  localparam int unsigned UpperW = FullW - 2 * SplitW + 1;

  // Rounding and clamp
  localparam int unsigned TonShift = 45;
  localparam int unsigned UpperShift = TonShift - 2 * SplitW;
  localparam int unsigned RawW = UpperW - UpperShift;
  localparam logic [HhW-1:0] RoundHalf = HhW'(1) << (UpperShift - 1);
  localparam logic [CoarseW-1:0] MinOnFloor = CoarseW'(1);

  // Vin average
  logic [VinSumW-1:0] vin_sum_q;
  logic [BlockLog-1:0] vin_count_q;
  logic [VinW-1:0] vin_avg_q;
  logic [VinSumW-1:0] vin_sum_next;
  logic vin_block_end;
  logic vin_avg_load;

  // Product pipeline
  logic [RecipW-1:0] recip;
  logic [RecipW-1:0] ton_recip_q2;
  logic [RefW-1:0] ton_ref_q1;
  logic [TswW-1:0] ton_tsw_q1;
  logic [RtW-1:0] ton_rt_q2;
  logic [SplitW-1:0] ton_ll_hi_q3;
  logic [LhW-1:0] ton_lh_q3;
  logic [HlW-1:0] ton_hl_q3;
  logic [HhW-1:0] ton_hh_q3;
  logic [SplitW-1:0] ton_ll_hi_q4;
  logic [CrossW-1:0] ton_cross_q4;
  logic [HhW-1:0] ton_hh_q4;
  logic ton_carry_q5;
  logic [UpperW-1:0] ton_upper_q5;
  logic [RawW-1:0] ton_raw_q6;
  logic [CoarseW-1:0] ton_min_on_q6;
  logic [TonW-1:0] ton_clamp_q7;
  logic [TonW-1:0] ton_base_q8;

  logic [SplitW:0] ton_low_sum;
  logic [CoarseW-1:0] ton_min_on;
  logic [TonW-1:0] ton_floor;
  logic [TonW-1:0] ton_clamp;

  // Sum blocks of four samples
  assign vin_sum_next  = vin_sum_q + VinSumW'(vin_sample_i);
  assign vin_block_end = vin_count_q == '1;
  assign vin_avg_load  = vin_valid_i && vin_block_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vin_count_q <= '0;
      vin_sum_q   <= '0;
    end else if (vin_valid_i) begin
      vin_count_q <= vin_count_q + BlockLog'(1'b1);
      vin_sum_q   <= vin_block_end ? '0 : vin_sum_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vin_avg_q <= VinAvgReset;
    end else if (vin_avg_load) begin
      vin_avg_q <= vin_sum_next[VinSumW-1:BlockLog];
    end
  end

  // Start the reciprocal at the edge that registers the new average
  mrt_ontime_recip #(
      .ResetAvg(VinAvgReset)
  ) u_recip (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .avg_new_i(vin_avg_load),
      .avg_i    (vin_sum_next[VinSumW-1:BlockLog]),
      .recip_o  (recip)
  );

  // Register the operands ahead of the multiplier (stage 1)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ton_ref_q1 <= '0;
      ton_tsw_q1 <= '0;
    end else begin
      ton_ref_q1 <= ref_code_i;
      ton_tsw_q1 <= tsw_i;
    end
  end

  // Multiply the reference code by the period (stage 2)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ton_rt_q2 <= '0;
    end else begin
      ton_rt_q2 <= RtW'(ton_ref_q1) * RtW'(ton_tsw_q1);
    end
  end

  // Raise the reciprocal by one (stage 2)
  // Q + 1 exceeds 2^41 / V, which keeps the product above the exact quotient by
  // less than half the spacing of its possible values. The rounding is then
  // exact, and an exact half rounds up.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ton_recip_q2 <= '0;
    end else begin
      ton_recip_q2 <= recip + RecipW'(1'b1);
    end
  end

  // Form the partial products with the reciprocal (stage 3)
  // The low product's bottom half is dropped because no other term reaches
  // those bits, so it can carry nothing upwards.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ton_ll_hi_q3 <= '0;
      ton_lh_q3    <= '0;
      ton_hl_q3    <= '0;
      ton_hh_q3    <= '0;
    end else begin
      ton_ll_hi_q3 <= SplitW'((2 * SplitW)'(ton_rt_q2[SplitW-1:0]) *
                              (2 * SplitW)'(ton_recip_q2[SplitW-1:0]) >> SplitW);
      ton_lh_q3 <= LhW'(ton_rt_q2[SplitW-1:0]) * LhW'(ton_recip_q2[RecipW-1:SplitW]);
      ton_hl_q3 <= HlW'(ton_rt_q2[RtW-1:SplitW]) * HlW'(ton_recip_q2[SplitW-1:0]);
      ton_hh_q3 <= HhW'(ton_rt_q2[RtW-1:SplitW]) * HhW'(ton_recip_q2[RecipW-1:SplitW]);
    end
  end

  // Add the cross terms and fold the rounding half into the high term (stage 4)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ton_ll_hi_q4 <= '0;
      ton_cross_q4 <= '0;
      ton_hh_q4    <= '0;
    end else begin
      ton_ll_hi_q4 <= ton_ll_hi_q3;
      ton_cross_q4 <= CrossW'(ton_lh_q3) + CrossW'(ton_hl_q3);
      ton_hh_q4    <= ton_hh_q3 + RoundHalf;
    end
  end

  // Add the high word and take the low word's carry (stage 5)
  assign ton_low_sum = (SplitW + 1)'(ton_ll_hi_q4) + (SplitW + 1)'(ton_cross_q4[SplitW-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ton_carry_q5 <= 1'b0;
      ton_upper_q5 <= '0;
    end else begin
      ton_carry_q5 <= ton_low_sum[SplitW];
      ton_upper_q5 <= UpperW'(ton_hh_q4) + UpperW'(ton_cross_q4[CrossW-1:SplitW]);
    end
  end

  // Floor MIN_ON at one cycle
  // A setting of 0 would otherwise allow a count of 0, which has no launch edge.
  always_comb begin
    ton_min_on = min_on_i;
    if (min_on_i < MinOnFloor) begin
      ton_min_on = MinOnFloor;
    end
  end

  // Round and register the floor with it (stage 6)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ton_raw_q6    <= '0;
      ton_min_on_q6 <= MinOnFloor;
    end else begin
      ton_raw_q6    <= RawW'((ton_upper_q5 + UpperW'(ton_carry_q5)) >> UpperShift);
      ton_min_on_q6 <= ton_min_on;
    end
  end

  // Clamp (stage 7)
  assign ton_floor = {ton_min_on_q6, TapW'(0)};

  always_comb begin
    ton_clamp = ton_raw_q6[TonW-1:0];
    if (ton_raw_q6 < RawW'(ton_floor)) begin
      ton_clamp = ton_floor;
    end else if (ton_raw_q6 > RawW'(TonMax)) begin
      ton_clamp = TonMax;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ton_clamp_q7 <= '0;
    end else begin
      ton_clamp_q7 <= ton_clamp;
    end
  end


  // Register BASE_TON at the edge that registers the phase on-times (stage 8)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ton_base_q8 <= '0;
    end else begin
      ton_base_q8 <= ton_clamp_q7;
    end
  end

  assign vin_avg_o = vin_avg_q;
  assign base_ton_o = ton_base_q8;
  assign phase_base_o = ton_clamp_q7;
  assign phase_min_on_o = ton_min_on;

endmodule
