// Fault manager cover points

module mrt_fault_cover
  import mrt_pkg::*;
#(
    parameter int unsigned NumSlots = 23
) (
    // A cover module reads only the fields its points need
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input limit_cfg_t                                  limit_cfg_i,
    input fault_ctrl_t                                 fault_ctrl_i,
    input fault_cal_t                                  fault_cal_i,
    input fault_status_t                               fault_status_i,
    input logic          [ NumLines-1:0]               line_raise_i,
    input action_e       [ NumLines-1:0]               line_action_i,
    input logic          [ NumLines-1:0][ RepeatW-1:0] line_repeats_i,
    input logic          [NumPhases-1:0]               phase_raise_i,
    input action_e       [NumPhases-1:0]               phase_action_i,
    input logic          [ NumSlots-1:0]               raise_i,
    input source_e       [ NumSlots-1:0]               source_i,
    input logic          [ NumSlots-1:0][LineIdxW-1:0] index_i,
    input cause_e        [ NumSlots-1:0]               cause_i,
    input logic                                        shutdown_cleared_i,
    input logic                                        wait_done_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned NumCauses = 1 << CauseW;

  typedef logic [NumCauses-1:0] cause_mask_t;

  // Sort the raised causes by source
  // Each mask has a bit for every cause code, and only the codes that its
  // source can raise are covered.
  /* verilator lint_off UNUSEDSIGNAL */
  cause_mask_t phase_line_cause;
  cause_mask_t replica_cause;
  cause_mask_t phase_cause;
  cause_mask_t rail_cause;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    phase_line_cause = '0;
    replica_cause    = '0;
    phase_cause      = '0;
    rail_cause       = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (raise_i[s]) begin
        case (source_i[s])
          SRC_LINE: begin
            if (index_i[s] == LineIdxW'(ReplicaLine)) begin
              replica_cause[cause_i[s]] = 1'b1;
            end else begin
              phase_line_cause[cause_i[s]] = 1'b1;
            end
          end
          SRC_PHASE: phase_cause[cause_i[s]] = 1'b1;
          SRC_RAIL: rail_cause[cause_i[s]] = 1'b1;
          default: ;
        endcase
      end
    end
  end

  // Sort the answers to failed attempts
  logic [MaxRetries:1] phase_line_retry;
  logic [MaxRetries:1] replica_retry;
  logic                phase_line_give_up;
  logic                replica_give_up;
  logic                bad_pulse_fallback;

  always_comb begin
    phase_line_retry   = '0;
    replica_retry      = '0;
    phase_line_give_up = 1'b0;
    replica_give_up    = 1'b0;
    for (int l = 0; l < NumLines; l++) begin
      for (int n = 1; n <= MaxRetries; n++) begin
        if (line_raise_i[l] && (line_action_i[l] == ACT_RETRY) &&
            (line_repeats_i[l] == RepeatW'(n))) begin
          if (l == ReplicaLine) begin
            replica_retry[n] = 1'b1;
          end else begin
            phase_line_retry[n] = 1'b1;
          end
        end
      end
      if (line_raise_i[l] && (line_action_i[l] != ACT_RETRY) && (line_action_i[l] != ACT_LOGGED)) begin
        if (l == ReplicaLine) begin
          replica_give_up = 1'b1;
        end else begin
          phase_line_give_up = 1'b1;
        end
      end
    end
    bad_pulse_fallback = 1'b0;
    for (int p = 0; p < NumPhases; p++) begin
      if (phase_raise_i[p] && (phase_action_i[p] == ACT_COARSE_ONLY) &&
          fault_ctrl_i.fine_mode[p]) begin
        bad_pulse_fallback = 1'b1;
      end
    end
  end

  logic rail_starting;
  logic rail_on;
  logic track_freeze_q;

  assign rail_starting = fault_ctrl_i.rail_state == RAIL_CALIBRATE;
  assign rail_on = (fault_ctrl_i.rail_state == RAIL_SOFTSTART) ||
                   (fault_ctrl_i.rail_state == RAIL_REGULATE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_freeze_q <= 1'b0;
    end else begin
      track_freeze_q <= fault_cal_i.track_freeze;
    end
  end

  // Coarse-only entry
  coarse_only_bad_pulses : cover property (@(posedge clk_i) disable iff (!rst_ni) bad_pulse_fallback);
  coarse_only_give_up : cover property (@(posedge clk_i) disable iff (!rst_ni) phase_line_give_up && rail_on);
  coarse_only_startup : cover property (@(posedge clk_i) disable iff (!rst_ni) phase_line_give_up && rail_starting);

  // Line causes on a phase line
  phase_line_ring_stopped : cover property (@(posedge clk_i) disable iff (!rst_ni) phase_line_cause[CAUSE_RING_STOPPED]);
  phase_line_ring_runaway : cover property (@(posedge clk_i) disable iff (!rst_ni) phase_line_cause[CAUSE_RING_RUNAWAY]);
  phase_line_meas_glitch : cover property (@(posedge clk_i) disable iff (!rst_ni) phase_line_cause[CAUSE_MEAS_GLITCH]);
  phase_line_sar_rail : cover property (@(posedge clk_i) disable iff (!rst_ni) phase_line_cause[CAUSE_SAR_RAIL]);
  phase_line_bracket_fail : cover property (@(posedge clk_i) disable iff (!rst_ni) phase_line_cause[CAUSE_BRACKET_FAIL]);
  phase_line_trim_limit : cover property (@(posedge clk_i) disable iff (!rst_ni) phase_line_cause[CAUSE_TRIM_LIMIT]);

  // Line causes on the replica
  replica_ring_stopped : cover property (@(posedge clk_i) disable iff (!rst_ni) replica_cause[CAUSE_RING_STOPPED]);
  replica_ring_runaway : cover property (@(posedge clk_i) disable iff (!rst_ni) replica_cause[CAUSE_RING_RUNAWAY]);
  replica_meas_glitch : cover property (@(posedge clk_i) disable iff (!rst_ni) replica_cause[CAUSE_MEAS_GLITCH]);
  replica_sar_rail : cover property (@(posedge clk_i) disable iff (!rst_ni) replica_cause[CAUSE_SAR_RAIL]);
  replica_bracket_fail : cover property (@(posedge clk_i) disable iff (!rst_ni) replica_cause[CAUSE_BRACKET_FAIL]);
  replica_drift : cover property (@(posedge clk_i) disable iff (!rst_ni) replica_cause[CAUSE_REPLICA_DRIFT]);

  // Phase causes
  phase_eop_missing : cover property (@(posedge clk_i) disable iff (!rst_ni) phase_cause[CAUSE_EOP_MISSING]);
  phase_eop_early : cover property (@(posedge clk_i) disable iff (!rst_ni) phase_cause[CAUSE_EOP_EARLY]);

  // Rail causes
  rail_overvoltage : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OVERVOLTAGE]);
  rail_undervoltage : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_UNDERVOLTAGE]);
  rail_oc_phase : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OC_PHASE]);
  rail_oc_total : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OC_TOTAL]);
  rail_overtemp : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OVERTEMP]);
  rail_hiccup_limit : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_HICCUP_LIMIT]);

  // Retries and give-ups
  phase_line_retry_1 : cover property (@(posedge clk_i) disable iff (!rst_ni) phase_line_retry[1]);
  phase_line_retry_2 : cover property (@(posedge clk_i) disable iff (!rst_ni) phase_line_retry[2]);
  phase_line_retry_3 : cover property (@(posedge clk_i) disable iff (!rst_ni) phase_line_retry[3]);
  phase_line_gives_up : cover property (@(posedge clk_i) disable iff (!rst_ni) phase_line_give_up);
  replica_retry_1 : cover property (@(posedge clk_i) disable iff (!rst_ni) replica_retry[1]);
  replica_retry_2 : cover property (@(posedge clk_i) disable iff (!rst_ni) replica_retry[2]);
  replica_retry_3 : cover property (@(posedge clk_i) disable iff (!rst_ni) replica_retry[3]);
  replica_gives_up : cover property (@(posedge clk_i) disable iff (!rst_ni) replica_give_up);
  track_freeze : cover property (@(posedge clk_i) disable iff (!rst_ni) fault_cal_i.track_freeze && !track_freeze_q);

  // Protections by configured response
  ov_latch : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OVERVOLTAGE] && (limit_cfg_i.ov_response == RESP_LATCH));
  ov_shutdown : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OVERVOLTAGE] && (limit_cfg_i.ov_response == RESP_SHUTDOWN));
  ov_hiccup : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OVERVOLTAGE] && (limit_cfg_i.ov_response == RESP_HICCUP));
  ov_log_only : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OVERVOLTAGE] && (limit_cfg_i.ov_response == RESP_LOG_ONLY));
  uv_latch : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_UNDERVOLTAGE] && (limit_cfg_i.uv_response == RESP_LATCH));
  uv_shutdown : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_UNDERVOLTAGE] && (limit_cfg_i.uv_response == RESP_SHUTDOWN));
  uv_hiccup : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_UNDERVOLTAGE] && (limit_cfg_i.uv_response == RESP_HICCUP));
  uv_log_only : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_UNDERVOLTAGE] && (limit_cfg_i.uv_response == RESP_LOG_ONLY));
  oc_phase_latch : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OC_PHASE] && (limit_cfg_i.oc_phase_response == RESP_LATCH));
  oc_phase_shutdown : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OC_PHASE] && (limit_cfg_i.oc_phase_response == RESP_SHUTDOWN));
  oc_phase_hiccup : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OC_PHASE] && (limit_cfg_i.oc_phase_response == RESP_HICCUP));
  oc_phase_log_only : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OC_PHASE] && (limit_cfg_i.oc_phase_response == RESP_LOG_ONLY));
  oc_total_latch : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OC_TOTAL] && (limit_cfg_i.oc_total_response == RESP_LATCH));
  oc_total_shutdown : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OC_TOTAL] && (limit_cfg_i.oc_total_response == RESP_SHUTDOWN));
  oc_total_hiccup : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OC_TOTAL] && (limit_cfg_i.oc_total_response == RESP_HICCUP));
  oc_total_log_only : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OC_TOTAL] && (limit_cfg_i.oc_total_response == RESP_LOG_ONLY));
  overtemp_latch : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OVERTEMP] && (limit_cfg_i.ot_response == RESP_LATCH));
  overtemp_shutdown : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OVERTEMP] && (limit_cfg_i.ot_response == RESP_SHUTDOWN));
  overtemp_hiccup : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OVERTEMP] && (limit_cfg_i.ot_response == RESP_HICCUP));
  overtemp_log_only : cover property (@(posedge clk_i) disable iff (!rst_ni) rail_cause[CAUSE_OVERTEMP] && (limit_cfg_i.ot_response == RESP_LOG_ONLY));

  // Restart bound and minimum off time
  logic shutdown_raised;
  logic off_time_holds;

  assign shutdown_raised = (rail_cause[CAUSE_OVERVOLTAGE] && (limit_cfg_i.ov_response == RESP_SHUTDOWN)) ||
                           (rail_cause[CAUSE_UNDERVOLTAGE] && (limit_cfg_i.uv_response == RESP_SHUTDOWN)) ||
                           (rail_cause[CAUSE_OC_PHASE] && (limit_cfg_i.oc_phase_response == RESP_SHUTDOWN)) ||
                           (rail_cause[CAUSE_OC_TOTAL] && (limit_cfg_i.oc_total_response == RESP_SHUTDOWN)) ||
                           (rail_cause[CAUSE_OVERTEMP] && (limit_cfg_i.ot_response == RESP_SHUTDOWN));
  assign off_time_holds = (fault_ctrl_i.rail_state == RAIL_FAULT_OFF) && shutdown_cleared_i && !wait_done_i;

  shutdown_restart_limit : cover property (@(posedge clk_i) disable iff (!rst_ni) shutdown_raised && rail_cause[CAUSE_HICCUP_LIMIT]);
  fault_off_held : cover property (@(posedge clk_i) disable iff (!rst_ni) off_time_holds);

  // Cause log
  log_full : cover property (@(posedge clk_i) disable iff (!rst_ni) fault_status_i.level == LogLevelW'(LogDepth));
  log_drop : cover property (@(posedge clk_i) disable iff (!rst_ni) fault_status_i.drop);

endmodule
