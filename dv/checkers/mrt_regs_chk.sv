// Register file checker

module mrt_regs_chk
  import mrt_pkg::*;
  import mrt_regs_layout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input logic                apb_psel_i,
    input logic                apb_penable_i,
    input logic                apb_pwrite_i,
    input logic [ApbDataW-1:0] apb_prdata_o,
    input logic                apb_pready_o,
    input logic                apb_pslverr_o,

    // Commit
    input logic commit_write_i,
    input shadow_group_t commit_pending_i,
    input shadow_group_t commit_apply_i,

    // Unit status, of which the checker reads only a few fields
    /* verilator lint_off UNUSEDSIGNAL */
    input fault_ctrl_t   fault_ctrl_i,
    input fault_status_t fault_status_i,
    input seq_out_t      seq_out_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Interrupt and commands
    input reg_irq_t irq_status_i,
    input reg_irq_t irq_enable_i,
    input logic     irq_o,
    input cmd_t     cmd_o
);

  logic chk_active_q;
  logic apb_access;
  shadow_group_t chk_applied_q;
  logic chk_cal_done_q;
  logic chk_cal_event_q;
  logic chk_none_in;
  logic unused_levels;

  assign apb_access = apb_psel_i & apb_penable_i;

  // Track reset as data so that the properties sample no reset pin
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_active_q <= 1'b0;
    end else begin
      chk_active_q <= 1'b1;
    end
  end

  // Groups applied since the last commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_applied_q <= '0;
    end else if (commit_write_i) begin
      chk_applied_q <= '0;
    end else begin
      chk_applied_q <= chk_applied_q | commit_apply_i;
    end
  end

  // Follow the end of the startup calibration and its event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_cal_done_q  <= 1'b0;
      chk_cal_event_q <= 1'b0;
    end else begin
      chk_cal_done_q  <= fault_status_i.cal_done;
      chk_cal_event_q <= fault_status_i.cal_done && !chk_cal_done_q;
    end
  end

  // Find a cycle with no phase in IN
  always_comb begin
    chk_none_in = 1'b1;
    for (int p = 0; p < NumPhases; p++) begin
      if (seq_out_i.takeout[p] == TAKEOUT_IN) begin
        chk_none_in = 1'b0;
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  // Outputs in reset
  a_reset_quiet :
  assert property (!chk_active_q |->
                   !apb_pready_o && !apb_pslverr_o && apb_prdata_o == '0 && !irq_o)
  else $error("APB response or interrupt active in reset");

  default disable iff (!rst_ni || !chk_active_q);

  // APB response
  a_ready_in_access :
  assert property (apb_pready_o |-> apb_access)
  else $error("PREADY outside an access cycle");

  a_ready_after_wait :
  assert property (apb_pready_o |-> $past(apb_access && !apb_pready_o))
  else $error("PREADY without a wait state");

  a_one_wait_state :
  assert property (apb_access && !apb_pready_o |=> apb_pready_o)
  else $error("more than one wait state");

  a_ready_one_cycle :
  assert property (apb_pready_o |=> !apb_pready_o)
  else $error("PREADY high for two cycles");

  a_slverr_with_ready :
  assert property (apb_pslverr_o |-> apb_pready_o)
  else $error("PSLVERR without PREADY");

  a_rdata_idle :
  assert property (!apb_pready_o || apb_pwrite_i || apb_pslverr_o |-> apb_prdata_o == '0)
  else $error("PRDATA driven outside a read response");

  // Commit
  a_apply_pending :
  assert property ((commit_apply_i & ~commit_pending_i) == '0)
  else $error("group applied while not pending");

  a_commit_marks_all :
  assert property (commit_write_i |=> commit_pending_i == '1)
  else $error("commit did not mark every group");

  a_pending_clears_by_apply :
  assert property ((($past(commit_pending_i) & ~commit_pending_i) & ~$past(commit_apply_i)) == '0)
  else $error("group left pending without an apply");

  a_pending_clears_after_all :
  assert property ($fell(|commit_pending_i) |-> $past(chk_applied_q | commit_apply_i) == '1)
  else $error("commit finished before every group applied");

  a_limits_next_cycle :
  assert property (commit_pending_i.limits && !commit_write_i |=> !commit_pending_i.limits)
  else $error("limits group not applied in the next cycle");

  // With no phase in IN for two cycles the first of them is a safe point
  a_timing_commit_no_start :
  assert property (commit_pending_i.timing && !commit_write_i && chk_none_in ##1 chk_none_in
                   |-> !commit_pending_i.timing)
  else $error("timing group still pending although no phase could take a start");

  a_commit_done_event :
  assert property ($fell(|commit_pending_i) |-> irq_status_i.commit_done)
  else $error("COMMIT_DONE not set when the last group applied");

  // End of the startup calibration
  a_cal_done_falls_at_off :
  assert property ($fell(fault_status_i.cal_done) |-> fault_ctrl_i.rail_state == RAIL_OFF)
  else $error("CAL_DONE fell outside the entry to OFF");

  a_cal_done_rises_at_exit :
  assert property ($rose(fault_status_i.cal_done) |->
                   fault_ctrl_i.rail_state == RAIL_CALIBRATE ##1
                   fault_ctrl_i.rail_state == RAIL_SOFTSTART)
  else $error("CAL_DONE rose outside the edge before the SOFTSTART entry");

  a_cal_done_before_softstart :
  assert property (fault_ctrl_i.rail_state == RAIL_CALIBRATE && !fault_status_i.cal_done |=>
                   fault_ctrl_i.rail_state != RAIL_SOFTSTART)
  else $error("rail left CALIBRATE without CAL_DONE");

  a_cal_done_event_once :
  assert property ($rose(irq_status_i.cal_done) |-> chk_cal_event_q)
  else $error("IRQ_STATUS.CAL_DONE set without a rise of CAL_DONE");

  a_cal_done_event :
  assert property (chk_cal_event_q |-> irq_status_i.cal_done)
  else $error("rise of CAL_DONE gave no IRQ_STATUS.CAL_DONE");

  // Interrupt line follows the enabled status bits
  a_irq_line :
  assert property (irq_o == |(irq_status_i & irq_enable_i))
  else $error("irq_o differs from the enabled IRQ_STATUS bits");

  // Command strobes last one cycle
  a_strobes_single :
  assert property (cmd_o.fault_clear || cmd_o.log_pop || cmd_o.peak_clear || cmd_o.cal_start
                   |=> !(cmd_o.fault_clear || cmd_o.log_pop || cmd_o.peak_clear || cmd_o.cal_start))
  else $error("command strobe longer than one cycle");

  assign unused_levels = ^{cmd_o.rail_en, cmd_o.cal_mask};

endmodule
