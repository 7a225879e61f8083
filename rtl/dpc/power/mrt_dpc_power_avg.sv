// Energy and average update engine

module mrt_dpc_power_avg
  import mrt_dpc_pkg::*;
#(
    parameter int unsigned NumDomains = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  clear_i,
    input logic [NumDomains-1:0] clear_domain_i,

    input logic                             tick_i,
    input logic [   PkgPowW-1:0]            pkg_power_i,
    input logic [NumDomains-1:0][ CurW-1:0] current_i,
    input logic [NumDomains-1:0]            stale_i,
    input logic [     AvgKW-1:0]            long_k_i,
    input logic [     AvgKW-1:0]            short_k_i,
    input logic [NumDomains-1:0][AvgKW-1:0] cur_k_i,

    output logic         [   PkgPowW-1:0]           pkg_power_copy_o,
    output logic         [   EnergyW-1:0]           energy_copy_o,
    output dpc_pkg_avg_t                            pkg_avg_copy_o,
    output logic         [NumDomains-1:0][CurW-1:0] cur_avg_copy_o,
    output logic                                    done_o
);

  // Order jobs: energy, long average, short average, then one per domain
  localparam int unsigned JobEnergy = 0;
  localparam int unsigned JobLong = 1;
  localparam int unsigned JobShort = 2;
  localparam int unsigned JobCur = 3;
  localparam int unsigned NumJobs = JobCur + NumDomains;
  localparam int unsigned JobW = $clog2(JobCur + MaxDomains);
  localparam int unsigned NumSlots = 1 << JobW;
  localparam int unsigned HalfW = EnergyW / 2;
  localparam int unsigned ShiftMax = AvgFracW;

  function automatic logic [AvgKW-1:0] limit_k(input logic [AvgKW-1:0] k);
    return (k > AvgKW'(ShiftMax)) ? AvgKW'(ShiftMax) : k;
  endfunction

  // Hold the live values
  logic [   EnergyW-1:0]              energy_q;
  logic [   PkgAvgW-1:0]              long_avg_q;
  logic [   PkgAvgW-1:0]              short_avg_q;
  logic [NumDomains-1:0][CurAvgW-1:0] cur_avg_q;

  // Take a snapshot at the tick
  logic                               busy_q;
  logic                               start;
  logic [   PkgPowW-1:0]              snap_power_q;
  logic [NumDomains-1:0][   CurW-1:0] snap_cur_q;
  logic [NumDomains-1:0]              cur_hold_q;
  logic [  NumSlots-1:0][  AvgKW-1:0] snap_k_q;

  assign start = tick_i && !busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_power_q <= '0;
      snap_cur_q   <= '0;
      snap_k_q     <= '0;
    end else if (clear_i) begin
      snap_power_q <= '0;
      snap_cur_q   <= '0;
      snap_k_q     <= '0;
    end else if (start) begin
      snap_power_q        <= pkg_power_i;
      snap_cur_q          <= current_i;
      snap_k_q[JobEnergy] <= '0;
      snap_k_q[JobLong]   <= limit_k(long_k_i);
      snap_k_q[JobShort]  <= limit_k(short_k_i);
      for (int unsigned d = 0; d < NumDomains; d++) begin
        snap_k_q[JobCur+d] <= limit_k(cur_k_i[d]);
      end
    end
  end

  // Hold a stale domain's job, and cancel the job of a domain cleared in the update
  // A clear after the job's write needs no flag, because the live average and
  // its copy are cleared with the domain and nothing writes them again.
  for (genvar d = 0; d < NumDomains; d++) begin : g_cur_hold
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cur_hold_q[d] <= 1'b0;
      end else if (clear_i) begin
        cur_hold_q[d] <= 1'b0;
      end else if (clear_domain_i[d]) begin
        cur_hold_q[d] <= 1'b1;
      end else if (start) begin
        cur_hold_q[d] <= stale_i[d];
      end
    end
  end

  // Issue one job per cycle
  logic            issue_q;
  logic [JobW-1:0] issue_job_q;
  logic            issue_last;

  assign issue_last = (issue_job_q == JobW'(NumJobs - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q     <= 1'b0;
      issue_job_q <= '0;
    end else if (clear_i) begin
      issue_q     <= 1'b0;
      issue_job_q <= '0;
    end else if (start) begin
      issue_q     <= 1'b1;
      issue_job_q <= '0;
    end else if (issue_q) begin
      issue_q     <= !issue_last;
      issue_job_q <= issue_last ? '0 : issue_job_q + 1'b1;
    end
  end

  // Widen every job's operands to 64 bits. An average's job is
  // avg + ((x << 20) - avg) >>> k, and the energy's job is energy + (x - 0).
  logic [NumSlots-1:0][EnergyW-1:0] job_base;
  logic [NumSlots-1:0][EnergyW-1:0] job_sub;
  logic [NumSlots-1:0][EnergyW-1:0] job_input;
  logic [NumSlots-1:0]              job_hold;

  always_comb begin
    job_base             = '0;
    job_sub              = '0;
    job_input            = '0;
    job_hold             = '0;

    job_base[JobEnergy]  = energy_q;
    job_sub[JobEnergy]   = '0;
    job_input[JobEnergy] = EnergyW'(snap_power_q);
    job_hold[JobEnergy]  = 1'b0;

    job_base[JobLong]    = EnergyW'(long_avg_q);
    job_sub[JobLong]     = EnergyW'(long_avg_q);
    job_input[JobLong]   = EnergyW'({snap_power_q, {AvgFracW{1'b0}}});
    job_hold[JobLong]    = 1'b0;

    job_base[JobShort]   = EnergyW'(short_avg_q);
    job_sub[JobShort]    = EnergyW'(short_avg_q);
    job_input[JobShort]  = EnergyW'({snap_power_q, {AvgFracW{1'b0}}});
    job_hold[JobShort]   = 1'b0;

    for (int unsigned d = 0; d < NumDomains; d++) begin
      job_base[JobCur+d]  = EnergyW'(cur_avg_q[d]);
      job_sub[JobCur+d]   = EnergyW'(cur_avg_q[d]);
      job_input[JobCur+d] = EnergyW'({snap_cur_q[d], {AvgFracW{1'b0}}});
      job_hold[JobCur+d]  = cur_hold_q[d];
    end
  end

  // Subtract the low halves
  logic             valid_q1;
  logic [ JobW-1:0] job_q1;
  logic [HalfW-1:0] diff_low_q1;
  logic             borrow_q1;
  logic [  HalfW:0] diff_low;

  assign diff_low = {1'b0, job_input[issue_job_q][HalfW-1:0]} -
      {1'b0, job_sub[issue_job_q][HalfW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q1    <= 1'b0;
      job_q1      <= '0;
      diff_low_q1 <= '0;
      borrow_q1   <= 1'b0;
    end else if (clear_i) begin
      valid_q1    <= 1'b0;
      job_q1      <= '0;
      diff_low_q1 <= '0;
      borrow_q1   <= 1'b0;
    end else begin
      valid_q1 <= issue_q;
      if (issue_q) begin
        job_q1      <= issue_job_q;
        diff_low_q1 <= diff_low[HalfW-1:0];
        borrow_q1   <= diff_low[HalfW];
      end
    end
  end

  // Subtract the high halves with the borrow
  logic               valid_q2;
  logic [   JobW-1:0] job_q2;
  logic [EnergyW-1:0] diff_q2;
  logic [  HalfW-1:0] diff_high;

  assign diff_high = job_input[job_q1][EnergyW-1:HalfW] - job_sub[job_q1][EnergyW-1:HalfW] -
      HalfW'(borrow_q1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q2 <= 1'b0;
      job_q2   <= '0;
      diff_q2  <= '0;
    end else if (clear_i) begin
      valid_q2 <= 1'b0;
      job_q2   <= '0;
      diff_q2  <= '0;
    end else begin
      valid_q2 <= valid_q1;
      if (valid_q1) begin
        job_q2  <= job_q1;
        diff_q2 <= {diff_high, diff_low_q1};
      end
    end
  end

  // Shift, then add the low halves
  logic               valid_q3;
  logic [   JobW-1:0] job_q3;
  logic [  HalfW-1:0] sum_low_q3;
  logic               carry_q3;
  logic [  HalfW-1:0] step_high_q3;
  logic [EnergyW-1:0] step;
  logic [    HalfW:0] sum_low;

  assign step = $signed(diff_q2) >>> snap_k_q[job_q2];
  assign sum_low = {1'b0, job_base[job_q2][HalfW-1:0]} + {1'b0, step[HalfW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q3     <= 1'b0;
      job_q3       <= '0;
      sum_low_q3   <= '0;
      carry_q3     <= 1'b0;
      step_high_q3 <= '0;
    end else if (clear_i) begin
      valid_q3     <= 1'b0;
      job_q3       <= '0;
      sum_low_q3   <= '0;
      carry_q3     <= 1'b0;
      step_high_q3 <= '0;
    end else begin
      valid_q3 <= valid_q2;
      if (valid_q2) begin
        job_q3       <= job_q2;
        sum_low_q3   <= sum_low[HalfW-1:0];
        carry_q3     <= sum_low[HalfW];
        step_high_q3 <= step[EnergyW-1:HalfW];
      end
    end
  end

  // Add the high halves with the carry, and write back unless held
  logic [EnergyW-1:0] result;
  logic               write;

  assign result = {job_base[job_q3][EnergyW-1:HalfW] + step_high_q3 + HalfW'(carry_q3), sum_low_q3};
  assign write = valid_q3 && !job_hold[job_q3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      energy_q    <= '0;
      long_avg_q  <= '0;
      short_avg_q <= '0;
    end else if (clear_i) begin
      energy_q    <= '0;
      long_avg_q  <= '0;
      short_avg_q <= '0;
    end else if (write) begin
      if (job_q3 == JobW'(JobEnergy)) begin
        energy_q <= result;
      end
      if (job_q3 == JobW'(JobLong)) begin
        long_avg_q <= result[PkgAvgW-1:0];
      end
      if (job_q3 == JobW'(JobShort)) begin
        short_avg_q <= result[PkgAvgW-1:0];
      end
    end
  end

  for (genvar d = 0; d < NumDomains; d++) begin : g_cur_avg
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cur_avg_q[d] <= '0;
      end else if (clear_i || clear_domain_i[d]) begin
        cur_avg_q[d] <= '0;
      end else if (write && (job_q3 == JobW'(JobCur + d))) begin
        cur_avg_q[d] <= result[CurAvgW-1:0];
      end
    end
  end

  // Copy every readable value at one edge after the last job
  logic copy_q;
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= 1'b0;
      done_q <= 1'b0;
      busy_q <= 1'b0;
    end else if (clear_i) begin
      copy_q <= 1'b0;
      done_q <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      copy_q <= valid_q3 && (job_q3 == JobW'(NumJobs - 1));
      done_q <= copy_q;
      if (start) begin
        busy_q <= 1'b1;
      end else if (copy_q) begin
        busy_q <= 1'b0;
      end
    end
  end

  logic [   PkgPowW-1:0]           pkg_power_copy_q;
  logic [   EnergyW-1:0]           energy_copy_q;
  logic [   PkgPowW-1:0]           long_copy_q;
  logic [   PkgPowW-1:0]           short_copy_q;
  logic [NumDomains-1:0][CurW-1:0] cur_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkg_power_copy_q <= '0;
      energy_copy_q    <= '0;
      long_copy_q      <= '0;
      short_copy_q     <= '0;
    end else if (clear_i) begin
      pkg_power_copy_q <= '0;
      energy_copy_q    <= '0;
      long_copy_q      <= '0;
      short_copy_q     <= '0;
    end else if (copy_q) begin
      pkg_power_copy_q <= snap_power_q;
      energy_copy_q    <= energy_q;
      long_copy_q      <= long_avg_q[PkgAvgW-1:AvgFracW];
      short_copy_q     <= short_avg_q[PkgAvgW-1:AvgFracW];
    end
  end

  for (genvar d = 0; d < NumDomains; d++) begin : g_cur_copy
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cur_copy_q[d] <= '0;
      end else if (clear_i || clear_domain_i[d]) begin
        cur_copy_q[d] <= '0;
      end else if (copy_q) begin
        cur_copy_q[d] <= cur_avg_q[d][CurAvgW-1:AvgFracW];
      end
    end
  end

  // Drive the outputs
  assign pkg_power_copy_o           = pkg_power_copy_q;
  assign energy_copy_o              = energy_copy_q;
  assign pkg_avg_copy_o.long_power  = long_copy_q;
  assign pkg_avg_copy_o.short_power = short_copy_q;
  assign cur_avg_copy_o             = cur_copy_q;
  assign done_o                     = done_q;

endmodule
