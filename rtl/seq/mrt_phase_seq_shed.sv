// Phase add and shed

module mrt_phase_seq_shed
  import mrt_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 shed_en_i,
    input  logic [     TotW-1:0] shed_threshold_i,
    input  logic [     TotW-1:0] add_threshold_i,
    input  logic [      UsW-1:0] dwell_us_i,
    input  logic [  PhaseIdxW:0] min_phases_i,
    input  logic                 us_tick_i,
    input  logic                 boost_i,
    input  logic                 shed_cancel_i,
    input  logic                 running_i,
    input  logic [NumPhases-1:0] phase_en_i,
    input  logic [NumPhases-1:0] takeout_in_i,
    input  logic [NumPhases-1:0] settled_i,
    input  logic [  PhaseIdxW:0] active_count_i,
    input  logic [     TotW-1:0] total_i,
    output logic [NumPhases-1:0] shed_mark_o
);

  // A threshold times a phase count of up to NumPhases
  localparam int unsigned LimitW = TotW + PhaseIdxW + 1;

  typedef logic [NumPhases-1:0] phase_mask_t;

  phase_mask_t               shed_mark_q;
  phase_mask_t               shed_mark_d;

  logic        [ LimitW-1:0] shed_limit_q1;
  logic        [ LimitW-1:0] add_limit_q1;
  logic        [PhaseIdxW:0] limit_count_q1;
  logic                      total_below_q2;
  logic                      total_above_q2;
  logic        [PhaseIdxW:0] limit_count_q2;

  logic        [    UsW-1:0] dwell_q;
  logic        [    UsW-1:0] dwell_d;
  logic                      dwell_en;

  // Scale a threshold by a phase count with shifts and adds
  function automatic logic [LimitW-1:0] scale_by_count(logic [TotW-1:0] threshold,
                                                       logic [PhaseIdxW:0] count);
    logic [LimitW-1:0] sum;
    sum = '0;
    for (int bit_index = 0; bit_index <= PhaseIdxW; bit_index++) begin
      if (count[bit_index]) begin
        sum = sum + (LimitW'(threshold) << bit_index);
      end
    end
    return sum;
  endfunction

  // Isolate the lowest set bit
  function automatic phase_mask_t lowest_one(phase_mask_t value);
    return value & (~value + phase_mask_t'(1));
  endfunction

  // Isolate the highest set bit
  function automatic phase_mask_t highest_one(phase_mask_t value);
    phase_mask_t found;
    found = '0;
    for (int p = 0; p < NumPhases; p++) begin
      if (value[p]) begin
        found = '0;
        found[p] = 1'b1;
      end
    end
    return found;
  endfunction

  // Register the scaled thresholds, stage 1
  logic [PhaseIdxW:0] shed_count;
  assign shed_count = (active_count_i == '0) ? '0 : active_count_i - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shed_limit_q1  <= '0;
      add_limit_q1   <= '0;
      limit_count_q1 <= '0;
    end else begin
      shed_limit_q1  <= scale_by_count(shed_threshold_i, shed_count);
      add_limit_q1   <= scale_by_count(add_threshold_i, active_count_i);
      limit_count_q1 <= active_count_i;
    end
  end

  // Compare the signed total against both limits, stage 2
  logic signed [LimitW:0] total_wide;
  assign total_wide = (LimitW + 1)'($signed(total_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_below_q2 <= 1'b0;
      total_above_q2 <= 1'b0;
      limit_count_q2 <= '0;
    end else begin
      total_below_q2 <= total_wide < $signed({1'b0, shed_limit_q1});
      total_above_q2 <= total_wide > $signed({1'b0, add_limit_q1});
      limit_count_q2 <= limit_count_q1;
    end
  end

  // Decide one add or shed at a time
  // The compare results are used only once they were formed from the current
  // count, because a count change takes two cycles to reach them.
  logic compare_fresh;
  logic change_idle;
  logic restore_all;
  logic clear_marks;
  logic shed_armed;
  logic shed_go;
  logic add_go;

  assign compare_fresh = limit_count_q2 == active_count_i;
  assign change_idle = &settled_i;
  assign restore_all = ~shed_en_i | ~running_i;
  assign clear_marks = restore_all | boost_i | shed_cancel_i;
  assign shed_armed = ~clear_marks & change_idle & compare_fresh & total_below_q2;
  assign shed_go = shed_armed & (dwell_q >= dwell_us_i) & (active_count_i > min_phases_i);
  assign add_go = ~restore_all & change_idle & compare_fresh & total_above_q2;

  phase_mask_t shed_pick;
  phase_mask_t add_pick;
  assign shed_pick = shed_go ? highest_one(takeout_in_i & ~shed_mark_q) : '0;
  assign add_pick  = add_go ? lowest_one(shed_mark_q & phase_en_i) : '0;

  // Count the dwell in microsecond ticks
  always_comb begin
    dwell_en = 1'b0;
    dwell_d  = dwell_q;
    if (!shed_armed || shed_go) begin
      dwell_en = dwell_q != '0;
      dwell_d  = '0;
    end else if (us_tick_i && dwell_q != '1) begin
      dwell_en = 1'b1;
      dwell_d  = dwell_q + 1'b1;
    end
  end

  // Mark a phase for shedding, and clear the mark to add it back
  // Boost, a sample above the boost threshold, a cleared SHED_DWELL.EN or a
  // stopped rail clears every mark.
  always_comb begin
    if (clear_marks) begin
      shed_mark_d = '0;
    end else begin
      shed_mark_d = (shed_mark_q | shed_pick) & ~add_pick;
    end
  end

  // Register the marks and the dwell
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shed_mark_q <= '0;
      dwell_q     <= '0;
    end else begin
      shed_mark_q <= shed_mark_d;
      if (dwell_en) begin
        dwell_q <= dwell_d;
      end
    end
  end

  assign shed_mark_o = shed_mark_q;

endmodule
