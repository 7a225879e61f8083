// Netlist reset from unknown state

`timescale 1ns / 1ps

module mrt_gate_reset_tb;

  localparam realtime ClockPeriod = 2.5ns;
  localparam int ResetCycles = 16;
  localparam int RunCycles = 400;

  logic        clk_i = 1'b0;
  logic        rst_ni = 1'b0;
  logic        apb_psel_i = 1'b0;
  logic        apb_penable_i = 1'b0;
  logic        apb_pwrite_i = 1'b0;
  logic [11:0] apb_paddr_i = '0;
  logic [31:0] apb_pwdata_i = '0;
  logic [ 3:0] apb_pstrb_i = '0;
  logic [ 2:0] apb_pprot_i = '0;
  logic        adc_err_valid_i = 1'b0;
  logic [ 9:0] adc_err_sample_i = '0;
  logic        isns_valid_i = 1'b0;
  logic [79:0] isns_sample_i = '0;
  logic        vin_valid_i = 1'b0;
  logic [11:0] vin_sample_i = '0;
  logic        temp_valid_i = 1'b0;
  logic [11:0] temp_sample_i = '0;
  logic [ 7:0] dl_eop_i = '0;
  logic [ 8:0] dl_ring_clk_i = '0;

  logic [31:0] apb_prdata_o;
  logic        apb_pready_o;
  logic        apb_pslverr_o;
  logic [11:0] dac_ref_code_o;
  logic [ 7:0] ps_pwm_o;
  logic [ 7:0] ps_en_o;
  logic [53:0] dl_trim_o;
  logic [31:0] dl_tap_o;
  logic [ 7:0] dl_launch_o;
  logic [ 8:0] dl_ring_en_o;
  logic        pgood_o;
  logic        fault_alert_o;
  logic        irq_o;

  mrt_top dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_psel_i      (apb_psel_i),
      .apb_penable_i   (apb_penable_i),
      .apb_pwrite_i    (apb_pwrite_i),
      .apb_paddr_i     (apb_paddr_i),
      .apb_pwdata_i    (apb_pwdata_i),
      .apb_pstrb_i     (apb_pstrb_i),
      .apb_pprot_i     (apb_pprot_i),
      .apb_prdata_o    (apb_prdata_o),
      .apb_pready_o    (apb_pready_o),
      .apb_pslverr_o   (apb_pslverr_o),
      .adc_err_valid_i (adc_err_valid_i),
      .adc_err_sample_i(adc_err_sample_i),
      .isns_valid_i    (isns_valid_i),
      .isns_sample_i   (isns_sample_i),
      .vin_valid_i     (vin_valid_i),
      .vin_sample_i    (vin_sample_i),
      .temp_valid_i    (temp_valid_i),
      .temp_sample_i   (temp_sample_i),
      .dac_ref_code_o  (dac_ref_code_o),
      .ps_pwm_o        (ps_pwm_o),
      .ps_en_o         (ps_en_o),
      .dl_trim_o       (dl_trim_o),
      .dl_tap_o        (dl_tap_o),
      .dl_launch_o     (dl_launch_o),
      .dl_eop_i        (dl_eop_i),
      .dl_ring_en_o    (dl_ring_en_o),
      .dl_ring_clk_i   (dl_ring_clk_i),
      .pgood_o         (pgood_o),
      .fault_alert_o   (fault_alert_o),
      .irq_o           (irq_o)
  );

  // Outputs as one word, in port order
  wire [170:0] outputs_w = {
    apb_prdata_o,
    apb_pready_o,
    apb_pslverr_o,
    dac_ref_code_o,
    ps_pwm_o,
    ps_en_o,
    dl_trim_o,
    dl_tap_o,
    dl_launch_o,
    dl_ring_en_o,
    pgood_o,
    fault_alert_o,
    irq_o
  };

  // Values in reset, from the interface specification
  wire [170:0] reset_values_w = {
    32'd0,
    1'b0,
    1'b0,
    12'd0,
    8'd0,
    8'd0,
    {9{6'd32}},
    32'd0,
    8'd0,
    9'd0,
    1'b0,
    1'b0,
    1'b0
  };

  int errors = 0;

  always #(ClockPeriod / 2) clk_i = ~clk_i;

  task automatic report_outputs(input string when);
    $display("gate reset: %s: apb_prdata_o=%h apb_pready_o=%b apb_pslverr_o=%b dac_ref_code_o=%h",
             when, apb_prdata_o, apb_pready_o, apb_pslverr_o, dac_ref_code_o);
    $display("gate reset: %s: ps_pwm_o=%b ps_en_o=%b dl_launch_o=%b dl_ring_en_o=%b", when,
             ps_pwm_o, ps_en_o, dl_launch_o, dl_ring_en_o);
    $display("gate reset: %s: dl_trim_o=%h dl_tap_o=%h pgood_o=%b fault_alert_o=%b irq_o=%b", when,
             dl_trim_o, dl_tap_o, pgood_o, fault_alert_o, irq_o);
  endtask

  initial begin
    $display("gate reset: rst_ni low from time 0, every register starts unknown");

    // Check the reset values before any clock edge
    #1ns;
    if (outputs_w !== reset_values_w) begin
      report_outputs("before the first edge");
      $error("gate reset: outputs differ from their reset values before the first clock edge");
      errors++;
    end

    // Check them again with the clock running
    repeat (ResetCycles) @(negedge clk_i);
    if (outputs_w !== reset_values_w) begin
      report_outputs("in reset");
      $error("gate reset: outputs differ from their reset values after %0d cycles in reset",
             ResetCycles);
      errors++;
    end else begin
      $display("gate reset: every output holds its reset value after %0d cycles", ResetCycles);
    end

    // Release the reset and watch every output
    rst_ni = 1'b1;
    $display("gate reset: rst_ni released");
    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk_i);
      if ($isunknown(outputs_w)) begin
        report_outputs($sformatf("cycle %0d after release", cycle));
        $error("gate reset: an output is unknown %0d cycles after release", cycle);
        errors++;
        break;
      end
    end
    if (errors == 0) $display("gate reset: every output known for %0d cycles after release", RunCycles);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
