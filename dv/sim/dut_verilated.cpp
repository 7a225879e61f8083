// Verilated mrt_top behind the pin interface

#include <cstdlib>
#include <iostream>
#include <stdexcept>
#include <string>
#include <vector>

#include <verilated.h>
#if MRT_COVERAGE
#include <verilated_cov.h>
#endif
#if VM_TRACE
#include <verilated_vcd_c.h>
#endif

#include "Vmrt_top.h"
#include "dut.h"

#ifndef MRT_ENABLE_TRACKING
#define MRT_ENABLE_TRACKING 1
#endif
#ifndef MRT_ENABLE_SHEDDING
#define MRT_ENABLE_SHEDDING 1
#endif
#ifndef MRT_CHECKERS
#define MRT_CHECKERS 0
#endif
#ifndef MRT_COVERAGE
#define MRT_COVERAGE 0
#endif

namespace mrt::sim {

namespace {

constexpr int kIsnsBits = 10;
constexpr uint32_t kIsnsMask = (1u << kIsnsBits) - 1u;
constexpr int kTrimBits = 6;
constexpr uint64_t kTrimMask = (1u << kTrimBits) - 1u;
constexpr int kTapBits = 4;
constexpr uint32_t kTapMask = (1u << kTapBits) - 1u;
constexpr uint32_t kErrMask = 0x3FF;
constexpr uint32_t kTempMask = 0xFFF;
constexpr int kTraceDepth = 99;

class VerilatedDut : public Dut {
 public:
  explicit VerilatedDut(const DutConfig& config) : context_(new VerilatedContext) {
    // An assertion ends the run through the bench, which still reports it
    context_->fatalOnError(false);

    // Random initial state needs the seed before the model exists
    if (!config.plusargs.empty()) {
      std::vector<const char*> arguments{"mrt_sim"};
      for (const auto& argument : config.plusargs) arguments.push_back(argument.c_str());
      context_->commandArgs(static_cast<int>(arguments.size()), arguments.data());
    }
    if (config.rand_init) {
      context_->randReset(2);
      context_->randSeed(static_cast<int>(config.rand_init_seed & 0x7FFFFFFF));
    }
#if VM_TRACE
    if (!config.vcd_path.empty()) context_->traceEverOn(true);
#else
    if (!config.vcd_path.empty()) {
      throw std::runtime_error("--vcd needs a build with tracing (TRACE=1), and this one has none");
    }
#endif
    top_.reset(new Vmrt_top(context_.get(), "mrt_top"));

#if VM_TRACE
    if (!config.vcd_path.empty()) {
      trace_.reset(new VerilatedVcdC);
      top_->trace(trace_.get(), kTraceDepth);
      trace_->set_time_unit("1ps");
      trace_->set_time_resolution("1ps");
      trace_->open(config.vcd_path.c_str());
    }
#endif
  }

  ~VerilatedDut() override { finish(); }

  void eval(const DutInputs& in, DutOutputs& out, uint64_t time_ps) override {
    Vmrt_top& top = *top_;
    top.clk_i = in.clk;
    top.rst_ni = in.rst_n;
    top.apb_psel_i = in.psel;
    top.apb_penable_i = in.penable;
    top.apb_pwrite_i = in.pwrite;
    top.apb_paddr_i = in.paddr;
    top.apb_pwdata_i = in.pwdata;
    top.apb_pstrb_i = in.pstrb;
    top.apb_pprot_i = in.pprot;
    top.adc_err_valid_i = in.adc_valid;
    top.adc_err_sample_i = static_cast<uint32_t>(in.adc_sample) & kErrMask;
    top.isns_valid_i = in.isns_valid;
    pack_isns(in);
    top.vin_valid_i = in.vin_valid;
    top.vin_sample_i = in.vin_sample;
    top.temp_valid_i = in.temp_valid;
    top.temp_sample_i = static_cast<uint32_t>(in.temp_sample) & kTempMask;
    top.dl_eop_i = in.eop;
    top.dl_ring_clk_i = in.ring_clk;

    context_->time(time_ps);
    top.eval();

    out.prdata = top.apb_prdata_o;
    out.pready = top.apb_pready_o;
    out.pslverr = top.apb_pslverr_o;
    out.dac_code = top.dac_ref_code_o;
    out.pwm = top.ps_pwm_o;
    out.ps_en = top.ps_en_o;
    const uint64_t trims = top.dl_trim_o;
    for (int line = 0; line < kNumLines; ++line) out.trim[line] = (trims >> (kTrimBits * line)) & kTrimMask;
    const uint32_t taps = top.dl_tap_o;
    for (int phase = 0; phase < kNumPhases; ++phase) out.tap[phase] = (taps >> (kTapBits * phase)) & kTapMask;
    out.launch = top.dl_launch_o;
    out.ring_en = top.dl_ring_en_o;
    out.pgood = top.pgood_o;
    out.fault_alert = top.fault_alert_o;
    out.irq = top.irq_o;

#if VM_TRACE
    if (trace_ && (time_ps > last_dump_ps_ || !dumped_)) {
      trace_->dump(time_ps);
      last_dump_ps_ = time_ps;
      dumped_ = true;
    }
#endif
  }

  void finish() override {
    if (finished_) return;
    finished_ = true;
#if VM_TRACE
    if (trace_) trace_->close();
#endif
    top_->final();
    write_coverage();
  }

  bool stopped() const override { return context_->gotFinish(); }

  bool tracing() const override {
#if VM_TRACE
    return static_cast<bool>(trace_);
#else
    return false;
#endif
  }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmrt_top> top_;
#if VM_TRACE
  std::unique_ptr<VerilatedVcdC> trace_;
  uint64_t last_dump_ps_ = 0;
  bool dumped_ = false;
#endif
  bool finished_ = false;

  // Coverage goes where the test runner asks, one file per test
  void write_coverage() {
#if MRT_COVERAGE
    const char* folder = std::getenv("MRT_COVERAGE_DIR");
    const char* test = std::getenv("MRT_TEST_NAME");
    if (folder == nullptr) {
      std::cerr << "coverage: MRT_COVERAGE_DIR is not set, no data written" << std::endl;
      return;
    }
    const std::string path = std::string(folder) + "/" + (test != nullptr ? test : "mrt_sim") + ".dat";
    context_->coveragep()->write(path.c_str());
#endif
  }

  // Eight 10-bit samples packed LSB first across 32-bit words
  void pack_isns(const DutInputs& in) {
    uint32_t words[3] = {0, 0, 0};
    for (int phase = 0; phase < kNumPhases; ++phase) {
      const uint64_t value = in.isns_sample[phase] & kIsnsMask;
      const int bit = phase * kIsnsBits;
      const int word = bit / 32;
      const int offset = bit % 32;
      words[word] |= static_cast<uint32_t>(value << offset);
      if (offset + kIsnsBits > 32) words[word + 1] |= static_cast<uint32_t>(value >> (32 - offset));
    }
    for (int word = 0; word < 3; ++word) top_->isns_sample_i[word] = words[word];
  }
};

}  // namespace

std::unique_ptr<Dut> make_dut(const DutConfig& config, std::string& reason) {
  reason.clear();
#if !VM_TRACE
  if (!config.vcd_path.empty()) {
    reason = "--vcd needs a build with trace support (TRACE=1)";
    return nullptr;
  }
#endif
  return std::unique_ptr<Dut>(new VerilatedDut(config));
}

std::string dut_build_info() {
  return std::string("mrt_top verilated, ENABLE_TRACKING=") + std::to_string(MRT_ENABLE_TRACKING) +
         " ENABLE_SHEDDING=" + std::to_string(MRT_ENABLE_SHEDDING) + (MRT_CHECKERS ? ", checkers bound" : ", no checkers") +
         (MRT_COVERAGE ? ", coverage" : "");
}

bool dut_tracking_enabled() { return MRT_ENABLE_TRACKING != 0; }
bool dut_shedding_enabled() { return MRT_ENABLE_SHEDDING != 0; }

}  // namespace mrt::sim
