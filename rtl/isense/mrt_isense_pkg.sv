// Current sense arithmetic

package mrt_isense_pkg;

  import mrt_pkg::*;

  // Correction, gain 2048 is unity
  localparam int unsigned CorrShift = GainW - 1;

  // Shared multiplier, signed A times unsigned B
  localparam int unsigned MulAW = 16;
  localparam int unsigned MulBW = 16;
  localparam int unsigned MulPW = MulAW + MulBW;

  // Per-phase filter with fraction bits for every FILTER shift
  localparam int unsigned FiltFracW = 15;
  localparam int unsigned FiltW = CurW + FiltFracW;
  localparam int unsigned FiltDeltaW = FiltW + 1;

  // Average through a table of 1/n
  localparam int unsigned RecipFracW = 15;
  localparam int unsigned AvgW = CurW + 1;
  localparam int unsigned ActiveCountW = PhaseIdxW + 1;

  // Sharing integrator, balance is the integrator >>> ShareFracW
  localparam int unsigned ShareGainW = 8;
  localparam int unsigned ShareErrW = AvgW + 1;
  localparam int unsigned ShareProdW = ShareErrW + ShareGainW;
  localparam int unsigned ShareFracW = 12;
  localparam int unsigned ShareIntW = BalW + ShareFracW;
  localparam int unsigned ShareSumW = ShareProdW + 1;

  // Consecutive-set counters saturate at the largest COUNT
  localparam int unsigned OcCountW = 4;

  // Operation carried with each product
  typedef enum logic [1:0] {
    MUL_CORRECT = 2'd0,
    MUL_AVERAGE = 2'd1,
    MUL_SHARE   = 2'd2
  } mul_op_e;

  typedef struct packed {
    logic                 valid;
    mul_op_e              op;
    logic [PhaseIdxW-1:0] phase;
  } mul_tag_t;

  // Stage tag after the multiplier
  typedef struct packed {
    logic                 valid;
    logic [PhaseIdxW-1:0] phase;
  } phase_tag_t;

  // Requests from the sequencer, at most one per cycle
  typedef struct packed {
    logic correct;
    logic average;
    logic share;
  } mul_request_t;

  // 1/n with RecipFracW fraction bits, rounded to nearest
  function automatic logic [MulBW-1:0] reciprocal(logic [ActiveCountW-1:0] count);
    case (count)
      4'd1: return 16'd32768;
      4'd2: return 16'd16384;
      4'd3: return 16'd10923;
      4'd4: return 16'd8192;
      4'd5: return 16'd6554;
      4'd6: return 16'd5461;
      4'd7: return 16'd4681;
      4'd8: return 16'd4096;
      default: return 16'd0;
    endcase
  endfunction

  // Number of active phases
  function automatic logic [ActiveCountW-1:0] count_active(logic [NumPhases-1:0] active);
    logic [ActiveCountW-1:0] count;
    count = '0;
    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      count = count + ActiveCountW'(active[phase]);
    end
    return count;
  endfunction

  // Consecutive-set counter step and its flag
  function automatic logic [OcCountW-1:0] count_step(logic [OcCountW-1:0] count, logic over);
    if (!over) begin
      return '0;
    end
    if (count == '1) begin
      return count;
    end
    return count + 1'b1;
  endfunction

  function automatic logic count_reached(logic [OcCountW-1:0] count, logic [3:0] limit);
    return count >= ((limit == '0) ? 4'd1 : limit);
  endfunction

endpackage
