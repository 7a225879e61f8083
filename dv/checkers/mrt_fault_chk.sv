// Fault manager checker

module mrt_fault_chk
  import mrt_pkg::*;
#(
    parameter int unsigned NumSlots = 23
) (
    // A checker reads only the fields its properties need
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                         clk_i,
    input logic                         rst_ni,
    input limit_cfg_t                   limit_cfg_i,
    input cmd_t                         cmd_i,
    input ref_out_t                     ref_out_i,
    input cal_fault_t                   cal_fault_i,
    input fault_cal_t                   fault_cal_i,
    input fault_ctrl_t                  fault_ctrl_i,
    input fault_status_t                fault_status_i,
    input logic          [NumSlots-1:0] raise_i,
    input source_e       [NumSlots-1:0] source_i,
    input cause_e        [NumSlots-1:0] cause_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned AnswerCycles = 8;

  // Enable the properties one edge after reset
  logic checks_on_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  rail_state_e state;
  rail_state_e state_past;
  logic        rail_on;
  logic        fault_state;
  logic        stages_on;

  assign state = fault_ctrl_i.rail_state;
  assign stages_on = fault_ctrl_i.stages_enable;
  assign rail_on = (state == RAIL_SOFTSTART) || (state == RAIL_REGULATE);
  assign fault_state = (state == RAIL_FAULT_OFF) || (state == RAIL_HICCUP_WAIT) ||
                       (state == RAIL_LATCHED);

  // Keep last cycle's state, clear command and dropped count
  logic             fault_clear_past;
  logic [DropW-1:0] dropped_past;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_past       <= RAIL_OFF;
      fault_clear_past <= 1'b0;
      dropped_past     <= '0;
    end else begin
      state_past       <= state;
      fault_clear_past <= cmd_i.fault_clear;
      dropped_past     <= fault_status_i.dropped;
    end
  end

  // Decode the allowed successors of the last state
  logic move_legal;

  always_comb begin
    move_legal = state == state_past;
    case (state_past)
      RAIL_OFF: move_legal = move_legal || (state == RAIL_CALIBRATE);
      RAIL_CALIBRATE: move_legal = move_legal || (state == RAIL_SOFTSTART) || (state == RAIL_OFF);
      RAIL_SOFTSTART:
      move_legal = move_legal || (state == RAIL_REGULATE) || (state == RAIL_FAULT_OFF) ||
          (state == RAIL_HICCUP_WAIT) || (state == RAIL_LATCHED) || (state == RAIL_OFF);
      RAIL_REGULATE:
      move_legal = move_legal || (state == RAIL_FAULT_OFF) || (state == RAIL_HICCUP_WAIT) ||
          (state == RAIL_LATCHED) || (state == RAIL_OFF);
      RAIL_FAULT_OFF, RAIL_HICCUP_WAIT:
      move_legal = move_legal || (state == RAIL_SOFTSTART) || (state == RAIL_OFF);
      RAIL_LATCHED: move_legal = move_legal || (state == RAIL_OFF);
      default: move_legal = 1'b0;
    endcase
  end

  // Move the rail only along legal transitions
  a_rail_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q) move_legal)
  else $error("illegal rail transition from %0d to %0d", state_past, state);

  // Leave LATCHED only on a fault clear
  a_latched_exit :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      (state_past == RAIL_LATCHED && state != RAIL_LATCHED) |-> fault_clear_past)
  else $error("rail left LATCHED without a fault clear");

  // Keep the stages disabled outside SOFTSTART and REGULATE
  a_stages_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q) !rail_on |-> !stages_on)
  else $error("stages enabled in rail state %0d", state);

  // Raise power good exactly in REGULATE
  a_pgood :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      fault_ctrl_i.pgood == (state == RAIL_REGULATE))
  else $error("power good does not match REGULATE");

  // Raise the alert for a fault state or a filled log
  a_alert :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      fault_status_i.alert == (fault_state || (fault_status_i.level != '0)))
  else $error("alert does not match the rail state and log level");

  // Hold the log level within its depth
  a_level_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      fault_status_i.level <= LogLevelW'(LogDepth))
  else $error("log level %0d above the depth", fault_status_i.level);

  // Saturate the dropped count, never wrapping
  a_dropped_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      fault_status_i.dropped >= dropped_past)
  else $error("dropped count went down from %0d", dropped_past);

  // Look up the configured response of a rail cause
  function automatic response_e response_of(cause_e cause);
    case (cause)
      CAUSE_OVERVOLTAGE: return limit_cfg_i.ov_response;
      CAUSE_UNDERVOLTAGE: return limit_cfg_i.uv_response;
      CAUSE_OC_PHASE: return limit_cfg_i.oc_phase_response;
      CAUSE_OC_TOTAL: return limit_cfg_i.oc_total_response;
      CAUSE_OVERTEMP: return limit_cfg_i.ot_response;
      default: return RESP_LOG_ONLY;
    endcase
  endfunction

  // Sort the raised protection causes by their configured response
  logic restart_raised;
  logic latch_raised;

  always_comb begin
    restart_raised = 1'b0;
    latch_raised   = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      response_e response;
      response = response_of(cause_i[s]);
      if (raise_i[s] && (source_i[s] == SRC_RAIL)) begin
        latch_raised = latch_raised || (response == RESP_LATCH);
        restart_raised = restart_raised || (response == RESP_SHUTDOWN) || (response == RESP_HICCUP);
      end
    end
  end

  // Count the microsecond ticks since the rail entered FAULT_OFF
  logic [UsW-1:0] off_ticks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      off_ticks_q <= '0;
    end else if (state != RAIL_FAULT_OFF) begin
      off_ticks_q <= '0;
    end else if (ref_out_i.us_tick && (off_ticks_q != '1)) begin
      off_ticks_q <= off_ticks_q + 1'b1;
    end
  end

  logic [FaultCountW-1:0] restarts;
  logic [FaultCountW-1:0] restart_max;
  logic [FaultCountW-1:0] restarts_past;
  logic [FaultCountW-1:0] restart_max_past;

  assign restarts = fault_status_i.hiccup_count;
  assign restart_max = limit_cfg_i.hiccup_max;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restarts_past    <= '0;
      restart_max_past <= '0;
    end else begin
      restarts_past    <= restarts;
      restart_max_past <= restart_max;
    end
  end

  // Hold FAULT_OFF for the minimum off time
  logic off_time_short;
  assign off_time_short = off_ticks_q < limit_cfg_i.hiccup_wait_us;

  a_fault_off_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      (state == RAIL_FAULT_OFF && off_time_short) |=> state != RAIL_SOFTSTART)
  else $error("rail left FAULT_OFF before HICCUP_CFG.WAIT_US ticks");

  // Latch a shutdown or hiccup response that finds the restart count at MAX
  a_restart_limit_latches :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      (restart_raised && cmd_i.rail_en && restarts >= restart_max) |=> state == RAIL_LATCHED)
  else $error("restart response at the restart bound did not latch");

  // Count a shutdown or hiccup response below MAX as one restart
  a_restart_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      (restart_raised && !latch_raised && cmd_i.rail_en && restarts < restart_max) |=>
      ((state == RAIL_FAULT_OFF || state == RAIL_HICCUP_WAIT) && restarts == restarts_past + 1'b1))
  else $error("restart response below the bound did not count one restart");

  // Raise the restart count only up to MAX
  a_restart_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
      restarts > restarts_past |-> restarts <= restart_max_past)
  else $error("restart count rose to %0d past MAX %0d", restarts, restart_max_past);

  // Count the retries since each line's last pass, give-up or dropped retry
  logic [NumLines-1:0][RetryW:0] retries_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retries_q <= '0;
    end else begin
      for (int l = 0; l < NumLines; l++) begin
        if (fault_cal_i.give_up[l] || cal_fault_i.aborted[l] ||
            (cal_fault_i.result_valid[l] && cal_fault_i.result_cause[l] == CAUSE_NONE)) begin
          retries_q[l] <= '0;
        end else if (fault_cal_i.retry[l]) begin
          retries_q[l] <= retries_q[l] + 1'b1;
        end
      end
    end
  end

  // Start a recovery only from a phase that has just left fine mode
  for (genvar p = 0; p < NumPhases; p++) begin : g_phase
    a_recover_coarse :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        fault_cal_i.recover[p] |-> (!fault_ctrl_i.fine_mode[p] && $past(
        fault_ctrl_i.fine_mode[p]
    )))
    else $error("phase %0d recovery strobe outside a fallback from fine mode", p);

    a_recover_strobe :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        fault_cal_i.recover[p] |=> !fault_cal_i.recover[p])
    else $error("phase %0d recovery strobe longer than one cycle", p);
  end

  for (genvar l = 0; l < NumLines; l++) begin : g_line
    logic failed;
    assign failed = cal_fault_i.result_valid[l] && (cal_fault_i.result_cause[l] != CAUSE_NONE);

    // Give up only after three retries
    a_give_up_after_retries :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        fault_cal_i.give_up[l] |-> (retries_q[l] == (RetryW + 1)'(MaxRetries)))
    else $error("line %0d gave up after %0d retries", l, retries_q[l]);

    // Retry only below the limit
    a_retry_below_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        fault_cal_i.retry[l] |-> (retries_q[l] < (RetryW + 1)'(MaxRetries)))
    else $error("line %0d retried past the limit", l);

    // Answer every failed attempt within eight cycles
    a_answer :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        failed |-> ##[1:AnswerCycles] (fault_cal_i.retry[l] || fault_cal_i.give_up[l]))
    else $error("line %0d failed attempt not answered", l);

    // Never answer both ways
    a_one_answer :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on_q)
        !(fault_cal_i.retry[l] && fault_cal_i.give_up[l]))
    else $error("line %0d got a retry and a give-up together", l);
  end

endmodule
