// Vin reciprocal

module mrt_ontime_recip
  import mrt_pkg::*;
#(
    parameter logic [VinW-1:0] ResetAvg = VinW'(3000)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              avg_new_i,
    input  logic [  VinW-1:0] avg_i,
    output logic [RecipW-1:0] recip_o
);

  localparam int unsigned RecipExp = 41;
  localparam int unsigned BitsPerStep = 2;
  localparam int unsigned StepTotal = RecipW / BitsPerStep;
  localparam int unsigned StepW = $clog2(StepTotal + 1);
  localparam int unsigned TrialW = VinW + 1;
  localparam logic [VinW-1:0] VinFloor = VinW'(1024);
  localparam logic [StepW-1:0] StepCount = StepW'(StepTotal);

  // The dividend 2^41 has no bits below the quotient's top, so every step
  // shifts in zeros. Its bits above the quotient give the first remainder,
  // 512, which is below the floor, so the quotient fits in RecipW bits.
  localparam logic [VinW-1:0] RemStart = VinW'(64'd1 << (RecipExp - RecipW));

  // Leave reset with the division of the reset average already loaded, so
  // the quotient is ready 16 cycles later without a start
  localparam logic [VinW-1:0] ResetDivisor = (ResetAvg < VinFloor) ? VinFloor : ResetAvg;

  logic [  VinW-1:0] recip_divisor_q;
  logic [  VinW-1:0] recip_rem_q;
  logic [RecipW-3:0] recip_shift_q;
  logic [ StepW-1:0] recip_steps_q;
  logic [RecipW-1:0] recip_out_q;

  logic [  VinW-1:0] recip_divisor;
  logic [TrialW-1:0] recip_high_trial;
  logic              recip_high_fits;
  logic [  VinW-1:0] recip_high_rem;
  logic [TrialW-1:0] recip_low_trial;
  logic              recip_low_fits;
  logic [  VinW-1:0] recip_rem_next;
  logic [RecipW-1:0] recip_shift_next;
  logic              recip_running;
  logic              recip_last;

  // Floor the divisor
  always_comb begin
    recip_divisor = avg_i;
    if (avg_i < VinFloor) begin
      recip_divisor = VinFloor;
    end
  end

  // Try the higher quotient bit of the step
  // Two bits are taken in each cycle, so a quotient finishes in 16 cycles,
  // within the 24 cycles that separate two averages at the fastest Vin rate.
  assign recip_high_trial = {recip_rem_q, 1'b0};
  assign recip_high_fits  = recip_high_trial >= {1'b0, recip_divisor_q};

  always_comb begin
    recip_high_rem = recip_high_trial[VinW-1:0];
    if (recip_high_fits) begin
      recip_high_rem = VinW'(recip_high_trial - {1'b0, recip_divisor_q});
    end
  end

  // Try the lower quotient bit of the step
  assign recip_low_trial = {recip_high_rem, 1'b0};
  assign recip_low_fits  = recip_low_trial >= {1'b0, recip_divisor_q};

  always_comb begin
    recip_rem_next = recip_low_trial[VinW-1:0];
    if (recip_low_fits) begin
      recip_rem_next = VinW'(recip_low_trial - {1'b0, recip_divisor_q});
    end
  end

  assign recip_shift_next = {recip_shift_q, recip_high_fits, recip_low_fits};
  assign recip_running = recip_steps_q != '0;
  assign recip_last = recip_steps_q == StepW'(1'b1);

  // Restart on every new average
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recip_divisor_q <= ResetDivisor;
    end else if (avg_new_i) begin
      recip_divisor_q <= recip_divisor;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recip_steps_q <= StepCount;
    end else if (avg_new_i) begin
      recip_steps_q <= StepCount;
    end else if (recip_running) begin
      recip_steps_q <= recip_steps_q - StepW'(1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recip_rem_q   <= RemStart;
      recip_shift_q <= '0;
    end else if (avg_new_i) begin
      recip_rem_q   <= RemStart;
      recip_shift_q <= '0;
    end else if (recip_running) begin
      recip_rem_q   <= recip_rem_next;
      recip_shift_q <= recip_shift_next[RecipW-3:0];
    end
  end

  // Hold the last finished quotient
  // A quotient that finishes at the edge of a restart is kept, because its
  // average was current until the cycle before.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recip_out_q <= '0;
    end else if (recip_running && recip_last) begin
      recip_out_q <= recip_shift_next;
    end
  end

  assign recip_o = recip_out_q;

endmodule
