// Event log proof harness

module mrt_dpc_log_props
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned Domains = 1
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input dpc_log_req_t [            Domains*SrcPerDomain:0] req_i,
    input logic                                              pop_i,
    input logic                                              watch_i,
    input logic         [$clog2(Domains*SrcPerDomain+1)-1:0] watch_source_i
);

  localparam int unsigned Sources = Domains * SrcPerDomain + 1;
  localparam int unsigned SourceW = $clog2(Sources);
  localparam int unsigned CountW = 6;
  localparam int unsigned PtrW = $clog2(LogDepth);

  logic                           init_q = 1'b1;

  dpc_log_entry_t                 head;
  logic           [LogLevelW-1:0] count;
  logic           [    DropW-1:0] drops;
  logic                           pushed;
  logic                           dropped;

  mrt_dpc_log #(
      .NumSources(Sources)
  ) u_log (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .all_log_req_i     (req_i),
      .regs_log_pop_i    (pop_i),
      .log_regs_head_o   (head),
      .log_regs_count_o  (count),
      .log_regs_drops_o  (drops),
      .log_regs_pushed_o (pushed),
      .log_regs_dropped_o(dropped)
  );

  // Start in reset
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Keep the rules of the log's inputs
  function automatic dpc_cause_e source_cause(int unsigned source);
    if (source == Sources - 1) begin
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
    return (source != Sources - 1) && (source % SrcPerDomain == 0);
  endfunction

  always_comb begin
    for (int source = 0; source < Sources; source++) begin
      if (req_i[source].valid) begin
        assume (req_i[source].entry.cause == source_cause(source));
        assume (req_i[source].entry.domain ==
                ((source == Sources - 1) ? '0 : DomainIdxW'(source / SrcPerDomain)));
        if (!is_droop(source)) begin
          assume (req_i[source].entry.duration == '0);
          assume (req_i[source].entry.level == '0);
          assume (req_i[source].entry.deficit == '0);
          for (int other = 0; other < Sources; other++) begin
            if (req_i[other].valid && !is_droop(other)) begin
              assume (req_i[other].entry.time_stamp == req_i[source].entry.time_stamp);
            end
          end
        end
      end
    end
    assume (32'(watch_source_i) < Sources);
  end

  // Count requests, room and drops of the cycle
  logic [Sources-1:0][CountW-1:0] rank;
  logic [ CountW-1:0]             requests;
  logic [ CountW-1:0]             model_count_q;
  logic                           model_pop;
  logic [ CountW-1:0]             room;
  logic [ CountW-1:0]             written;
  logic [ CountW-1:0]             lost;
  logic [    DropW:0]             drops_sum;
  logic [  DropW-1:0]             model_drops_q;
  logic                           model_pushed_q;
  logic                           model_dropped_q;

  always_comb begin
    requests = '0;
    for (int source = 0; source < Sources; source++) begin
      rank[source] = requests;
      requests = requests + CountW'(req_i[source].valid);
    end
  end

  assign model_pop = pop_i && (model_count_q != '0);
  assign room = CountW'(LogDepth) - model_count_q + CountW'(model_pop);
  assign written = (requests < room) ? requests : room;
  assign lost = requests - written;
  assign drops_sum = {1'b0, model_drops_q} + (DropW + 1)'(lost);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q   <= '0;
      model_drops_q   <= '0;
      model_pushed_q  <= 1'b0;
      model_dropped_q <= 1'b0;
    end else begin
      model_count_q   <= model_count_q - CountW'(model_pop) + written;
      model_drops_q   <= drops_sum[DropW] ? '1 : drops_sum[DropW-1:0];
      model_pushed_q  <= written != '0;
      model_dropped_q <= lost != '0;
    end
  end

  // Follow one written request, chosen freely, to the head
  logic                        watch_armed_q;
  logic           [CountW-1:0] watch_place_q;
  dpc_log_entry_t              watch_entry_q;
  logic                        watch_leaves;
  logic                        watch_takes;

  assign watch_leaves = watch_armed_q && (watch_place_q == '0) && model_pop;
  assign watch_takes = (!watch_armed_q || watch_leaves) && watch_i &&
      req_i[watch_source_i].valid && (rank[watch_source_i] < room);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_armed_q <= 1'b0;
      watch_place_q <= '0;
      watch_entry_q <= '0;
    end else if (watch_takes) begin
      watch_armed_q <= 1'b1;
      watch_place_q <= model_count_q - CountW'(model_pop) + rank[watch_source_i];
      watch_entry_q <= req_i[watch_source_i].entry;
    end else if (watch_leaves) begin
      watch_armed_q <= 1'b0;
      watch_place_q <= '0;
    end else if (watch_armed_q && model_pop) begin
      watch_place_q <= watch_place_q - 1'b1;
    end
  end

`ifndef MRT_DPC_LOG_REACH
  // Check the count, the drops and the order of the entries
  always_comb begin
    if (!init_q && rst_ni) begin
      log_count : assert (CountW'(count) == model_count_q);
      log_drops : assert (drops == model_drops_q);
      log_pushed : assert (pushed == model_pushed_q);
      log_dropped : assert (dropped == model_dropped_q);
      log_empty_head : assert ((count != '0) || (head == '0));
      log_entry_in_order : assert (!watch_armed_q || (watch_place_q < CountW'(count)));
      log_entry_at_head :
      assert (!(watch_armed_q && (watch_place_q == '0)) || (head == watch_entry_q));
    end
  end

`ifdef MRT_DPC_LOG_LEMMAS
  // Tie the log's registers to the model
  // They name internal signals, so a renamed register fails the proof
  // rather than weakening it.
  always_comb begin
    if (!init_q && rst_ni) begin
      lemma_count : assert (CountW'(u_log.log_count_q) == model_count_q);
      lemma_count_bound : assert (model_count_q <= CountW'(LogDepth));
      lemma_watch_entry :
      assert (!watch_armed_q ||
              (u_log.log_entry_q[u_log.log_head_q+PtrW'(watch_place_q)] == watch_entry_q));
    end
  end
`endif
`else
  // Show a full log that drops, and a followed entry that reaches the head
  // behind three others: the task expects the assertion to fail
  logic reach_full_drop_q;
  logic reach_deep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reach_full_drop_q <= 1'b0;
      reach_deep_q      <= 1'b0;
    end else begin
      reach_full_drop_q <= reach_full_drop_q || ((model_count_q == CountW'(LogDepth)) && (lost != '0));
      reach_deep_q <= reach_deep_q || (watch_takes && (model_count_q - CountW'(model_pop) + rank[watch_source_i] >= CountW'(3)));
    end
  end

  always_comb begin
    if (!init_q && rst_ni) begin
      reach_drop_and_head :
      assert (!(reach_full_drop_q && reach_deep_q && watch_armed_q && (watch_place_q == '0)));
    end
  end
`endif

endmodule
