// DPC register checker

module mrt_dpc_regs_chk
  import mrt_dpc_pkg::*;
  import mrt_dpc_regs_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 slave
    input logic                apb_psel_i,
    input logic                apb_penable_i,
    input logic                apb_pwrite_i,
    input logic [ApbAddrW-1:0] apb_paddr_i,
    input logic [ApbDataW-1:0] apb_prdata_o,
    input logic                apb_pready_o,
    input logic                apb_pslverr_o,
    input logic [    RegW-1:0] regs_apb_rdata_i,

    // Commit and safe points
    input reg_groups_t                              commit_write_i,
    input reg_groups_t                              commit_pending_i,
    input reg_groups_t                              commit_force_i,
    input logic        [NumDomains-1:0]             droop_regs_open_i,
    input logic        [NumDomains-1:0][LevelW-1:0] thr_regs_level_i,
    input logic                                     lim_regs_apply_i,
    input logic        [NumDomains-1:0]             regs_droop_close_o,

    // Global state, time base and interrupt
    input dpc_glb_cfg_t regs_all_glb_o,
    input dpc_time_t    regs_all_time_o,
    input reg_irq_t     irq_status_i,
    input reg_irq_t     irq_enable_i,
    input logic         regs_log_pop_o,
    input logic         irq_o
);

  localparam logic [MaxDomains-1:0] DomainsPresent = MaxDomains'((1 << NumDomains) - 1);

  logic                       chk_active_q;
  logic                       apb_access;
  logic        [ApbAddrW-1:0] chk_addr_q;
  logic                       chk_setup_seen_q;
  reg_groups_t                chk_safe;
  logic        [         3:0] chk_block;

  assign apb_access = apb_psel_i & apb_penable_i;
  assign chk_block  = chk_addr_q[ApbAddrW-1-:4];

  // Track reset as data so that the properties sample no reset pin
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_active_q <= 1'b0;
    end else begin
      chk_active_q <= 1'b1;
    end
  end

  // Keep the address of the transfer from its setup cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_addr_q       <= '0;
      chk_setup_seen_q <= 1'b0;
    end else if (apb_psel_i && !apb_penable_i) begin
      chk_addr_q       <= apb_paddr_i;
      chk_setup_seen_q <= 1'b1;
    end else if (apb_pready_o) begin
      chk_setup_seen_q <= 1'b0;
    end
  end

  // Safe points as the specification gives them
  always_comb begin
    chk_safe = '0;
    chk_safe.lim_pkg = lim_regs_apply_i | ~regs_all_glb_o.enable;
    for (int domain = 0; domain < NumDomains; domain++) begin
      chk_safe.det[domain] = ~droop_regs_open_i[domain];
      chk_safe.thr[domain] = thr_regs_level_i[domain] == '0;
      chk_safe.lim_dom[domain] = chk_safe.lim_pkg;
    end
  end

  // Count clock edges in reset
  // The check waits for one edge in reset, because the flops take an
  // asynchronous reset only after the evaluation in which the reset falls, and
  // from a random start they take it at the first edge.
  logic [1:0] chk_reset_edges_q;

  initial chk_reset_edges_q = '0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      chk_reset_edges_q <= '0;
    end else if (chk_reset_edges_q != 2'd3) begin
      chk_reset_edges_q <= chk_reset_edges_q + 2'd1;
    end
  end

  // Outputs in reset
  a_reset_quiet :
  assert property (@(posedge clk_i) (!rst_ni && chk_reset_edges_q != '0) |->
      (!apb_pready_o && !apb_pslverr_o && apb_prdata_o == '0 && !irq_o &&
       regs_droop_close_o == '0 && !regs_log_pop_o))
  else $error("APB response, interrupt or command active in reset");

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || !chk_active_q);

  // APB response timing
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

  // Read data
  a_rdata_idle :
  assert property (!apb_pready_o || apb_pwrite_i || apb_pslverr_o |-> apb_prdata_o == '0)
  else $error("PRDATA driven outside a read response");

  a_rdata_first_access :
  assert property (apb_pready_o && !apb_pwrite_i && !apb_pslverr_o |-> apb_prdata_o == $past(
      regs_apb_rdata_i
  ))
  else $error("read data differs from the register in the first access cycle");

  // Errors that the map alone decides
  a_unaligned_error :
  assert property (apb_pready_o && chk_setup_seen_q && chk_addr_q[1:0] != '0 |-> apb_pslverr_o)
  else $error("unaligned address answered without PSLVERR");

  a_missing_domain_error :
  assert property (apb_pready_o && chk_setup_seen_q && 32'(chk_block) > NumDomains |->
                   apb_pslverr_o)
  else $error("block of a missing domain answered without PSLVERR");

  // Commit
  a_commit_marks :
  assert property (commit_write_i != '0 |=> (commit_pending_i & $past(
      commit_write_i
  )) == $past(
      commit_write_i
  ))
  else $error("COMMIT write did not mark its groups pending");

  a_pending_clears_by_apply :
  assert property ((($past(
      commit_pending_i
  ) & ~commit_pending_i) & ~$past(
      commit_pending_i & chk_safe | commit_force_i
  )) == '0)
  else $error("group left pending without an apply");

  a_pending_applies_at_safe :
  assert property (((commit_pending_i & chk_safe) | commit_force_i) != '0 |=>
                   (commit_pending_i & $past(
      ((commit_pending_i & chk_safe) | commit_force_i) & ~commit_write_i
  )) == '0)
  else $error("group still pending after its safe point or forced commit");

  a_no_limiter_force :
  assert property (commit_force_i.lim_pkg == 1'b0 && commit_force_i.lim_dom == '0)
  else $error("forced commit of a limiter group");

  a_close_with_force :
  assert property (regs_droop_close_o == (commit_force_i.det[NumDomains-1:0] & droop_regs_open_i))
  else $error("event close without a forced commit of an open event");

  a_close_one_cycle :
  assert property (regs_droop_close_o != '0 |=> regs_droop_close_o == '0)
  else $error("event close longer than one cycle");

  a_pending_present :
  assert property ((commit_pending_i.det & ~DomainsPresent) == '0 &&
                   (commit_pending_i.thr & ~DomainsPresent) == '0 &&
                   (commit_pending_i.lim_dom & ~DomainsPresent) == '0)
  else $error("group of a missing domain pending");

  // Global settings
  a_mask_present :
  assert property ((regs_all_glb_o.domain_mask & ~DomainsPresent) == '0)
  else $error("domain mask bit of a missing domain set");

  // Time base
  a_now_counts :
  assert property (regs_all_time_o.now == $past(regs_all_time_o.now) + 1'b1)
  else $error("time base skipped a cycle");

  a_tick_spacing :
  assert property (regs_all_time_o.us_tick && regs_all_glb_o.tick_div != '0 |=>
                   !regs_all_time_o.us_tick)
  else $error("two ticks in a row with a divider above 0");

  // Interrupt and commands
  a_irq_line :
  assert property (irq_o == (regs_all_glb_o.enable && (irq_status_i & irq_enable_i) != '0))
  else $error("irq_o differs from the enabled IRQ_STATUS bits");

  a_pop_one_cycle :
  assert property (regs_log_pop_o |=> !regs_log_pop_o)
  else $error("log pop longer than one cycle");

endmodule
