// Droop detector checker

module mrt_dpc_droop_chk
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned DomainIndex = 0
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          active_i,
    input logic                          close_i,
    input dpc_judge_t                    judge_i,
    input dpc_health_t                   health_i,
    input logic          [NumLevels-1:0] tripped_q,
    input logic          [NumLevels-1:0][FiltW-1:0] count_q,
    input logic                          blanked,
    input logic          [   LevelW-1:0] level_q3_o,
    input logic                          open_o,
    input dpc_counters_t                 counters_o,
    input dpc_log_req_t                  log_event_o
);

  logic chk_active_q;

  // Track reset as data so that the properties sample no reset pin
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_active_q <= 1'b0;
    end else begin
      chk_active_q <= 1'b1;
    end
  end

  // Count clock edges in reset
  // The reset check waits for one edge in reset, because the flops take an
  // asynchronous reset only after the evaluation in which the reset falls, and
  // from a random start they take it at the first edge.
  logic [1:0] chk_reset_edges_q;

  initial chk_reset_edges_q = '0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      chk_reset_edges_q <= '0;
    end else if (chk_reset_edges_q != 2'd3) begin
      chk_reset_edges_q <= chk_reset_edges_q + 2'd1;
    end
  end

  // Detector state in reset
  a_reset_clear :
  assert property (@(posedge clk_i) disable iff (1'b0)
      (!rst_ni && chk_reset_edges_q != '0) |->
      (tripped_q == '0 && count_q == '0 && !open_o && level_q3_o == '0 &&
       counters_o == '0 && !log_event_o.valid))
  else $error("droop detector state not clear in reset");

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || !chk_active_q);

  // Find the highest tripped level
  logic [LevelW-1:0] highest;
  logic              held;

  always_comb begin
    highest = '0;
    for (int l = 0; l < NumLevels; l++) begin
      if (tripped_q[l]) begin
        highest = LevelW'(l + 1);
      end
    end
  end

  assign held = health_i.lost || health_i.stuck;

  // Level is the highest tripped level
  a_level_highest :
  assert property (level_q3_o == highest)
  else $error("domain %0d level %0d is not its highest tripped level", DomainIndex, level_q3_o);

  // Level moves only on a counted sample
  a_level_needs_sample :
  assert property (active_i && !close_i && !held && (!judge_i.valid || blanked) |=>
      level_q3_o == $past(
      level_q3_o
  ))
  else $error("domain %0d level changed without a counted sample", DomainIndex);

  // Held and closed detectors drop to level 0
  a_level_held :
  assert property (active_i && (held || close_i) |=> level_q3_o == '0)
  else $error("domain %0d level not cleared while held or closed", DomainIndex);

  // An event is open whenever the level is up
  a_open_with_level :
  assert property (level_q3_o != '0 |-> open_o)
  else $error("domain %0d level up with no open event", DomainIndex);

  // Log request for one cycle, at the close of an event
  a_log_one_cycle :
  assert property (log_event_o.valid |=> !log_event_o.valid)
  else $error("domain %0d droop log request longer than one cycle", DomainIndex);

  a_log_at_close :
  assert property (log_event_o.valid |-> !open_o && $past(open_o))
  else $error("domain %0d droop log request without an event close", DomainIndex);

  a_log_close_pushes :
  assert property (active_i && open_o ##1 active_i && !open_o |-> log_event_o.valid)
  else $error("domain %0d event closed without a log request", DomainIndex);

  a_log_entry :
  assert property (log_event_o.valid |-> (log_event_o.entry.cause == CAUSE_DROOP) &&
      (log_event_o.entry.domain == DomainIdxW'(DomainIndex)) &&
      (log_event_o.entry.level != '0))
  else $error("domain %0d droop log entry has a wrong cause, domain or level", DomainIndex);

  a_log_idle_entry :
  assert property (!log_event_o.valid |-> log_event_o.entry == '0)
  else $error("domain %0d droop log entry not 0 while idle", DomainIndex);

  // Counters only grow while active, and clear while inactive
  for (genvar l = 0; l < NumLevels; l++) begin : g_level
    a_trips_grow :
    assert property (active_i |=> counters_o.trips[l] >= $past(counters_o.trips[l]))
    else $error("domain %0d level %0d trip counter fell", DomainIndex, l + 1);

    a_residency_grow :
    assert property (active_i |=> counters_o.residency_us[l] >= $past(counters_o.residency_us[l]))
    else $error("domain %0d level %0d residency fell", DomainIndex, l + 1);
  end

  a_inactive_idle :
  assert property (!active_i |=> (level_q3_o == '0) && !open_o && (counters_o == '0) &&
      !log_event_o.valid)
  else $error("domain %0d detector not idle after an inactive cycle", DomainIndex);

endmodule
