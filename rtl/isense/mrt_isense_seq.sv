// Current sense set sequencer

module mrt_isense_seq
  import mrt_pkg::*;
  import mrt_isense_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Sample sets and the active phases
    input logic                            isns_valid_i,
    input logic [NumPhases-1:0][IsnsW-1:0] isns_sample_i,
    input logic [NumPhases-1:0]            seq_active_i,

    // Progress of the set
    input logic filter_seq_total_valid_i,
    input logic share_seq_average_valid_i,
    input logic share_seq_last_i,

    // Multiplier requests
    output mul_request_t                 seq_request_o,
    output logic         [PhaseIdxW-1:0] seq_phase_o,

    // Captured set
    output logic [   NumPhases-1:0][IsnsW-1:0] seq_sample_o,
    output logic [   NumPhases-1:0]            seq_active_o,
    output logic [ActiveCountW-1:0]            seq_count_o,
    output logic                               seq_idle_o
);

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_CORRECT,
    SEQ_WAIT_TOTAL,
    SEQ_WAIT_AVERAGE,
    SEQ_SHARE,
    SEQ_DRAIN
  } seq_state_e;

  localparam logic [PhaseIdxW-1:0] LastPhase = PhaseIdxW'(NumPhases - 1);

  seq_state_e                                 seq_state_d;
  seq_state_e                                 seq_state_q;
  logic                                       seq_accept;
  logic                                       seq_slot_update;
  logic         [   PhaseIdxW-1:0]            seq_slot_d;
  logic         [   PhaseIdxW-1:0]            seq_slot_q;
  mul_request_t                               seq_request;
  logic         [   NumPhases-1:0][IsnsW-1:0] seq_sample_q;
  logic         [   NumPhases-1:0]            seq_active_q;
  logic         [ActiveCountW-1:0]            seq_count_q;

  // Accept a set only when the previous one has left the pipeline, an earlier set is ignored
  assign seq_accept = (seq_state_q == SEQ_IDLE) & isns_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_sample_q <= '0;
      seq_active_q <= '0;
      seq_count_q  <= '0;
    end else if (seq_accept) begin
      seq_sample_q <= isns_sample_i;
      seq_active_q <= seq_active_i;
      seq_count_q  <= count_active(seq_active_i);
    end
  end

  // Request the multiplier, the first share issues as soon as the average is in
  always_comb begin
    seq_request.correct = seq_state_q == SEQ_CORRECT;
    seq_request.average = (seq_state_q == SEQ_WAIT_TOTAL) & filter_seq_total_valid_i;
    seq_request.share   = (seq_state_q == SEQ_SHARE) |
                          ((seq_state_q == SEQ_WAIT_AVERAGE) & share_seq_average_valid_i);
  end

  // Step through the phases
  assign seq_slot_update = seq_accept | seq_request.correct | seq_request.share;
  assign seq_slot_d = seq_accept ? '0 : seq_slot_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_slot_q <= '0;
    end else if (seq_slot_update) begin
      seq_slot_q <= seq_slot_d;
    end
  end

  // Set state
  always_comb begin
    seq_state_d = seq_state_q;
    case (seq_state_q)
      SEQ_IDLE: begin
        if (isns_valid_i) begin
          seq_state_d = SEQ_CORRECT;
        end
      end
      SEQ_CORRECT: begin
        if (seq_slot_q == LastPhase) begin
          seq_state_d = SEQ_WAIT_TOTAL;
        end
      end
      SEQ_WAIT_TOTAL: begin
        if (filter_seq_total_valid_i) begin
          seq_state_d = SEQ_WAIT_AVERAGE;
        end
      end
      SEQ_WAIT_AVERAGE: begin
        if (share_seq_average_valid_i) begin
          seq_state_d = SEQ_SHARE;
        end
      end
      SEQ_SHARE: begin
        if (seq_slot_q == LastPhase) begin
          seq_state_d = SEQ_DRAIN;
        end
      end
      SEQ_DRAIN: begin
        if (share_seq_last_i) begin
          seq_state_d = SEQ_IDLE;
        end
      end
      default: seq_state_d = SEQ_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_state_q <= SEQ_IDLE;
    end else begin
      seq_state_q <= seq_state_d;
    end
  end

  assign seq_request_o = seq_request;
  assign seq_phase_o = seq_slot_q;
  assign seq_sample_o = seq_sample_q;
  assign seq_active_o = seq_active_q;
  assign seq_count_o = seq_count_q;
  assign seq_idle_o = seq_state_q == SEQ_IDLE;

endmodule
