// Ring counter, crossing and watch

module mrt_cal_ring
  import mrt_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              ring_clk_i,
    input  logic [       7:0] stall_limit_i,
    input  logic              window_start_i,
    input  logic              window_end_i,
    input  logic              watch_i,
    input  logic              health_start_i,
    output logic [CountW-1:0] window_count_o,
    output logic              window_valid_o,
    output logic [CountW-1:0] health_count_o,
    output logic              health_valid_o,
    output logic              stall_o,
    output logic              runaway_step_o
);

  localparam int unsigned HealthCycles = 256;
  localparam int unsigned HealthTimerW = $clog2(HealthCycles);
  localparam logic [HealthTimerW-1:0] HealthLast = HealthTimerW'(HealthCycles - 1);
  localparam int unsigned QuietW = 8;
  localparam logic [QuietW-1:0] QuietMax = {QuietW{1'b1}};
  localparam logic [CountW-1:0] MaxStep = CountW'(2);

  // Ring domain
  logic                    ring_rst_n;
  logic [       GrayW-1:0] ring_binary_q;
  logic [       GrayW-1:0] ring_binary_d;
  logic [       GrayW-1:0] ring_gray_q;

  // Core domain
  logic [       GrayW-1:0] core_gray;
  logic [       GrayW-1:0] core_binary;
  logic [      CountW-1:0] core_value_q;
  logic [      CountW-1:0] core_value_prev_q;
  logic [      CountW-1:0] core_step;
  logic                    core_changed_q;
  logic                    core_step_over_q;
  logic [      QuietW-1:0] core_quiet_q;
  logic                    core_stall_q;
  logic                    core_runaway_q;
  logic [      CountW-1:0] core_window_base_q;
  logic [      CountW-1:0] core_window_count_q;
  logic                    core_window_valid_q;
  logic                    core_health_run_q;
  logic [HealthTimerW-1:0] core_health_timer_q;
  logic                    core_health_end;
  logic [      CountW-1:0] core_health_base_q;
  logic [      CountW-1:0] core_health_count_q;
  logic                    core_health_valid_q;

  // Release the ring domain on its own clock
  mrt_rst_sync u_ring_rst_sync (
      .clk_i (ring_clk_i),
      .rst_ni(rst_ni),
      .rst_no(ring_rst_n)
  );

  // Count ring edges in Gray code
  // The Gray value is taken from the next binary count so that it leaves a
  // flop directly and changes by exactly one bit per ring edge.
  assign ring_binary_d = ring_binary_q + 1'b1;

  always_ff @(posedge ring_clk_i or negedge ring_rst_n) begin
    if (!ring_rst_n) begin
      ring_binary_q <= '0;
      ring_gray_q   <= '0;
    end else begin
      ring_binary_q <= ring_binary_d;
      ring_gray_q   <= ring_binary_d ^ (ring_binary_d >> 1);
    end
  end

  // Bring each Gray bit into the core
  for (genvar bit_index = 0; bit_index < GrayW; bit_index++) begin : g_gray_sync
    mrt_sync #(
        .Width     (1),
        .ResetValue(1'b0)
    ) u_gray_sync (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .data_i(ring_gray_q[bit_index]),
        .data_o(core_gray[bit_index])
    );
  end

  // Convert to binary after the synchronizer
  always_comb begin
    core_binary[GrayW-1] = core_gray[GrayW-1];
    for (int bit_index = GrayW - 2; bit_index >= 0; bit_index--) begin
      core_binary[bit_index] = core_binary[bit_index+1] ^ core_gray[bit_index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_value_q      <= '0;
      core_value_prev_q <= '0;
    end else begin
      core_value_q      <= core_binary;
      core_value_prev_q <= core_value_q;
    end
  end

  // Classify the step of each core cycle
  assign core_step = core_value_q - core_value_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_changed_q   <= 1'b0;
      core_step_over_q <= 1'b0;
    end else begin
      core_changed_q   <= (core_step != '0);
      core_step_over_q <= (core_step > MaxStep);
    end
  end

  // Watch for a stall and for a runaway step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_quiet_q <= '0;
    end else if (!watch_i || core_changed_q) begin
      core_quiet_q <= '0;
    end else if (core_quiet_q != QuietMax) begin
      core_quiet_q <= core_quiet_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_stall_q   <= 1'b0;
      core_runaway_q <= 1'b0;
    end else begin
      core_stall_q   <= watch_i && (core_quiet_q >= stall_limit_i);
      core_runaway_q <= watch_i && core_step_over_q;
    end
  end

  // Measure the common window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_window_base_q <= '0;
    end else if (window_start_i) begin
      core_window_base_q <= core_value_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_window_count_q <= '0;
    end else if (window_end_i) begin
      core_window_count_q <= core_value_q - core_window_base_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_window_valid_q <= 1'b0;
    end else begin
      core_window_valid_q <= window_end_i;
    end
  end

  // Measure the health check
  assign core_health_end = core_health_run_q && (core_health_timer_q == HealthLast);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_health_run_q <= 1'b0;
    end else if (health_start_i || core_health_end) begin
      core_health_run_q <= health_start_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_health_timer_q <= '0;
    end else if (health_start_i) begin
      core_health_timer_q <= '0;
    end else if (core_health_run_q) begin
      core_health_timer_q <= core_health_timer_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_health_base_q <= '0;
    end else if (health_start_i) begin
      core_health_base_q <= core_value_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_health_count_q <= '0;
    end else if (core_health_end && !health_start_i) begin
      core_health_count_q <= core_value_q - core_health_base_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_health_valid_q <= 1'b0;
    end else begin
      core_health_valid_q <= core_health_end && !health_start_i;
    end
  end

  assign window_count_o = core_window_count_q;
  assign window_valid_o = core_window_valid_q;
  assign health_count_o = core_health_count_q;
  assign health_valid_o = core_health_valid_q;
  assign stall_o        = core_stall_q;
  assign runaway_step_o = core_runaway_q;

endmodule
