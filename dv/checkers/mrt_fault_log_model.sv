// Cause log reference model

module mrt_fault_log_model
  import mrt_pkg::*;
#(
    parameter int unsigned NumSlots = 23
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     us_tick_i,
    input  logic                                     pop_i,
    input  logic       [ NumSlots-1:0]               raise_i,
    input  source_e    [ NumSlots-1:0]               source_i,
    input  logic       [ NumSlots-1:0][LineIdxW-1:0] index_i,
    input  cause_e     [ NumSlots-1:0]               cause_i,
    input  action_e    [ NumSlots-1:0]               action_i,
    input  logic       [ NumSlots-1:0][ RepeatW-1:0] repeats_i,
    output logic       [TimestampW-1:0]              time_o,
    output logic       [ NumSlots-1:0]               wait_o,
    output log_entry_t [ NumSlots-1:0]               slot_o,
    output logic       [ NumSlots-1:0]               grant_o,
    output logic       [ NumSlots-1:0]               overrun_o,
    output logic       [ NumSlots-1:0]               capture_o,
    output logic       [$clog2(NumSlots+1)-1:0]      overruns_o,
    output logic                                     drain_valid_o,
    output log_entry_t                               drain_o,
    output log_entry_t [ LogDepth-1:0]               queue_o,
    output logic       [ LogLevelW-1:0]              level_o,
    output logic       [ LogLevelW-1:0]              level_next_o,
    output logic                                     pop_o,
    output logic                                     push_o,
    output logic                                     full_drop_o,
    output logic       [     DropW-1:0]              dropped_o,
    output logic                                     logged_o,
    output logic                                     drop_o
);

  localparam int unsigned SlotCountW = $clog2(NumSlots + 1);
  localparam logic [LogLevelW-1:0] LevelFull = LogLevelW'(LogDepth);
  localparam int unsigned PlaceW = $clog2(LogDepth);

  logic       [TimestampW-1:0] time_q;
  logic       [  NumSlots-1:0] wait_q;
  log_entry_t [  NumSlots-1:0] slot_q;
  logic       [  NumSlots-1:0] grant;
  logic       [  NumSlots-1:0] overrun;
  logic       [  NumSlots-1:0] capture;
  logic       [SlotCountW-1:0] overrun_count;
  logic       [SlotCountW-1:0] overruns_q;
  logic                        drain_valid_q;
  log_entry_t                  drain_q;
  log_entry_t                  grant_entry;
  log_entry_t [  LogDepth-1:0] queue_q;
  log_entry_t [  LogDepth-1:0] queue_d;
  logic       [ LogLevelW-1:0] level_q;
  logic       [ LogLevelW-1:0] level_d;
  logic       [    PlaceW-1:0] tail;
  logic                        pop;
  logic                        push;
  logic                        full_drop;
  logic       [     DropW+1:0] dropped_sum;
  logic       [     DropW-1:0] dropped_q;
  logic                        logged_q;
  logic                        drop_q;

  // Count microseconds
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else if (us_tick_i) begin
      time_q <= time_q + 1'b1;
    end
  end

  // Grant the lowest waiting slot
  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      grant[s] = wait_q[s] && !taken;
      taken = taken || wait_q[s];
    end
  end

  // Drop a cause whose slot still waits
  always_comb begin
    overrun_count = '0;
    for (int s = 0; s < NumSlots; s++) begin
      overrun[s] = raise_i[s] && wait_q[s] && !grant[s];
      capture[s] = raise_i[s] && !overrun[s];
      overrun_count = overrun_count + SlotCountW'(overrun[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      slot_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        wait_q[s] <= capture[s] || (wait_q[s] && !grant[s]);
        if (capture[s]) begin
          slot_q[s].timestamp <= time_q;
          slot_q[s].source    <= source_i[s];
          slot_q[s].index     <= index_i[s];
          slot_q[s].cause     <= cause_i[s];
          slot_q[s].action    <= action_i[s];
          slot_q[s].repeats   <= repeats_i[s];
        end
      end
    end
  end

  // Take the granted cause into the drain stage
  always_comb begin
    grant_entry = drain_q;
    for (int s = 0; s < NumSlots; s++) begin
      if (grant[s]) begin
        grant_entry = slot_q[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid_q <= 1'b0;
      drain_q       <= '0;
    end else begin
      drain_valid_q <= |wait_q;
      drain_q       <= grant_entry;
    end
  end

  // Shift the log on a pop and append on a push
  assign pop = pop_i && (level_q != '0);
  assign push = drain_valid_q && ((level_q != LevelFull) || pop);
  assign full_drop = drain_valid_q && !push;
  assign level_d = level_q + LogLevelW'(push) - LogLevelW'(pop);
  assign tail = PlaceW'(level_q - LogLevelW'(pop));

  always_comb begin
    queue_d = queue_q;
    if (pop) begin
      for (int i = 0; i < LogDepth - 1; i++) begin
        queue_d[i] = queue_q[i+1];
      end
    end
    if (push) begin
      queue_d[tail] = drain_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q <= '0;
      level_q <= '0;
    end else begin
      queue_q <= queue_d;
      level_q <= level_d;
    end
  end

  // Count the drops, saturating
  assign dropped_sum = (DropW + 2)'(dropped_q) + (DropW + 2)'(overruns_q) + (DropW + 2)'(full_drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overruns_q <= '0;
      dropped_q  <= '0;
      logged_q   <= 1'b0;
      drop_q     <= 1'b0;
    end else begin
      overruns_q <= overrun_count;
      dropped_q  <= (dropped_sum > (DropW + 2)'({DropW{1'b1}})) ? '1 : dropped_sum[DropW-1:0];
      logged_q   <= push;
      drop_q     <= full_drop || (overruns_q != '0);
    end
  end

  // Drive the outputs
  assign time_o        = time_q;
  assign wait_o        = wait_q;
  assign slot_o        = slot_q;
  assign grant_o       = grant;
  assign overrun_o     = overrun;
  assign capture_o     = capture;
  assign overruns_o    = overruns_q;
  assign drain_valid_o = drain_valid_q;
  assign drain_o       = drain_q;
  assign queue_o       = queue_q;
  assign level_o       = level_q;
  assign level_next_o  = level_d;
  assign pop_o         = pop;
  assign push_o        = push;
  assign full_drop_o   = full_drop;
  assign dropped_o     = dropped_q;
  assign logged_o      = logged_q;
  assign drop_o        = drop_q;

endmodule
