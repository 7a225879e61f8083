// Power meter, one domain

module mrt_dpc_power_domain
  import mrt_dpc_pkg::*;
#(
    parameter logic [DomainIdxW-1:0] Domain = '0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    input logic             tel_valid_i,
    input logic [VoltW-1:0] tel_volt_i,
    input logic [ CurW-1:0] tel_cur_i,

    input dpc_pwr_cfg_t             cfg_i,
    input logic         [TimeW-1:0] now_i,

    output dpc_meter_t   meter_o,
    output dpc_log_req_t log_lost_o,
    output dpc_log_req_t log_returned_o,
    output dpc_log_req_t log_cur_trip_o
);

  localparam int unsigned CodeW = VoltW;
  localparam int unsigned SumW = CodeW + 2;
  localparam int unsigned ProdW = SumW + GainW;
  localparam logic [CodeW-1:0] CodeMax = {CodeW{1'b1}};

  // Apply offset and gain, then shift down and clamp to the code range
  function automatic logic signed [ProdW-1:0] correct_product(
      input logic [CodeW-1:0] raw, input logic signed [OffsetW-1:0] offset,
      input logic [GainW-1:0] gain);
    logic signed [ProdW-1:0] sum;
    logic signed [ProdW-1:0] scale;
    sum = $signed({{(ProdW - CodeW) {1'b0}}, raw}) +
        {{(ProdW - OffsetW) {offset[OffsetW-1]}}, offset};
    scale = $signed({{(ProdW - GainW) {1'b0}}, gain});
    return sum * scale;
  endfunction

  function automatic logic [CodeW-1:0] clamp_code(input logic signed [ProdW-1:0] product);
    logic signed [ProdW-1:0] shifted;
    shifted = product >>> GainFracW;
    if (shifted < 0) begin
      return '0;
    end else if (shifted > $signed({{(ProdW - CodeW) {1'b0}}, CodeMax})) begin
      return CodeMax;
    end
    return shifted[CodeW-1:0];
  endfunction

  // Register the port sample
  logic             valid_q1;
  logic [CodeW-1:0] volt_raw_q1;
  logic [CodeW-1:0] cur_raw_q1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1 <= 1'b0;
    end else if (clear_i) begin
      valid_q1 <= 1'b0;
    end else begin
      valid_q1 <= tel_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      volt_raw_q1 <= '0;
      cur_raw_q1  <= '0;
    end else if (clear_i) begin
      volt_raw_q1 <= '0;
      cur_raw_q1  <= '0;
    end else if (tel_valid_i) begin
      volt_raw_q1 <= tel_volt_i;
      cur_raw_q1  <= tel_cur_i;
    end
  end

  // Form the offset and gain products
  logic                    valid_q2;
  logic signed [ProdW-1:0] volt_prod_q2;
  logic signed [ProdW-1:0] cur_prod_q2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q2 <= 1'b0;
    end else if (clear_i) begin
      valid_q2 <= 1'b0;
    end else begin
      valid_q2 <= valid_q1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      volt_prod_q2 <= '0;
      cur_prod_q2  <= '0;
    end else if (clear_i) begin
      volt_prod_q2 <= '0;
      cur_prod_q2  <= '0;
    end else if (valid_q1) begin
      volt_prod_q2 <= correct_product(volt_raw_q1, cfg_i.volt_offset, cfg_i.volt_gain);
      cur_prod_q2  <= correct_product(cur_raw_q1, cfg_i.cur_offset, cfg_i.cur_gain);
    end
  end

  // Shift and clamp to corrected codes
  logic             valid_q3;
  logic [CodeW-1:0] volt_q3;
  logic [CodeW-1:0] cur_q3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q3 <= 1'b0;
    end else if (clear_i) begin
      valid_q3 <= 1'b0;
    end else begin
      valid_q3 <= valid_q2;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      volt_q3 <= '0;
      cur_q3  <= '0;
    end else if (clear_i) begin
      volt_q3 <= '0;
      cur_q3  <= '0;
    end else if (valid_q2) begin
      volt_q3 <= clamp_code(volt_prod_q2);
      cur_q3  <= clamp_code(cur_prod_q2);
    end
  end

  // Multiply voltage by current
  logic [PowW-1:0] power_q4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_q4 <= '0;
    end else if (clear_i) begin
      power_q4 <= '0;
    end else if (valid_q3) begin
      power_q4 <= PowW'(volt_q3) * PowW'(cur_q3);
    end
  end

  // Watch for telemetry silence
  logic [CycleW-1:0] silence_q;
  logic [CycleW-1:0] silence_next;
  logic              expire;
  logic              stale_d;
  logic              stale_q;

  assign silence_next = (silence_q == {CycleW{1'b1}}) ? silence_q : silence_q + 1'b1;
  assign expire = (cfg_i.telem_timeout != '0) && ({1'b0, silence_q} + 1'b1 >= {1'b0, cfg_i.telem_timeout});

  always_comb begin
    stale_d = stale_q;
    if (valid_q3) begin
      stale_d = 1'b0;
    end else if (expire) begin
      stale_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      silence_q <= '0;
      stale_q   <= 1'b0;
    end else if (clear_i) begin
      silence_q <= '0;
      stale_q   <= 1'b0;
    end else begin
      silence_q <= valid_q3 ? '0 : silence_next;
      stale_q   <= stale_d;
    end
  end

  // Compare with the peak current
  logic cur_trip_d;
  logic cur_trip_q;

  assign cur_trip_d = (cur_q3 > cfg_i.peak_current) && !stale_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_trip_q <= 1'b0;
    end else if (clear_i) begin
      cur_trip_q <= 1'b0;
    end else begin
      cur_trip_q <= cur_trip_d;
    end
  end

  // Flag each edge of stale and each rise of the trip
  logic lost_q;
  logic returned_q;
  logic cur_rise_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q     <= 1'b0;
      returned_q <= 1'b0;
      cur_rise_q <= 1'b0;
    end else if (clear_i) begin
      lost_q     <= 1'b0;
      returned_q <= 1'b0;
      cur_rise_q <= 1'b0;
    end else begin
      lost_q     <= stale_d && !stale_q;
      returned_q <= !stale_d && stale_q;
      cur_rise_q <= cur_trip_d && !cur_trip_q;
    end
  end

  // Sink the settings that the package sum and the engine use
  logic unused_cfg;
  assign unused_cfg       = ^{cfg_i.stale_power, cfg_i.cur_avg_k};

  // Drive the outputs
  assign meter_o.volt     = volt_q3;
  assign meter_o.current  = cur_q3;
  assign meter_o.power    = power_q4;
  assign meter_o.stale    = stale_q;
  assign meter_o.cur_trip = cur_trip_q;

  always_comb begin
    log_lost_o                      = '0;
    log_lost_o.valid                = lost_q;
    log_lost_o.entry.time_stamp     = now_i;
    log_lost_o.entry.cause          = CAUSE_TELEM_LOST;
    log_lost_o.entry.domain         = Domain;

    log_returned_o                  = '0;
    log_returned_o.valid            = returned_q;
    log_returned_o.entry.time_stamp = now_i;
    log_returned_o.entry.cause      = CAUSE_TELEM_RETURNED;
    log_returned_o.entry.domain     = Domain;

    log_cur_trip_o                  = '0;
    log_cur_trip_o.valid            = cur_rise_q;
    log_cur_trip_o.entry.time_stamp = now_i;
    log_cur_trip_o.entry.cause      = CAUSE_DOM_CURRENT;
    log_cur_trip_o.entry.domain     = Domain;
  end

endmodule
