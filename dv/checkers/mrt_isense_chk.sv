// Current sense checker

module mrt_isense_chk
  import mrt_pkg::*;
  import mrt_isense_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Sequencer and multiplier
    input mul_request_t seq_request_i,
    input logic         mul_valid_i,
    input logic         seq_idle_i,
    input logic         isense_safe_o,

    // Configuration and outputs
    input logic     [     BalW-2:0] share_clamp_i,
    input balance_t                 balance_o,
    input logic     [NumPhases-1:0] oc_phase_now_i,
    input logic     [NumPhases-1:0] oc_phase_i,
    input logic                     total_valid_i,
    input logic                     ot_i,
    input logic                     ot_clear_i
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

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || !chk_active_q);

  // One multiplier use per cycle, and every request reaches it
  a_one_request :
  assert property ($onehot0(seq_request_i))
  else $error("two multiplier requests in one cycle");

  a_request_issued :
  assert property ((|seq_request_i) == mul_valid_i)
  else $error("multiplier request and issue differ");

  // Configuration changes only between sets
  a_safe_idle :
  assert property (isense_safe_o |-> seq_idle_i)
  else $error("safe point while a set is in flight");

  // Balance within the clamp of the cycle before
  for (genvar phase = 0; phase < NumPhases; phase++) begin : g_phase
    a_balance_clamp :
    assert property ($signed(
        balance_o.correction[phase]
    ) <= $signed(
        {1'b0, $past(share_clamp_i)}
    ) && $signed(
        balance_o.correction[phase]
    ) >= -$signed(
        {1'b0, $past(share_clamp_i)}
    ))
    else $error("balance of phase %0d outside the clamp", phase);

    a_oc_phase_now :
    assert property (oc_phase_i[phase] |-> oc_phase_now_i[phase])
    else $error("phase %0d over current after COUNT sets but not now", phase);
  end

  // Totals are single-cycle strobes, over-temperature and its release exclude each other
  a_total_strobe :
  assert property (total_valid_i |=> !total_valid_i)
  else $error("total_valid longer than one cycle");

  a_ot_release :
  assert property (!(ot_i && ot_clear_i))
  else $error("over-temperature and its release together");

endmodule
