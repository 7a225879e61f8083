// Take-out state reference model

module mrt_seq_takeout_model
  import mrt_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         running_i,
    input  logic     [NumPhases-1:0]     wanted_i,
    input  logic     [NumPhases-1:0]     busy_i,
    input  logic     [NumPhases-1:0]     start_i,
    input  logic     [NumPhases-1:0]     done_i,
    input  logic     [NumPhases-1:0]     fine_i,
    input  logic     [NumPhases-1:0]     ready_i,
    input  logic     [NumPhases-1:0]     calibrating_i,
    output takeout_e [NumPhases-1:0]     state_o,
    output logic     [NumPhases-1:0]     returning_o,
    output logic     [NumPhases-1:0]     leave_o,
    output logic     [NumPhases-1:0]     add_o,
    output logic     [NumPhases-1:0]     stage_o
);

  takeout_e [NumPhases-1:0] state_q;
  takeout_e [NumPhases-1:0] state_d;
  logic     [NumPhases-1:0] returning_q;
  logic     [NumPhases-1:0] returning_d;
  logic     [NumPhases-1:0] cal_seen_q;
  logic     [NumPhases-1:0] cal_seen_d;
  logic     [NumPhases-1:0] leave_q;
  logic     [NumPhases-1:0] leave_d;
  logic     [NumPhases-1:0] add_q;
  logic     [NumPhases-1:0] add_d;
  logic     [NumPhases-1:0] stage_q;
  logic     [NumPhases-1:0] stage_d;
  logic     [NumPhases-1:0] out_now;
  logic     [NumPhases-1:0] can_return;

  // Take the first row whose condition holds
  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      state_d[p]    = state_q[p];
      leave_d[p]    = 1'b0;
      out_now[p]    = (state_q[p] == TAKEOUT_OUT) || (state_q[p] == TAKEOUT_RECAL);
      can_return[p] = wanted_i[p] && (!fine_i[p] || ready_i[p]);

      if ((state_q[p] == TAKEOUT_IN) && !wanted_i[p] && !running_i) begin
        state_d[p] = TAKEOUT_OUT;
      end else if ((state_q[p] == TAKEOUT_IN) && !wanted_i[p] && (busy_i[p] || start_i[p])) begin
        state_d[p] = TAKEOUT_DRAIN;
      end else if ((state_q[p] == TAKEOUT_IN) && !wanted_i[p]) begin
        state_d[p] = TAKEOUT_RECAL;
        leave_d[p] = 1'b1;
      end else if ((state_q[p] == TAKEOUT_DRAIN) && wanted_i[p]) begin
        state_d[p] = TAKEOUT_IN;
      end else if ((state_q[p] == TAKEOUT_DRAIN) && !running_i) begin
        state_d[p] = TAKEOUT_OUT;
      end else if ((state_q[p] == TAKEOUT_DRAIN) && done_i[p]) begin
        state_d[p] = TAKEOUT_RECAL;
        leave_d[p] = 1'b1;
      end else if (out_now[p] && can_return[p]) begin
        state_d[p] = TAKEOUT_IN;
      end else if ((state_q[p] == TAKEOUT_RECAL) && cal_seen_q[p] && !calibrating_i[p]) begin
        state_d[p] = TAKEOUT_OUT;
      end

      // A return strobes add once, at its first wanted cycle
      add_d[p]       = out_now[p] && wanted_i[p] && !returning_q[p];
      returning_d[p] = out_now[p] && wanted_i[p] && (state_d[p] != TAKEOUT_IN);

      // Remember calibrating within one stay in RECAL
      cal_seen_d[p]  = (state_q[p] == TAKEOUT_RECAL) && (state_d[p] == TAKEOUT_RECAL) &&
                       (cal_seen_q[p] || calibrating_i[p]);

      stage_d[p]     = running_i &&
                       ((state_d[p] == TAKEOUT_IN) || (state_d[p] == TAKEOUT_DRAIN));
    end
  end

  // Step the model
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPhases; p++) begin
        state_q[p] <= TAKEOUT_IN;
      end
      returning_q <= '0;
      cal_seen_q  <= '0;
      leave_q     <= '0;
      add_q       <= '0;
      stage_q     <= '0;
    end else begin
      state_q     <= state_d;
      returning_q <= returning_d;
      cal_seen_q  <= cal_seen_d;
      leave_q     <= leave_d;
      add_q       <= add_d;
      stage_q     <= stage_d;
    end
  end

  assign state_o     = state_q;
  assign returning_o = returning_q;
  assign leave_o     = leave_q;
  assign add_o       = add_q;
  assign stage_o     = stage_q;

endmodule
