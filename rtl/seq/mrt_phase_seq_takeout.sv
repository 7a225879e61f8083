// Phase take-out states

module mrt_phase_seq_takeout
  import mrt_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     running_i,
    input  logic     [NumPhases-1:0] wanted_i,
    input  logic     [NumPhases-1:0] busy_i,
    input  logic     [NumPhases-1:0] start_i,
    input  logic     [NumPhases-1:0] done_i,
    input  logic     [NumPhases-1:0] fine_i,
    input  logic     [NumPhases-1:0] ready_i,
    input  logic     [NumPhases-1:0] calibrating_i,
    output takeout_e [NumPhases-1:0] takeout_o,
    output logic     [NumPhases-1:0] in_next_o,
    output logic     [NumPhases-1:0] active_next_o,
    output logic     [NumPhases-1:0] settled_o,
    output logic     [NumPhases-1:0] shed_o,
    output logic     [NumPhases-1:0] add_o,
    output logic     [NumPhases-1:0] recal_o
);

  typedef logic [NumPhases-1:0] phase_mask_t;

  takeout_e    [NumPhases-1:0] takeout_q;
  takeout_e    [NumPhases-1:0] takeout_d;
  phase_mask_t                 returning_q;
  phase_mask_t                 returning_d;
  phase_mask_t                 seen_q;
  phase_mask_t                 seen_d;
  phase_mask_t                 leave_d;
  phase_mask_t                 add_d;
  phase_mask_t                 shed_q;
  phase_mask_t                 add_q;

  // Step each phase through its take-out states
  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      takeout_d[p]   = takeout_q[p];
      returning_d[p] = 1'b0;
      seen_d[p]      = 1'b0;
      leave_d[p]     = 1'b0;
      add_d[p]       = 1'b0;
      unique case (takeout_q[p])
        TAKEOUT_IN: begin
          if (!wanted_i[p]) begin
            if (!running_i) begin
              takeout_d[p] = TAKEOUT_OUT;
            end else if (busy_i[p] || start_i[p]) begin
              takeout_d[p] = TAKEOUT_DRAIN;
            end else begin
              takeout_d[p] = TAKEOUT_RECAL;
              leave_d[p]   = 1'b1;
            end
          end
        end
        TAKEOUT_DRAIN: begin
          if (wanted_i[p]) begin
            takeout_d[p] = TAKEOUT_IN;
          end else if (!running_i) begin
            takeout_d[p] = TAKEOUT_OUT;
          end else if (done_i[p]) begin
            takeout_d[p] = TAKEOUT_RECAL;
            leave_d[p]   = 1'b1;
          end
        end
        TAKEOUT_RECAL, TAKEOUT_OUT: begin
          // Leave recalibration once the engine has run and ended an attempt
          if ((takeout_q[p] == TAKEOUT_RECAL) && seen_q[p] && !calibrating_i[p]) begin
            takeout_d[p] = TAKEOUT_OUT;
          end else if (takeout_q[p] == TAKEOUT_RECAL) begin
            seen_d[p] = seen_q[p] || calibrating_i[p];
          end

          // Return a wanted phase, a fine-mode one only with its line ready
          if (wanted_i[p]) begin
            add_d[p] = !returning_q[p];
            if (!fine_i[p] || ready_i[p]) begin
              takeout_d[p] = TAKEOUT_IN;
              seen_d[p]    = 1'b0;
            end else begin
              returning_d[p] = 1'b1;
            end
          end
        end
      endcase
    end
  end

  // Register the states and strobes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NumPhases; p++) begin
        takeout_q[p] <= TAKEOUT_IN;
      end
      returning_q <= '0;
      seen_q      <= '0;
      shed_q      <= '0;
      add_q       <= '0;
    end else begin
      takeout_q   <= takeout_d;
      returning_q <= returning_d;
      seen_q      <= seen_d;
      shed_q      <= leave_d;
      add_q       <= add_d;
    end
  end

  // Report next states for the registered masks of the sequencer
  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      in_next_o[p] = takeout_d[p] == TAKEOUT_IN;
      active_next_o[p] = (takeout_d[p] == TAKEOUT_IN) || (takeout_d[p] == TAKEOUT_DRAIN);
      settled_o[p]     = wanted_i[p] ? (takeout_q[p] == TAKEOUT_IN) :
                         ((takeout_q[p] == TAKEOUT_OUT) || (takeout_q[p] == TAKEOUT_RECAL));
    end
  end

  assign takeout_o = takeout_q;
  assign shed_o    = shed_q;
  assign recal_o   = shed_q;
  assign add_o     = add_q;

endmodule
