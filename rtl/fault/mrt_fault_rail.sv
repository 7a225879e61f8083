// Rail state machine and protection

module mrt_fault_rail
  import mrt_pkg::*;
#(
    parameter int unsigned NumRailSlots = 6
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  limit_cfg_t                                   limit_cfg_i,
    input  logic                                         rail_en_i,
    input  logic                                         fault_clear_i,
    input  logic                                         ss_done_i,
    input  logic                                         us_tick_i,
    input  logic                                         all_done_i,
    input  logic                                         sample_valid_i,
    input  logic                                         sample_negative_i,
    input  logic                                         ov_i,
    input  logic                                         uv_i,
    input  logic        [   NumPhases-1:0]               oc_phase_i,
    input  logic                                         oc_total_i,
    input  logic                                         ot_i,
    input  logic                                         ot_clear_i,
    output rail_state_e                                  rail_state_o,
    output logic                                         stages_enable_o,
    output logic                                         integ_hold_o,
    output logic                                         ov_mask_o,
    output logic                                         ss_restart_o,
    output logic                                         pgood_o,
    output logic        [ FaultCountW-1:0]               hiccup_count_o,
    output logic                                         cal_done_o,
    output logic                                         fault_state_next_o,
    output logic        [NumRailSlots-1:0]               rail_raise_o,
    output cause_e      [NumRailSlots-1:0]               rail_cause_o,
    output action_e     [NumRailSlots-1:0]               rail_action_o,
    output logic        [NumRailSlots-1:0][LineIdxW-1:0] rail_index_o
);

  // Protection conditions, in cause order
  localparam int unsigned ProtOv = 0;
  localparam int unsigned ProtUv = 1;
  localparam int unsigned ProtOcPhase = 2;
  localparam int unsigned ProtOcTotal = 3;
  localparam int unsigned ProtOt = 4;
  localparam int unsigned NumProt = 5;
  localparam int unsigned SlotHiccupLimit = NumProt;

  typedef logic [NumProt-1:0] prot_mask_t;

  // Outcome of the responses raised in one cycle
  typedef enum logic [2:0] {
    OUTCOME_NONE         = 3'd0,
    OUTCOME_LATCH        = 3'd1,
    OUTCOME_HICCUP_LIMIT = 3'd2,
    OUTCOME_SHUTDOWN     = 3'd3,
    OUTCOME_HICCUP       = 3'd4
  } outcome_e;

  // Lowest set bit of the per-phase overcurrent flags
  function automatic logic [LineIdxW-1:0] lowest_index(logic [NumPhases-1:0] value);
    logic [LineIdxW-1:0] found;
    found = '0;
    for (int p = NumPhases - 1; p >= 0; p--) begin
      if (value[p]) begin
        found = LineIdxW'(p);
      end
    end
    return found;
  endfunction

  rail_state_e                   state_q;
  rail_state_e                   state_d;
  logic                          state_first_q;
  logic                          hold_q;
  logic                          hold_d;
  logic                          stages_q;
  logic                          ss_restart_q;
  logic                          pgood_q;
  logic                          cal_done_q;
  logic        [        UsW-1:0] timer_q;
  logic        [        UsW-1:0] timer_d;
  logic                          timer_en;
  logic        [FaultCountW-1:0] restart_count_q;
  logic        [FaultCountW-1:0] restart_count_d;
  logic                          restart_count_en;
  prot_mask_t                    condition_q;
  prot_mask_t                    shutdown_wait_q;
  prot_mask_t                    shutdown_wait_d;
  logic                          shutdown_wait_en;

  // Qualify each condition with the rail state
  logic                          rail_on;
  prot_mask_t                    condition;
  prot_mask_t                    raised;
  prot_mask_t                    cleared;

  assign rail_on = (state_q == RAIL_SOFTSTART) || (state_q == RAIL_REGULATE);

  always_comb begin
    condition[ProtOv]      = ov_i && rail_on && !hold_q;
    condition[ProtUv]      = uv_i && (state_q == RAIL_REGULATE);
    condition[ProtOcPhase] = (|oc_phase_i) && rail_on;
    condition[ProtOcTotal] = oc_total_i && rail_on;
    condition[ProtOt]      = ot_i && rail_on;

    cleared[ProtOv]        = !ov_i;
    cleared[ProtUv]        = !uv_i;
    cleared[ProtOcPhase]   = !(|oc_phase_i);
    cleared[ProtOcTotal]   = !oc_total_i;
    cleared[ProtOt]        = ot_clear_i;
  end

  // Answer each condition once as it rises
  assign raised = condition & ~condition_q;

  response_e  [NumProt-1:0] response;
  prot_mask_t               raised_latch;
  prot_mask_t               raised_shutdown;
  prot_mask_t               raised_hiccup;

  always_comb begin
    response[ProtOv]      = limit_cfg_i.ov_response;
    response[ProtUv]      = limit_cfg_i.uv_response;
    response[ProtOcPhase] = limit_cfg_i.oc_phase_response;
    response[ProtOcTotal] = limit_cfg_i.oc_total_response;
    response[ProtOt]      = limit_cfg_i.ot_response;
    for (int c = 0; c < NumProt; c++) begin
      raised_latch[c]    = raised[c] && (response[c] == RESP_LATCH);
      raised_shutdown[c] = raised[c] && (response[c] == RESP_SHUTDOWN);
      raised_hiccup[c]   = raised[c] && (response[c] == RESP_HICCUP);
    end
  end

  // Resolve the responses, latch first and then a cleared rail enable
  // Shutdown and hiccup share one restart bound, so that a fault which clears
  // as soon as the stages are off cannot restart the rail without end.
  outcome_e outcome;
  logic     restarts_spent;
  assign restarts_spent = restart_count_q >= limit_cfg_i.hiccup_max;

  always_comb begin
    if (|raised_latch) begin
      outcome = OUTCOME_LATCH;
    end else if (!rail_en_i) begin
      outcome = OUTCOME_NONE;
    end else if (|raised_shutdown) begin
      outcome = restarts_spent ? OUTCOME_HICCUP_LIMIT : OUTCOME_SHUTDOWN;
    end else if (|raised_hiccup) begin
      outcome = restarts_spent ? OUTCOME_HICCUP_LIMIT : OUTCOME_HICCUP;
    end else begin
      outcome = OUTCOME_NONE;
    end
  end

  // Report every raised condition with the action the rail took
  action_e outcome_action;

  always_comb begin
    case (outcome)
      OUTCOME_LATCH, OUTCOME_HICCUP_LIMIT: outcome_action = ACT_LATCH;
      OUTCOME_SHUTDOWN: outcome_action = ACT_SHUTDOWN;
      OUTCOME_HICCUP: outcome_action = ACT_HICCUP;
      OUTCOME_NONE: outcome_action = ACT_LOGGED;
      default: outcome_action = ACT_LOGGED;
    endcase

    rail_cause_o[ProtOv]      = CAUSE_OVERVOLTAGE;
    rail_cause_o[ProtUv]      = CAUSE_UNDERVOLTAGE;
    rail_cause_o[ProtOcPhase] = CAUSE_OC_PHASE;
    rail_cause_o[ProtOcTotal] = CAUSE_OC_TOTAL;
    rail_cause_o[ProtOt]      = CAUSE_OVERTEMP;
    for (int c = 0; c < NumProt; c++) begin
      rail_raise_o[c]  = raised[c];
      rail_action_o[c] = (response[c] == RESP_LOG_ONLY) ? ACT_LOGGED : outcome_action;
      rail_index_o[c]  = '0;
    end
    rail_index_o[ProtOcPhase] = lowest_index(oc_phase_i);

    rail_raise_o[SlotHiccupLimit] = outcome == OUTCOME_HICCUP_LIMIT;
    rail_cause_o[SlotHiccupLimit] = CAUSE_HICCUP_LIMIT;
    rail_action_o[SlotHiccupLimit] = ACT_LATCH;
    rail_index_o[SlotHiccupLimit] = '0;
  end

  // Step the rail
  // CALIBRATE and SOFTSTART ignore all_done and ss_done in their first cycle,
  // because both come from units that answer the new state one edge later.
  prot_mask_t shutdown_left;
  logic       wait_done;
  assign shutdown_left = shutdown_wait_q & ~cleared;
  assign wait_done = timer_q >= limit_cfg_i.hiccup_wait_us;

  always_comb begin
    state_d = state_q;
    case (state_q)
      RAIL_OFF: begin
        if (rail_en_i) begin
          state_d = RAIL_CALIBRATE;
        end
      end
      RAIL_CALIBRATE: begin
        if (!rail_en_i) begin
          state_d = RAIL_OFF;
        end else if (all_done_i && !state_first_q) begin
          state_d = RAIL_SOFTSTART;
        end
      end
      RAIL_SOFTSTART, RAIL_REGULATE: begin
        if (outcome == OUTCOME_LATCH || outcome == OUTCOME_HICCUP_LIMIT) begin
          state_d = RAIL_LATCHED;
        end else if (!rail_en_i) begin
          state_d = RAIL_OFF;
        end else if (outcome == OUTCOME_SHUTDOWN) begin
          state_d = RAIL_FAULT_OFF;
        end else if (outcome == OUTCOME_HICCUP) begin
          state_d = RAIL_HICCUP_WAIT;
        end else if (state_q == RAIL_SOFTSTART && ss_done_i && !state_first_q) begin
          state_d = RAIL_REGULATE;
        end
      end
      RAIL_FAULT_OFF: begin
        if (!rail_en_i) begin
          state_d = RAIL_OFF;
        end else if ((shutdown_left == '0) && wait_done) begin
          state_d = RAIL_SOFTSTART;
        end
      end
      RAIL_HICCUP_WAIT: begin
        if (!rail_en_i) begin
          state_d = RAIL_OFF;
        end else if (wait_done) begin
          state_d = RAIL_SOFTSTART;
        end
      end
      RAIL_LATCHED: begin
        if (fault_clear_i) begin
          state_d = RAIL_OFF;
        end
      end
      default: begin
        state_d = RAIL_OFF;
      end
    endcase
  end

  logic state_change;
  logic softstart_entry;
  logic restart_entry;
  logic calibrate_exit;
  assign state_change = state_d != state_q;
  assign softstart_entry = state_change && (state_d == RAIL_SOFTSTART);
  assign restart_entry = state_change && ((state_d == RAIL_FAULT_OFF) || (state_d == RAIL_HICCUP_WAIT));
  assign calibrate_exit = (state_q == RAIL_CALIBRATE) && (state_d == RAIL_SOFTSTART);

  // Hold the end of the startup calibration until the rail next enters OFF
  // The restarts from FAULT_OFF and HICCUP_WAIT skip CALIBRATE, so the flag
  // stays set through them.
  logic cal_done_en;
  logic cal_done_d;
  assign cal_done_en = calibrate_exit || (state_d == RAIL_OFF);
  assign cal_done_d  = calibrate_exit;

  // Remember which shutdown conditions must clear
  always_comb begin
    shutdown_wait_en = 1'b0;
    shutdown_wait_d  = shutdown_wait_q;
    if (state_change) begin
      shutdown_wait_en = 1'b1;
      shutdown_wait_d  = (state_d == RAIL_FAULT_OFF) ? raised_shutdown : '0;
    end else if (state_q == RAIL_FAULT_OFF) begin
      shutdown_wait_en = 1'b1;
      shutdown_wait_d  = shutdown_left;
    end
  end

  // Hold the stages, integrator and overvoltage check at soft-start entry
  // until a non-negative error sample or the end of the ramp
  logic pickup;
  assign pickup = (sample_valid_i && !sample_negative_i) || (ss_done_i && !state_first_q);

  always_comb begin
    if (softstart_entry) begin
      hold_d = 1'b1;
    end else if (state_d == RAIL_SOFTSTART) begin
      hold_d = hold_q && !pickup;
    end else begin
      hold_d = 1'b0;
    end
  end

  // Time each state in microsecond ticks
  always_comb begin
    timer_en = 1'b0;
    timer_d  = timer_q;
    if (state_change) begin
      timer_en = timer_q != '0;
      timer_d  = '0;
    end else if (us_tick_i && timer_q != '1) begin
      timer_en = 1'b1;
      timer_d  = timer_q + 1'b1;
    end
  end

  // Count shutdown and hiccup restarts, cleared after a full wait in REGULATE
  // An entry needs the count below MAX, so the increment cannot wrap.
  logic restart_count_clear;
  assign restart_count_clear = fault_clear_i || (state_q == RAIL_OFF) ||
                               ((state_q == RAIL_REGULATE) && wait_done);

  always_comb begin
    restart_count_en = 1'b0;
    restart_count_d  = restart_count_q;
    if (restart_entry) begin
      restart_count_en = 1'b1;
      restart_count_d  = restart_count_q + 1'b1;
    end else if (restart_count_clear) begin
      restart_count_en = restart_count_q != '0;
      restart_count_d  = '0;
    end
  end

  // Register the rail state and its outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= RAIL_OFF;
      state_first_q   <= 1'b0;
      hold_q          <= 1'b0;
      stages_q        <= 1'b0;
      ss_restart_q    <= 1'b0;
      pgood_q         <= 1'b0;
      cal_done_q      <= 1'b0;
      condition_q     <= '0;
      timer_q         <= '0;
      restart_count_q <= '0;
      shutdown_wait_q <= '0;
    end else begin
      state_q       <= state_d;
      state_first_q <= state_change;
      hold_q        <= hold_d;
      stages_q      <= (state_d == RAIL_REGULATE) || ((state_d == RAIL_SOFTSTART) && !hold_d);
      ss_restart_q  <= softstart_entry;
      pgood_q       <= state_d == RAIL_REGULATE;
      condition_q   <= condition;
      if (cal_done_en) begin
        cal_done_q <= cal_done_d;
      end
      if (timer_en) begin
        timer_q <= timer_d;
      end
      if (restart_count_en) begin
        restart_count_q <= restart_count_d;
      end
      if (shutdown_wait_en) begin
        shutdown_wait_q <= shutdown_wait_d;
      end
    end
  end

  // Drive the outputs
  assign rail_state_o = state_q;
  assign stages_enable_o = stages_q;
  assign integ_hold_o = hold_q;
  assign ov_mask_o = hold_q;
  assign ss_restart_o = ss_restart_q;
  assign pgood_o = pgood_q;
  assign hiccup_count_o = restart_count_q;
  assign cal_done_o = cal_done_q || calibrate_exit;
  assign fault_state_next_o = (state_d == RAIL_FAULT_OFF) || (state_d == RAIL_HICCUP_WAIT) ||
                              (state_d == RAIL_LATCHED);

  // Leave the limits that other units apply
  logic unused_limits;
  assign unused_limits = ^{
      limit_cfg_i.ov_threshold,
      limit_cfg_i.ov_count,
      limit_cfg_i.uv_threshold,
      limit_cfg_i.uv_count,
      limit_cfg_i.oc_phase_limit,
      limit_cfg_i.oc_phase_count,
      limit_cfg_i.oc_total_limit,
      limit_cfg_i.oc_total_count,
      limit_cfg_i.ot_limit,
      limit_cfg_i.ot_hysteresis,
      limit_cfg_i.shed_threshold,
      limit_cfg_i.add_threshold,
      limit_cfg_i.shed_dwell_us,
      limit_cfg_i.min_phases,
      limit_cfg_i.shed_en,
      limit_cfg_i.ilim_limit,
      limit_cfg_i.ilim_en
  };

endmodule
