// Verilated mrt_dpc_top behind the pin interface

#include <cstdlib>
#include <iostream>
#include <string>
#include <type_traits>

#include <verilated.h>
#if VM_COVERAGE
#include <verilated_cov.h>
#endif
#if VM_TRACE
#include <verilated_vcd_c.h>
#endif

#include DPC_TOP_HEADER
#include "dut.h"

#define DPC_JOIN2(a, b) a##b
#define DPC_JOIN(a, b) DPC_JOIN2(a, b)
#define DPC_FACTORY DPC_JOIN(make_dut_d, DPC_DOMAINS)
#define DPC_CLASS DPC_JOIN(VerilatedDut, DPC_DOMAINS)

namespace dpc::sim {

namespace {

constexpr int kDomains = DPC_DOMAINS;
constexpr int kVoltBits = 12;
constexpr int kCurBits = 12;
constexpr int kLevelBits = 2;
constexpr int kCapBits = 8;
constexpr int kTraceDepth = 99;

template <typename Word, typename Array>
Word pack(const Array& values, int bits) {
  uint64_t packed = 0;
  const uint64_t mask = (1ull << bits) - 1ull;
  for (int domain = 0; domain < kDomains; ++domain) packed |= (static_cast<uint64_t>(values[domain]) & mask) << (bits * domain);
  return static_cast<Word>(packed);
}

template <typename Array>
uint32_t pack_bits(const Array& values) {
  uint32_t packed = 0;
  for (int domain = 0; domain < kDomains; ++domain) packed |= (values[domain] ? 1u : 0u) << domain;
  return packed;
}

class DPC_CLASS : public Dut {
 public:
  explicit DPC_CLASS(const DutConfig& config) : context_(new VerilatedContext) {
    context_->fatalOnError(false);
    if (config.rand_init) {
      context_->randReset(2);
      context_->randSeed(static_cast<int>(config.rand_init_seed & 0x7FFFFFFF));
    }
#if VM_TRACE
    if (!config.vcd_path.empty()) context_->traceEverOn(true);
#endif
    top_.reset(new DPC_TOP_CLASS(context_.get(), "mrt_dpc_top"));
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

  ~DPC_CLASS() override { finish(); }

  int domains() const override { return kDomains; }

  void eval(const DutInputs& in, DutOutputs& out, uint64_t time_ps) override {
    auto& top = *top_;
    top.clk_i = in.clk;
    top.rst_ni = in.rst_n;
    top.apb_psel_i = in.psel;
    top.apb_penable_i = in.penable;
    top.apb_pwrite_i = in.pwrite;
    top.apb_paddr_i = in.paddr & 0xFFFu;
    top.apb_pwdata_i = in.pwdata;
    top.apb_pstrb_i = in.pstrb & 0xFu;
    top.apb_pprot_i = in.pprot & 0x7u;
    top.sns_valid_i = pack_bits(in.sns_valid);
    top.sns_volt_i = pack<std::remove_reference_t<decltype(top.sns_volt_i)>>(in.sns_volt, kVoltBits);
    top.vr_ref_i = pack<std::remove_reference_t<decltype(top.vr_ref_i)>>(in.vr_ref, kVoltBits);
    top.tel_valid_i = pack_bits(in.tel_valid);
    top.tel_volt_i = pack<std::remove_reference_t<decltype(top.tel_volt_i)>>(in.tel_volt, kVoltBits);
    top.tel_cur_i = pack<std::remove_reference_t<decltype(top.tel_cur_i)>>(in.tel_cur, kCurBits);

    context_->time(time_ps);
    top.eval();

    out.prdata = top.apb_prdata_o;
    out.pready = top.apb_pready_o;
    out.pslverr = top.apb_pslverr_o;
    const uint64_t levels = top.thr_level_o;
    const uint64_t caps = top.cap_value_o;
    for (int domain = 0; domain < kMaxDomains; ++domain) {
      const bool present = domain < kDomains;
      out.thr_level[domain] = present ? (levels >> (kLevelBits * domain)) & 3u : 0u;
      out.vr_boost[domain] = present && ((top.vr_boost_o >> domain) & 1u);
      out.cap_value[domain] = present ? (caps >> (kCapBits * domain)) & 0xFFu : kCapNone;
      out.cap_update[domain] = present && ((top.cap_update_o >> domain) & 1u);
    }
    out.prochot_n = top.prochot_no;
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

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<DPC_TOP_CLASS> top_;
#if VM_TRACE
  std::unique_ptr<VerilatedVcdC> trace_;
  uint64_t last_dump_ps_ = 0;
  bool dumped_ = false;
#endif
  bool finished_ = false;

  // Write coverage where the test runner asks, one file per test
  void write_coverage() {
#if VM_COVERAGE
    const char* folder = std::getenv("MRT_COVERAGE_DIR");
    const char* test = std::getenv("MRT_TEST_NAME");
    if (folder == nullptr) {
      std::cerr << "coverage: MRT_COVERAGE_DIR is not set, no data written" << std::endl;
      return;
    }
    const std::string path = std::string(folder) + "/" + (test != nullptr ? test : "mrt_dpc_sim") + ".dat";
    context_->coveragep()->write(path.c_str());
#endif
  }
};

}  // namespace

std::unique_ptr<Dut> DPC_FACTORY(const DutConfig& config) { return std::unique_ptr<Dut>(new DPC_CLASS(config)); }

}  // namespace dpc::sim
