// Calibration reference counter

module mrt_cal_refcnt
  import mrt_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic window_start_o,
    output logic window_end_o
);

  localparam int unsigned WindowCycles = 2 ** WindowW;
  localparam int unsigned GapCycles = 64;
  localparam int unsigned PeriodCycles = WindowCycles + GapCycles;
  localparam int unsigned PhaseW = $clog2(PeriodCycles);
  localparam logic [PhaseW-1:0] LastPhase = PhaseW'(PeriodCycles - 1);
  localparam logic [PhaseW-1:0] WindowLastPhase = PhaseW'(WindowCycles - 1);

  logic [PhaseW-1:0] ref_phase_q;
  logic [PhaseW-1:0] ref_phase_d;
  logic              ref_wrap;
  logic              ref_window_start_q;
  logic              ref_window_end_q;

  // Count the window and its gap
  assign ref_wrap    = (ref_phase_q == LastPhase);
  assign ref_phase_d = ref_wrap ? '0 : ref_phase_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_phase_q <= '0;
    end else begin
      ref_phase_q <= ref_phase_d;
    end
  end

  // Mark both ends, 4096 cycles apart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_window_start_q <= 1'b0;
      ref_window_end_q   <= 1'b0;
    end else begin
      ref_window_start_q <= ref_wrap;
      ref_window_end_q   <= (ref_phase_q == WindowLastPhase);
    end
  end

  assign window_start_o = ref_window_start_q;
  assign window_end_o   = ref_window_end_q;

endmodule
