// Reference generator

module mrt_ref
  import mrt_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  mrt_pkg::ref_cfg_t    ref_cfg_i,
    // verilator lint_off UNUSEDSIGNAL
    // The fault manager's control bundle is shared, and the reference reads
    // only the rail state and the soft-start restart.
    input  mrt_pkg::fault_ctrl_t fault_ctrl_i,
    // verilator lint_on UNUSEDSIGNAL
    output mrt_pkg::ref_out_t    ref_out_o
);

  localparam int unsigned TickW = $bits(ref_cfg_i.tick_div);
  localparam int unsigned CodeSumW = RefW + 1;

  logic                rail_softstart;
  logic                rail_regulate;
  logic                rail_active;
  logic                rail_softstart_q;
  logic                softstart_entry;

  logic                tick_wrap;
  logic [   TickW-1:0] tick_count_d;
  logic [   TickW-1:0] tick_count_q;
  logic                ref_us_tick_q;

  logic [    RefW-1:0] code_base;
  logic [CodeSumW-1:0] code_boot_sum;
  logic [    RefW-1:0] code_boot_step;
  logic [CodeSumW-1:0] code_rise_sum;
  logic [CodeSumW-1:0] code_fall_sum;
  logic                code_fall_floor;
  logic [    RefW-1:0] code_slew_step;
  logic                code_en;
  logic [    RefW-1:0] code_d;
  logic [    RefW-1:0] ref_code_q;

  logic                ss_done_en;
  logic                ss_done_d;
  logic                ref_ss_done_q;

  // Decode the rail state
  assign rail_softstart = (fault_ctrl_i.rail_state == RAIL_SOFTSTART);
  assign rail_regulate  = (fault_ctrl_i.rail_state == RAIL_REGULATE);
  assign rail_active    = rail_softstart || rail_regulate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rail_softstart_q <= 1'b0;
    end else begin
      rail_softstart_q <= rail_softstart;
    end
  end

  assign softstart_entry = rail_softstart && !rail_softstart_q;

  // Divide the clock down to the microsecond tick
  assign tick_wrap    = (tick_count_q >= ref_cfg_i.tick_div);
  assign tick_count_d = tick_wrap ? '0 : tick_count_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_count_q  <= '0;
      ref_us_tick_q <= 1'b0;
    end else begin
      tick_count_q  <= tick_count_d;
      ref_us_tick_q <= tick_wrap;
    end
  end

  // Step the soft-start towards VBOOT
  // A code left over from another state is dropped on entry, and the first
  // tick still counts from zero.
  assign code_base = softstart_entry ? '0 : ref_code_q;
  assign code_boot_sum = code_base + CodeSumW'(ref_cfg_i.ss_step);
  assign code_boot_step = (code_boot_sum > CodeSumW'(ref_cfg_i.vboot)) ? ref_cfg_i.vboot :
                                                                          code_boot_sum[RefW-1:0];

  // Slew towards the VID target
  assign code_rise_sum = ref_code_q + CodeSumW'(ref_cfg_i.slew_step);
  assign code_fall_sum = ref_code_q - CodeSumW'(ref_cfg_i.slew_step);
  assign code_fall_floor = code_fall_sum[RefW] || (code_fall_sum[RefW-1:0] < ref_cfg_i.vid_target);

  always_comb begin
    if (ref_code_q < ref_cfg_i.vid_target) begin
      code_slew_step = (code_rise_sum > CodeSumW'(ref_cfg_i.vid_target)) ? ref_cfg_i.vid_target :
                                                                            code_rise_sum[RefW-1:0];
    end else begin
      code_slew_step = code_fall_floor ? ref_cfg_i.vid_target : code_fall_sum[RefW-1:0];
    end
  end

  // Select the next code
  always_comb begin
    code_en = 1'b1;
    code_d  = '0;
    if (rail_softstart) begin
      if (fault_ctrl_i.ss_restart) begin
        code_d = '0;
      end else if (ref_us_tick_q) begin
        code_d = code_boot_step;
      end else begin
        code_d = code_base;
      end
    end else if (rail_regulate) begin
      code_en = ref_us_tick_q;
      code_d  = code_slew_step;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_code_q <= '0;
    end else if (code_en) begin
      ref_code_q <= code_d;
    end
  end

  // Hold soft-start done from VBOOT until the rail stops
  assign ss_done_en = !rail_active || rail_softstart;
  assign ss_done_d  = rail_softstart && !fault_ctrl_i.ss_restart &&
                      (ref_ss_done_q || (code_d == ref_cfg_i.vboot));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_ss_done_q <= 1'b0;
    end else if (ss_done_en) begin
      ref_ss_done_q <= ss_done_d;
    end
  end

  // Drive the outputs
  assign ref_out_o.code    = ref_code_q;
  assign ref_out_o.ramping = rail_regulate && (ref_code_q != ref_cfg_i.vid_target);
  assign ref_out_o.ss_done = ref_ss_done_q && rail_active;
  assign ref_out_o.us_tick = ref_us_tick_q;

endmodule
