// DPC netlist reset from unknown state

`timescale 1ns / 1ps

module mrt_dpc_gate_reset_tb;

  localparam realtime ClockPeriod = 2.5ns;
  localparam int Domains = 4;
  localparam int VoltBits = 12;
  localparam int CurBits = 12;
  localparam int LevelBits = 2;
  localparam int CapBits = 8;
  localparam int ResetCycles = 16;
  localparam int IdleCycles = 200;
  localparam int ActiveCycles = 3000;
  localparam int ReadyTimeout = 16;

  // Samples, in codes of 0.5 mV and 0.125 A
  localparam logic [VoltBits-1:0] NominalVolt = 12'd1600;
  localparam logic [VoltBits-1:0] DroopVolt = 12'd1400;
  localparam logic [CurBits-1:0] LoadCurrent = 12'd400;
  localparam int TelemetrySpacing = 16;
  localparam int DroopStart = 1000;
  localparam int DroopCycles = 200;

  // Register map
  localparam logic [11:0] IdAddress = 12'h000;
  localparam logic [11:0] CtrlAddress = 12'h004;
  localparam logic [31:0] IdValue = 32'h4450_0101;
  localparam logic [31:0] CtrlEnableAll = 32'h0000_0F01;

  logic                         clk_i = 1'b0;
  logic                         rst_ni = 1'b0;
  logic                         apb_psel_i = 1'b0;
  logic                         apb_penable_i = 1'b0;
  logic                         apb_pwrite_i = 1'b0;
  logic [                 11:0] apb_paddr_i = '0;
  logic [                 31:0] apb_pwdata_i = '0;
  logic [                  3:0] apb_pstrb_i = '0;
  logic [                  2:0] apb_pprot_i = '0;
  logic [          Domains-1:0] sns_valid_i = '0;
  logic [ Domains*VoltBits-1:0] sns_volt_i = '0;
  logic [ Domains*VoltBits-1:0] vr_ref_i = '0;
  logic [          Domains-1:0] tel_valid_i = '0;
  logic [ Domains*VoltBits-1:0] tel_volt_i = '0;
  logic [  Domains*CurBits-1:0] tel_cur_i = '0;

  logic [                 31:0] apb_prdata_o;
  logic                         apb_pready_o;
  logic                         apb_pslverr_o;
  logic [Domains*LevelBits-1:0] thr_level_o;
  logic [          Domains-1:0] vr_boost_o;
  logic [  Domains*CapBits-1:0] cap_value_o;
  logic [          Domains-1:0] cap_update_o;
  logic                         prochot_no;
  logic                         irq_o;

  mrt_dpc_top dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .apb_psel_i   (apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i (apb_pwrite_i),
      .apb_paddr_i  (apb_paddr_i),
      .apb_pwdata_i (apb_pwdata_i),
      .apb_pstrb_i  (apb_pstrb_i),
      .apb_pprot_i  (apb_pprot_i),
      .apb_prdata_o (apb_prdata_o),
      .apb_pready_o (apb_pready_o),
      .apb_pslverr_o(apb_pslverr_o),
      .sns_valid_i  (sns_valid_i),
      .sns_volt_i   (sns_volt_i),
      .vr_ref_i     (vr_ref_i),
      .tel_valid_i  (tel_valid_i),
      .tel_volt_i   (tel_volt_i),
      .tel_cur_i    (tel_cur_i),
      .thr_level_o  (thr_level_o),
      .vr_boost_o   (vr_boost_o),
      .cap_value_o  (cap_value_o),
      .cap_update_o (cap_update_o),
      .prochot_no   (prochot_no),
      .irq_o        (irq_o)
  );

  // Control outputs as one word, in port order
  localparam int ControlBits = Domains * (LevelBits + 1 + CapBits + 1) + 2;
  wire [ControlBits-1:0] control_w = {
    thr_level_o, vr_boost_o, cap_value_o, cap_update_o, prochot_no, irq_o
  };
  wire [ControlBits+33:0] outputs_w = {apb_prdata_o, apb_pready_o, apb_pslverr_o, control_w};

  // Idle values, in reset and while the block is disabled
  wire [ControlBits-1:0] control_idle_w = {
    {(Domains * LevelBits) {1'b0}}, {Domains{1'b0}}, {Domains{8'd255}}, {Domains{1'b0}}, 1'b1, 1'b0
  };
  wire [ControlBits+33:0] reset_values_w = {32'd0, 1'b0, 1'b0, control_idle_w};

  int errors = 0;
  int cycle = 0;
  logic droop_seen = 1'b0;
  logic unknown_seen = 1'b0;

  always #(ClockPeriod / 2) clk_i = ~clk_i;

  task automatic report_outputs(input string when);
    $display("dpc gate reset: %s: apb_prdata_o=%h apb_pready_o=%b apb_pslverr_o=%b", when,
             apb_prdata_o, apb_pready_o, apb_pslverr_o);
    $display("dpc gate reset: %s: thr_level_o=%b vr_boost_o=%b cap_value_o=%h cap_update_o=%b",
             when, thr_level_o, vr_boost_o, cap_value_o, cap_update_o);
    $display("dpc gate reset: %s: prochot_no=%b irq_o=%b", when, prochot_no, irq_o);
  endtask

  // Drive the sense and telemetry samples of one cycle
  task automatic drive_samples(input int index);
    for (int domain = 0; domain < Domains; domain++) begin
      logic droop;
      droop = domain == 0 && index >= DroopStart && index < DroopStart + DroopCycles;
      sns_valid_i[domain] = 1'b1;
      sns_volt_i[domain*VoltBits+:VoltBits] = droop ? DroopVolt : NominalVolt;
      vr_ref_i[domain*VoltBits+:VoltBits] = NominalVolt;
      tel_valid_i[domain] = (index % TelemetrySpacing) == 0;
      tel_volt_i[domain*VoltBits+:VoltBits] = NominalVolt;
      tel_cur_i[domain*CurBits+:CurBits] = LoadCurrent;
    end
  endtask

  // Advance one cycle, checking that every output is known
  task automatic step(input string phase);
    @(negedge clk_i);
    cycle++;
    drive_samples(cycle);
    if ($isunknown(outputs_w)) begin
      report_outputs($sformatf("%s, cycle %0d", phase, cycle));
      $error("dpc gate reset: an output is unknown in cycle %0d (%s)", cycle, phase);
      errors++;
      unknown_seen = 1'b1;
    end
    if (thr_level_o[LevelBits-1:0] !== '0) droop_seen = 1'b1;
  endtask

  // Run one APB transfer and return its read data
  task automatic apb_transfer(input logic write, input logic [11:0] address,
                              input logic [31:0] data, output logic [31:0] read_data);
    int wait_cycles;
    apb_psel_i = 1'b1;
    apb_penable_i = 1'b0;
    apb_pwrite_i = write;
    apb_paddr_i = address;
    apb_pwdata_i = data;
    apb_pstrb_i = 4'hF;
    step("apb setup");
    apb_penable_i = 1'b1;
    wait_cycles   = 0;
    do begin
      step("apb access");
      wait_cycles++;
    end while (apb_pready_o !== 1'b1 && wait_cycles < ReadyTimeout);
    if (apb_pready_o !== 1'b1) begin
      $error("dpc gate reset: no apb_pready_o within %0d cycles at address %h", ReadyTimeout,
             address);
      errors++;
    end
    if (apb_pslverr_o !== 1'b0) begin
      $error("dpc gate reset: apb_pslverr_o=%b at address %h", apb_pslverr_o, address);
      errors++;
    end
    // Hold the bus through the edge that ends the transfer
    read_data = apb_prdata_o;
    step("apb end");
    apb_psel_i = 1'b0;
    apb_penable_i = 1'b0;
    apb_pwrite_i = 1'b0;
    step("apb idle");
  endtask

  initial begin
    logic [31:0] read_data;

    $display("dpc gate reset: rst_ni low from time 0, every register starts unknown");
    drive_samples(0);

    // Check the reset values before any clock edge
    #1ns;
    if (outputs_w !== reset_values_w) begin
      report_outputs("before the first edge");
      $error("dpc gate reset: outputs differ from their reset values before the first edge");
      errors++;
    end

    // Check them again with the clock and the samples running
    repeat (ResetCycles) @(negedge clk_i);
    if (outputs_w !== reset_values_w) begin
      report_outputs("in reset");
      $error("dpc gate reset: outputs differ from their reset values after %0d cycles in reset",
             ResetCycles);
      errors++;
    end else begin
      $display("dpc gate reset: every output holds its reset value after %0d cycles", ResetCycles);
    end

    // Release the reset with the block disabled
    rst_ni = 1'b1;
    $display("dpc gate reset: rst_ni released");
    for (int index = 0; index < IdleCycles; index++) begin
      step("disabled");
      if (control_w !== control_idle_w) begin
        report_outputs($sformatf("disabled, cycle %0d", cycle));
        $error("dpc gate reset: a control output left its idle value while disabled");
        errors++;
        break;
      end
    end
    $display("dpc gate reset: control outputs idle and known for %0d cycles after release",
             IdleCycles);

    // Read the ID register and enable every domain
    apb_transfer(1'b0, IdAddress, '0, read_data);
    if (read_data !== IdValue) begin
      $error("dpc gate reset: ID reads %h, expected %h", read_data, IdValue);
      errors++;
    end else begin
      $display("dpc gate reset: ID reads %h", read_data);
    end
    apb_transfer(1'b1, CtrlAddress, CtrlEnableAll, read_data);
    apb_transfer(1'b0, CtrlAddress, '0, read_data);
    if (read_data !== CtrlEnableAll) begin
      $error("dpc gate reset: CTRL reads %h, expected %h", read_data, CtrlEnableAll);
      errors++;
    end else begin
      $display("dpc gate reset: block enabled, CTRL reads %h", read_data);
    end

    // Run enabled, with a droop on domain 0
    $display("dpc gate reset: %0d cycles enabled, domain 0 droops to %0d codes from cycle %0d",
             ActiveCycles, DroopVolt, DroopStart);
    while (cycle < ActiveCycles && !unknown_seen) step("enabled");
    if (unknown_seen) begin
      $display("dpc gate reset: run stopped at the first unknown output");
    end else if (!droop_seen) begin
      $error("dpc gate reset: the droop on domain 0 never raised its throttle level");
      errors++;
    end else begin
      $display("dpc gate reset: the droop on domain 0 raised its throttle level");
    end
    if (errors == 0) $display("dpc gate reset: every output known for %0d cycles", cycle);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
