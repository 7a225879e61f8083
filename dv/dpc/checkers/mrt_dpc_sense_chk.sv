// Sense unit checker

module mrt_dpc_sense_chk
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned DomainIndex = 0
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     active_i,
    input logic                     valid_q1,
    input logic         [VoltW-1:0] volt_q1,
    input dpc_judge_t               judge_q2_o,
    input dpc_health_t              health_q_o,
    input dpc_log_req_t             log_lost_o,
    input dpc_log_req_t             log_stuck_o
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

  logic rail;

  assign rail = (volt_q1 == '0) || (volt_q1 == VoltMax);

  // Judge flags only with a sample, and a level never both over and under
  a_judge_idle_flags :
  assert property (!judge_q2_o.valid |-> (judge_q2_o.over == '0) && (judge_q2_o.under == '0) &&
      !judge_q2_o.slope_trip && !judge_q2_o.ref_step)
  else $error("domain %0d judge flags set without a sample", DomainIndex);

  a_over_under :
  assert property ((judge_q2_o.over & judge_q2_o.under) == '0)
  else $error("domain %0d judge over and under at once", DomainIndex);

  a_judge_follows_port :
  assert property (active_i |=> judge_q2_o.valid == $past(valid_q1))
  else $error("domain %0d judge valid differs from the port register", DomainIndex);

  // A sample releases the marks
  a_lost_release :
  assert property (active_i && valid_q1 |=> !health_q_o.lost)
  else $error("domain %0d still lost after a sample", DomainIndex);

  a_stuck_release :
  assert property (active_i && valid_q1 && !rail |=> !health_q_o.stuck)
  else $error("domain %0d still stuck after a sample off the rails", DomainIndex);

  a_stuck_needs_rail :
  assert property (active_i && !health_q_o.stuck ##1 health_q_o.stuck |-> $past(valid_q1 && rail))
  else $error("domain %0d stuck without a rail sample", DomainIndex);

  // Log requests for one cycle, at the rise of their mark
  a_lost_one_cycle :
  assert property (log_lost_o.valid |=> !log_lost_o.valid)
  else $error("domain %0d lost request longer than one cycle", DomainIndex);

  a_stuck_one_cycle :
  assert property (log_stuck_o.valid |=> !log_stuck_o.valid)
  else $error("domain %0d stuck request longer than one cycle", DomainIndex);

  a_lost_at_rise :
  assert property (log_lost_o.valid |-> health_q_o.lost && !$past(health_q_o.lost))
  else $error("domain %0d lost request without the rise of its mark", DomainIndex);

  a_stuck_at_rise :
  assert property (log_stuck_o.valid |-> health_q_o.stuck && !$past(health_q_o.stuck))
  else $error("domain %0d stuck request without the rise of its mark", DomainIndex);

  a_lost_rise_logged :
  assert property (active_i && !health_q_o.lost ##1 active_i && health_q_o.lost |->
      log_lost_o.valid)
  else $error("domain %0d lost mark rose without a request", DomainIndex);

  a_stuck_rise_logged :
  assert property (active_i && !health_q_o.stuck ##1 active_i && health_q_o.stuck |->
      log_stuck_o.valid)
  else $error("domain %0d stuck mark rose without a request", DomainIndex);

  a_log_entries :
  assert property ((!log_lost_o.valid || (log_lost_o.entry.cause == CAUSE_SENSE_LOST &&
      log_lost_o.entry.domain == DomainIdxW'(DomainIndex))) &&
      (!log_stuck_o.valid || (log_stuck_o.entry.cause == CAUSE_SENSE_STUCK &&
      log_stuck_o.entry.domain == DomainIdxW'(DomainIndex))))
  else $error("domain %0d sense log entry has a wrong cause or domain", DomainIndex);

  a_log_idle_entries :
  assert property ((log_lost_o.valid || log_lost_o.entry == '0) &&
      (log_stuck_o.valid || log_stuck_o.entry == '0))
  else $error("domain %0d sense log entry not 0 while idle", DomainIndex);

  // Nothing while inactive
  a_inactive_idle :
  assert property (!active_i |=> (judge_q2_o == '0) && (health_q_o == '0))
  else $error("domain %0d sense not idle after an inactive cycle", DomainIndex);

  a_inactive_no_log :
  assert property (!active_i |-> !log_lost_o.valid && !log_stuck_o.valid)
  else $error("domain %0d sense log request while inactive", DomainIndex);

endmodule
