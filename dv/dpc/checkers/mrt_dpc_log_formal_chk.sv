// Event log proof properties

module mrt_dpc_log_formal_chk
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumSources = 29
) (
    input logic clk_i,
    input logic rst_ni,

    input dpc_log_req_t [NumSources-1:0] all_log_req_i,
    input logic                          regs_log_pop_i,

    input dpc_log_entry_t                 log_regs_head_o,
    input logic           [LogLevelW-1:0] log_regs_count_o,
    input logic           [    DropW-1:0] log_regs_drops_o,
    input logic                           log_regs_pushed_o,
    input logic                           log_regs_dropped_o
);

  localparam int unsigned CountW = 6;

  default clocking cb @(posedge clk_i);
  endclocking

  // Reset is asynchronous in the design and only disables the checks here
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  function automatic dpc_cause_e source_cause(int unsigned source);
    if (source == NumSources - 1) begin
      return CAUSE_PKG_POWER;
    end
    case (source % SrcPerDomain)
      0: return CAUSE_DROOP;
      1: return CAUSE_SENSE_LOST;
      2: return CAUSE_SENSE_STUCK;
      3: return CAUSE_TELEM_LOST;
      4: return CAUSE_TELEM_RETURNED;
      5: return CAUSE_DOM_CURRENT;
      default: return CAUSE_CAP_FLOOR;
    endcase
  endfunction

  function automatic logic is_droop(int unsigned source);
    return (source != NumSources - 1) && (source % SrcPerDomain == 0);
  endfunction

  // Count requests, room and drops of the cycle
  logic [NumSources-1:0][CountW-1:0] rank;
  logic [    CountW-1:0]             requests;
  logic [    CountW-1:0]             model_count_q;
  logic                              model_pop;
  logic [    CountW-1:0]             room;
  logic [    CountW-1:0]             written;
  logic [    CountW-1:0]             lost;
  logic [       DropW:0]             drops_sum;
  logic [     DropW-1:0]             model_drops_q;

  always_comb begin
    requests = '0;
    for (int source = 0; source < NumSources; source++) begin
      rank[source] = requests;
      requests = requests + CountW'(all_log_req_i[source].valid);
    end
  end

  assign model_pop = regs_log_pop_i && (model_count_q != '0);
  assign room = CountW'(LogDepth) - model_count_q + CountW'(model_pop);
  assign written = (requests < room) ? requests : room;
  assign lost = requests - written;
  assign drops_sum = {1'b0, model_drops_q} + (DropW + 1)'(lost);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
      model_drops_q <= '0;
    end else begin
      model_count_q <= model_count_q - CountW'(model_pop) + written;
      model_drops_q <= drops_sum[DropW] ? '1 : drops_sum[DropW-1:0];
    end
  end

  // Follow one written request to the head
  // The proof lets the followed request be any written one. Here it is the
  // last request written in a cycle in which the watch is free, the one with
  // the most entries ahead of it.
  logic                        watch_armed_q;
  logic           [CountW-1:0] watch_place_q;
  dpc_log_entry_t              watch_entry_q;
  logic                        watch_leaves;
  logic                        watch_takes;
  logic           [CountW-1:0] watch_place;
  dpc_log_entry_t              watch_entry;

  always_comb begin
    watch_takes = 1'b0;
    watch_place = '0;
    watch_entry = '0;
    for (int source = 0; source < NumSources; source++) begin
      if (all_log_req_i[source].valid && (rank[source] < room)) begin
        watch_takes = 1'b1;
        watch_place = model_count_q - CountW'(model_pop) + rank[source];
        watch_entry = all_log_req_i[source].entry;
      end
    end
  end

  assign watch_leaves = watch_armed_q && (watch_place_q == '0) && model_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_armed_q <= 1'b0;
      watch_place_q <= '0;
      watch_entry_q <= '0;
    end else if ((!watch_armed_q || watch_leaves) && watch_takes) begin
      watch_armed_q <= 1'b1;
      watch_place_q <= watch_place;
      watch_entry_q <= watch_entry;
    end else if (watch_leaves) begin
      watch_armed_q <= 1'b0;
      watch_place_q <= '0;
    end else if (watch_armed_q && model_pop) begin
      watch_place_q <= watch_place_q - 1'b1;
    end
  end

  // Check the count, the drops and the order of the entries
  log_count :
  assert property (CountW'(log_regs_count_o) == model_count_q)
  else $error("log count %0d, model expects %0d", log_regs_count_o, model_count_q);

  log_drops :
  assert property (log_regs_drops_o == model_drops_q)
  else $error("drop count %0d, model expects %0d", log_regs_drops_o, model_drops_q);

  log_pushed :
  assert property (1'b1 |=> log_regs_pushed_o == $past(written != '0))
  else $error("pushed strobe differs from the writes of the cycle before");

  log_dropped :
  assert property (1'b1 |=> log_regs_dropped_o == $past(lost != '0))
  else $error("dropped strobe differs from the drops of the cycle before");

  log_empty_head :
  assert property (log_regs_count_o == '0 |-> log_regs_head_o == '0)
  else $error("head not 0 in an empty log");

  log_entry_in_order :
  assert property (watch_armed_q |-> watch_place_q < CountW'(log_regs_count_o))
  else $error("followed entry %0d lies past the count %0d", watch_place_q, log_regs_count_o);

  log_entry_at_head :
  assert property (watch_armed_q && (watch_place_q == '0) |-> log_regs_head_o == watch_entry_q)
  else $error("head %h, followed entry %h", log_regs_head_o, watch_entry_q);

  // Count what the run reached
  reach_deep_entry :
  cover property (watch_armed_q && (watch_place_q >= CountW'(3)));

  reach_full_drop :
  cover property ((model_count_q == CountW'(LogDepth)) && (lost != '0));

  // Check the input rules the proof assumes
  logic [TimeW-1:0] plain_stamp;

  always_comb begin
    plain_stamp = '0;
    for (int source = NumSources - 1; source >= 0; source--) begin
      if (all_log_req_i[source].valid && !is_droop(source)) begin
        plain_stamp = all_log_req_i[source].entry.time_stamp;
      end
    end
  end

  for (genvar source = 0; source < NumSources; source++) begin : g_source
    env_source_fields :
    assert property (all_log_req_i[source].valid |->
                     (all_log_req_i[source].entry.cause == source_cause(
        source
    )) && (all_log_req_i[source].entry.domain ==
           ((source == NumSources - 1) ? '0 : DomainIdxW'(source / SrcPerDomain))))
    else $error("request of source %0d breaks the cause or domain rule", source);

    if (!is_droop(source)) begin : g_plain
      env_plain_fields :
      assert property (all_log_req_i[source].valid |->
                       (all_log_req_i[source].entry.duration == '0) &&
                       (all_log_req_i[source].entry.level == '0) &&
                       (all_log_req_i[source].entry.deficit == '0))
      else $error("request of source %0d has droop fields", source);

      env_plain_stamp :
      assert property (all_log_req_i[source].valid |->
                       all_log_req_i[source].entry.time_stamp == plain_stamp)
      else $error("source %0d stamps its cycle differently from the others", source);
    end
  end

endmodule
