// Phase trim hand-off

module mrt_cal_handoff
  import mrt_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             sar_launch_i,
    input  logic             sar_req_i,
    input  logic [TrimW-1:0] sar_code_i,
    input  logic             pass_i,
    input  logic             fail_i,
    input  logic             abort_i,
    input  logic             abort_keep_i,
    input  logic             delta_up_i,
    input  logic             delta_down_i,
    input  logic             active_i,
    input  logic             fine_i,
    input  logic             start_i,
    input  logic             busy_i,
    input  logic             stages_enable_i,
    input  logic             done_i,
    input  logic             ring_en_i,
    input  logic             eop_level_i,
    output logic [TrimW-1:0] trim_o,
    output logic             ready_o,
    output logic             clip_o
);

  localparam int unsigned QueueW = 8;
  localparam logic signed [QueueW-1:0] QueueMax = {1'b0, {(QueueW - 1) {1'b1}}};
  localparam logic signed [QueueW-1:0] QueueMin = {1'b1, {(QueueW - 1) {1'b0}}};
  localparam logic signed [QueueW-1:0] QueueOne = QueueW'(1);
  localparam logic [TrimW-1:0] TrimTop = '1;
  localparam logic [TrimW-1:0] TrimBottom = '0;

  logic        [ TrimW-1:0] trim_q;
  logic        [ TrimW-1:0] trim_d;
  logic                     trim_en;
  logic        [ TrimW-1:0] good_trim_q;
  logic        [ TrimW-1:0] good_trim_d;
  logic                     good_trim_en;
  logic                     restore_pending_q;
  logic signed [QueueW-1:0] queue_q;
  logic signed [QueueW-1:0] queue_d;
  logic                     queue_en;
  logic signed [QueueW-1:0] queue_in;
  logic signed [QueueW-1:0] queue_out;
  logic signed [QueueW-1:0] queue_sum;
  logic                     queue_up;
  logic                     queue_down;
  logic                     line_quiet;
  logic                     launching_q;
  logic                     launch_pulse;
  logic                     write_allowed;
  logic                     sar_allowed;
  logic                     sar_write;
  logic                     restore_write;
  logic                     delta_slot;
  logic                     apply_up;
  logic                     apply_down;
  logic                     apply_move;
  logic                     line_free;
  logic                     placed_q;
  logic                     return_slot;

  // Note whether the phase has started since it entered rotation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_q <= 1'b0;
    end else if (start_i || !active_i) begin
      placed_q <= active_i;
    end
  end

  // Find the cycles in which the line may change
  // A start in this cycle sets the pulse flop at the next edge, so it blocks
  // a change just like a pulse in progress. A phase back in rotation that has
  // not started yet waits for its ready line, so its restore and deltas may
  // land before its first start.
  assign line_quiet = !busy_i && !start_i;
  assign write_allowed = line_quiet && (!active_i || !fine_i);

  // Note whether the pulse in flight launches the line
  // A pulse started in coarse-only mode never launches it, so an attempt may
  // write its codes during that pulse and its windows keep their grid. A pulse
  // cut by the stage disable clears its pulse and launch flops at that edge
  // and cannot launch again, so its line is free from the next cycle although
  // busy lasts to the nominal pulse-done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launching_q <= 1'b0;
    end else if (start_i || !busy_i || !stages_enable_i) begin
      launching_q <= start_i && fine_i && stages_enable_i;
    end
  end

  assign launch_pulse = (start_i && fine_i) || (busy_i && launching_q);
  assign sar_allowed = !launch_pulse && (!active_i || !fine_i);
  assign delta_slot = !start_i && (done_i || (!active_i && !busy_i));
  assign return_slot = line_quiet && !placed_q;

  // Pick one change per cycle: attempt code, restore, then one queued LSB
  assign sar_write = sar_req_i && (trim_q != sar_code_i) && sar_allowed;
  assign restore_write = !sar_req_i && restore_pending_q && (write_allowed || return_slot);
  assign queue_up = !queue_q[QueueW-1] && (queue_q != '0);
  assign queue_down = queue_q[QueueW-1];
  assign apply_up = !sar_req_i && !restore_pending_q && (delta_slot || return_slot) && queue_up;
  assign apply_down = !sar_req_i && !restore_pending_q && (delta_slot || return_slot) && queue_down;
  assign apply_move = (apply_up && (trim_q != TrimTop)) || (apply_down && (trim_q != TrimBottom));
  assign clip_o = (apply_up && (trim_q == TrimTop)) || (apply_down && (trim_q == TrimBottom));

  always_comb begin
    trim_d = trim_q;
    if (sar_write) begin
      trim_d = sar_code_i;
    end else if (restore_write) begin
      trim_d = good_trim_q;
    end else if (apply_up) begin
      trim_d = trim_q + 1'b1;
    end else if (apply_down) begin
      trim_d = trim_q - 1'b1;
    end
  end

  assign trim_en = sar_write || restore_write || apply_move;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_q <= TrimMid;
    end else if (trim_en) begin
      trim_q <= trim_d;
    end
  end

  // Follow the last good trim and the deltas applied since its pass
  always_comb begin
    good_trim_d = good_trim_q;
    if (pass_i) begin
      good_trim_d = sar_code_i;
    end else if (apply_up) begin
      good_trim_d = trim_q + 1'b1;
    end else if (apply_down) begin
      good_trim_d = trim_q - 1'b1;
    end
  end

  assign good_trim_en = pass_i || apply_move;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      good_trim_q <= TrimMid;
    end else if (good_trim_en) begin
      good_trim_q <= good_trim_d;
    end
  end

  // Restore after an abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restore_pending_q <= 1'b0;
    end else if (abort_i || sar_req_i || restore_write) begin
      restore_pending_q <= abort_i;
    end
  end

  // Queue deltas, counting applied and clipped LSBs alike
  assign queue_in  = delta_up_i ? QueueOne : (delta_down_i ? -QueueOne : '0);
  assign queue_out = apply_up ? QueueOne : (apply_down ? -QueueOne : '0);
  assign queue_sum = queue_q + queue_in - queue_out;

  always_comb begin
    queue_d = queue_sum;
    if (fail_i || (abort_i && !abort_keep_i)) begin
      queue_d = '0;
    end else if (pass_i) begin
      queue_d = queue_in;
    end else if ((queue_q == QueueMax) && delta_up_i) begin
      queue_d = QueueMax;
    end else if ((queue_q == QueueMin) && delta_down_i) begin
      queue_d = QueueMin;
    end
  end

  assign queue_en = delta_up_i || delta_down_i || apply_up || apply_down || pass_i || fail_i ||
      abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
    end else if (queue_en) begin
      queue_q <= queue_d;
    end
  end

  // Report the line ready
  // An attempt holds the line from the cycle it is launched to its result or
  // abort, so a returning phase in fine mode waits for the restore instead of
  // entering rotation on a trial code.
  assign line_free = !sar_launch_i && !sar_req_i && !restore_pending_q;
  assign ready_o = !ring_en_i && !eop_level_i && (queue_q == '0) && line_free;
  assign trim_o = trim_q;

endmodule
