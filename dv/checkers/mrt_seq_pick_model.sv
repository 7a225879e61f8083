// Sequencer pick reference model

module mrt_seq_pick_model
  import mrt_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           running_i,
    input  logic                           trigger_i,
    input  logic                           boost_i,
    input  takeout_e     [NumPhases-1:0]   takeout_i,
    input  logic         [NumPhases-1:0]   wanted_i,
    input  logic         [NumPhases-1:0]   over_limit_i,
    input  logic         [NumPhases-1:0]   busy_i,
    input  logic         [NumPhases-1:0]   done_i,
    input  logic         [  MinOffW-1:0]   min_off_i,
    output logic         [NumPhases-1:0]   pickable_o,
    output logic                           request_o,
    output logic         [NumPhases-1:0]   pick_o,
    output logic         [NumPhases-1:0]   start_o,
    output logic                           pending_o,
    output logic         [PhaseIdxW-1:0]   next_o
);

  localparam int unsigned AgeW = MinOffW;
  localparam int unsigned SumW = MinOffW + 2;
  localparam logic [SumW-1:0] OffFloor = SumW'(4);

  typedef logic [PhaseIdxW-1:0] phase_index_t;

  // Cycle before
  logic                                running_q;
  logic         [NumPhases-1:0]        over_limit_q;
  logic         [  MinOffW-1:0]        min_off_q;
  logic         [NumPhases-1:0]        start_q;
  logic                                pending_q;
  phase_index_t                        next_q;
  logic         [NumPhases-1:0]        boost_flag_q;

  // Edges since the edge that registered each phase's last pulse-done,
  // saturating once no MIN_OFF can matter
  logic         [NumPhases-1:0][AgeW-1:0] age_q;
  logic         [NumPhases-1:0][AgeW-1:0] age;
  logic         [NumPhases-1:0]        off_met;
  logic         [     SumW-1:0]        off_required;

  assign off_required = (SumW'(min_off_q) > OffFloor) ? SumW'(min_off_q) : OffFloor;

  // Judge each phase
  always_comb begin
    for (int p = 0; p < NumPhases; p++) begin
      age[p]        = done_i[p] ? '0 : age_q[p];
      off_met[p]    = SumW'(age[p]) + SumW'(2) >= off_required;
      pickable_o[p] = (takeout_i[p] == TAKEOUT_IN) && wanted_i[p] && running_q &&
                      !over_limit_q[p] && !busy_i[p] && !start_q[p] && off_met[p];
    end
  end

  assign request_o = pending_q || trigger_i;

  // Pick in rotation order from the phase after the last one started
  phase_index_t                 next_d;
  logic         [NumPhases-1:0] boost_pick;

  assign boost_pick = boost_i ? (pickable_o & boost_flag_q) : '0;

  always_comb begin
    pick_o = '0;
    next_d = next_q;
    if (boost_pick != '0) begin
      pick_o = boost_pick;
      for (int offset = 0; offset < NumPhases; offset++) begin
        if (boost_pick[phase_index_t'(next_q + phase_index_t'(offset))]) begin
          next_d = phase_index_t'(next_q + phase_index_t'(offset) + 1'b1);
        end
      end
    end else begin
      for (int offset = NumPhases - 1; offset >= 0; offset--) begin
        if (request_o && pickable_o[phase_index_t'(next_q + phase_index_t'(offset))]) begin
          pick_o = '0;
          pick_o[phase_index_t'(next_q + phase_index_t'(offset))] = 1'b1;
          next_d = phase_index_t'(next_q + phase_index_t'(offset) + 1'b1);
        end
      end
    end
  end

  // Step the model
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q    <= 1'b0;
      over_limit_q <= '0;
      min_off_q    <= '0;
      start_q      <= '0;
      pending_q    <= 1'b0;
      next_q       <= '0;
      age_q        <= '1;
      boost_flag_q <= '1;
    end else begin
      running_q    <= running_i;
      over_limit_q <= over_limit_i;
      min_off_q    <= min_off_i;
      start_q      <= pick_o;
      pending_q    <= running_i && request_o && (pickable_o == '0);
      next_q       <= next_d;
      boost_flag_q <= boost_i ? (boost_flag_q & ~pick_o) : '1;
      for (int p = 0; p < NumPhases; p++) begin
        if (age[p] != '1) begin
          age_q[p] <= age[p] + 1'b1;
        end
      end
    end
  end

  assign start_o   = start_q;
  assign pending_o = pending_q;
  assign next_o    = next_q;

endmodule
