// Shadow group commit

module mrt_dpc_regs_commit
  import mrt_dpc_pkg::*;
  import mrt_dpc_regs_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Commit requests from register writes
    input reg_groups_t regs_commit_i,
    input reg_groups_t regs_force_i,

    // Safe points
    input logic                              glb_enable_i,
    input logic [NumDomains-1:0]             droop_regs_open_i,
    input logic [NumDomains-1:0][LevelW-1:0] thr_regs_level_i,
    input logic                              lim_regs_apply_i,

    // Shadow copies
    input dpc_det_cfg_t     [NumDomains-1:0] det_shadow_i,
    input dpc_thr_cfg_t     [NumDomains-1:0] thr_shadow_i,
    input dpc_lim_dom_cfg_t [NumDomains-1:0] lim_dom_shadow_i,
    input dpc_lim_pkg_cfg_t                  lim_pkg_shadow_i,

    // Live copies
    output dpc_det_cfg_t     [NumDomains-1:0] regs_det_cfg_o,
    output dpc_thr_cfg_t     [NumDomains-1:0] regs_thr_cfg_o,
    output dpc_lim_dom_cfg_t [NumDomains-1:0] regs_lim_dom_cfg_o,
    output dpc_lim_pkg_cfg_t                  regs_lim_pkg_cfg_o,

    // Commit state and event close
    output reg_groups_t                  commit_pending_o,
    output logic        [NumDomains-1:0] regs_droop_close_o
);

  reg_groups_t                       commit_safe;
  reg_groups_t                       commit_apply;
  reg_groups_t                       commit_pending_d;
  reg_groups_t                       commit_pending_q;
  logic                              commit_pending_update;
  reg_groups_t                       commit_force_q;
  logic                              commit_lim_safe;
  dpc_det_cfg_t     [NumDomains-1:0] det_live_q;
  dpc_thr_cfg_t     [NumDomains-1:0] thr_live_q;
  dpc_lim_dom_cfg_t [NumDomains-1:0] lim_dom_live_q;
  dpc_lim_pkg_cfg_t                  lim_pkg_live_q;

  // Find the safe points
  assign commit_lim_safe = lim_regs_apply_i | ~glb_enable_i;

  always_comb begin
    commit_safe = '0;
    commit_safe.lim_pkg = commit_lim_safe;
    for (int domain = 0; domain < NumDomains; domain++) begin
      commit_safe.det[domain] = ~droop_regs_open_i[domain];
      commit_safe.thr[domain] = thr_regs_level_i[domain] == '0;
      commit_safe.lim_dom[domain] = commit_lim_safe;
    end
  end

  // Apply a pending group at its safe point, a forced one at once
  assign commit_apply = (commit_pending_q & commit_safe) | commit_force_q;

  // Mark groups on commit, which wins over an apply at the same edge
  assign commit_pending_d = (commit_pending_q & ~commit_apply) | regs_commit_i;
  assign commit_pending_update = (|regs_commit_i) | (|commit_apply);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q <= '0;
    end else if (commit_pending_update) begin
      commit_pending_q <= commit_pending_d;
    end
  end

  // Hold a forced commit for the cycle after its write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_force_q <= '0;
    end else begin
      commit_force_q <= regs_force_i;
    end
  end

  // Copy shadow to live
  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_domain
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        det_live_q[domain] <= DetReset;
      end else if (commit_apply.det[domain]) begin
        det_live_q[domain] <= det_shadow_i[domain];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        thr_live_q[domain] <= ThrReset;
      end else if (commit_apply.thr[domain]) begin
        thr_live_q[domain] <= thr_shadow_i[domain];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lim_dom_live_q[domain] <= LimDomReset;
      end else if (commit_apply.lim_dom[domain]) begin
        lim_dom_live_q[domain] <= lim_dom_shadow_i[domain];
      end
    end

    // Close an open event with its forced commit
    assign regs_droop_close_o[domain] = commit_force_q.det[domain] & droop_regs_open_i[domain];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lim_pkg_live_q <= LimPkgReset;
    end else if (commit_apply.lim_pkg) begin
      lim_pkg_live_q <= lim_pkg_shadow_i;
    end
  end

  assign regs_det_cfg_o = det_live_q;
  assign regs_thr_cfg_o = thr_live_q;
  assign regs_lim_dom_cfg_o = lim_dom_live_q;
  assign regs_lim_pkg_cfg_o = lim_pkg_live_q;
  assign commit_pending_o = commit_pending_q;

endmodule
