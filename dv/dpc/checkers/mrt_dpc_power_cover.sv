// Package power and update engine cover points

module mrt_dpc_power_cover
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumDomains = 4,
    parameter int unsigned JobW       = $clog2(3 + MaxDomains)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  clear,
    input logic         [NumDomains-1:0]         clear_domain,
    input dpc_meter_t   [NumDomains-1:0]         meter,
    input dpc_pwr_cfg_t [NumDomains-1:0]         regs_pwr_cfg_i,
    input logic                                  pkg_rise_q,
    input logic                                  tick_i,
    input logic                                  busy_q,
    input logic                                  start,
    input logic                                  write,
    input logic                                  carry_q3,
    input logic         [JobW-1:0]               job_q3
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Find stale domains in the package sum
  logic stale_term;
  logic stale_at_start;

  always_comb begin
    stale_term = 1'b0;
    stale_at_start = 1'b0;
    for (int d = 0; d < NumDomains; d++) begin
      if (!clear_domain[d] && meter[d].stale) begin
        stale_at_start = 1'b1;
        if (regs_pwr_cfg_i[d].stale_power != '0) begin
          stale_term = 1'b1;
        end
      end
    end
  end

  // Package trip and stale power
  power_pkg_trip : cover property (@(posedge clk_i) disable iff (!rst_ni) pkg_rise_q);
  power_stale_term : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && stale_term);

  // Update engine
  power_energy_carry_high : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && write && job_q3 == '0 && carry_q3);
  power_avg_held_stale : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && start && stale_at_start);
  power_tick_ignored : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && tick_i && busy_q);
  power_update_abandoned : cover property (@(posedge clk_i) disable iff (!rst_ni) clear && busy_q);
  power_update_domain_cleared : cover property (@(posedge clk_i) disable iff (!rst_ni) !clear && busy_q && clear_domain != '0);

endmodule
