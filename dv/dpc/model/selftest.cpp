// Droop and power controller model self-test

#include <cstdint>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "dpc_model.h"
#include "dpc_state.h"

using dpc::Model;
using dpc::Pins;

namespace {

int checks = 0;
int failures = 0;

void check(const std::string& name, int64_t got, int64_t expected) {
  ++checks;
  if (got == expected) return;
  ++failures;
  std::printf("  MISS %s: got %lld (0x%llx), expected %lld (0x%llx)\n", name.c_str(), static_cast<long long>(got),
              static_cast<unsigned long long>(got), static_cast<long long>(expected), static_cast<unsigned long long>(expected));
}

void section(const char* name) { std::printf("selftest: %s\n", name); }

// Register addresses
constexpr uint32_t kId = 0x000;
constexpr uint32_t kCtrl = 0x004;
constexpr uint32_t kCommit = 0x008;
constexpr uint32_t kForceCommit = 0x00C;
constexpr uint32_t kPending = 0x010;
constexpr uint32_t kStatus = 0x014;
constexpr uint32_t kIrqStatus = 0x018;
constexpr uint32_t kIrqEnable = 0x01C;
constexpr uint32_t kTick = 0x020;
constexpr uint32_t kProchotMin = 0x024;
constexpr uint32_t kNow = 0x028;
constexpr uint32_t kLogStatus = 0x040;
constexpr uint32_t kLogTime = 0x044;
constexpr uint32_t kLogInfo = 0x048;
constexpr uint32_t kLogDuration = 0x04C;
constexpr uint32_t kLogPop = 0x050;
constexpr uint32_t kPkgAvgK = 0x084;
constexpr uint32_t kPkgPower = 0x090;
constexpr uint32_t kPkgLongAvg = 0x094;
constexpr uint32_t kEnergyLo = 0x0A0;
constexpr uint32_t kEnergyHi = 0x0A4;
constexpr uint32_t kLimCtl = 0x0D4;

uint32_t domain_register(int domain, uint32_t offset) { return 0x100 + 0x100 * static_cast<uint32_t>(domain) + offset; }
constexpr uint32_t kDetLevel1 = 0x00;
constexpr uint32_t kDetLevel3 = 0x08;
constexpr uint32_t kDetSlope = 0x0C;
constexpr uint32_t kDetBlank = 0x10;
constexpr uint32_t kDetTiming = 0x14;
constexpr uint32_t kDetLoadLine = 0x1C;
constexpr uint32_t kDetStale = 0x20;
constexpr uint32_t kThrTiming = 0x48;
constexpr uint32_t kThrForce = 0x4C;
constexpr uint32_t kPwrCurCorr = 0x64;
constexpr uint32_t kPwrPeak = 0x68;
constexpr uint32_t kPwrCtrl = 0x6C;
constexpr uint32_t kPwrStale = 0x70;
constexpr uint32_t kLimCurGains = 0x84;
constexpr uint32_t kLimCaps = 0x88;
constexpr uint32_t kDomStatus = 0xC0;
constexpr uint32_t kDomMeter = 0xC8;
constexpr uint32_t kDomPower = 0xCC;
constexpr uint32_t kDomTrips1 = 0xE0;

struct Transfer {
  uint32_t data = 0;
  bool error = false;
  bool ready = false;
  uint64_t ready_cycle = 0;
};

// Model with its pins, a default plant and an APB master
class Bench {
 public:
  explicit Bench(int domains = 4) : model(domains), domains_(domains) { plant_defaults(); }

  // Steady samples at the reference, telemetry of 1600 x 100 every 16 cycles
  void plant_defaults() {
    for (int domain = 0; domain < dpc::kMaxDomains; ++domain) {
      sense_on[domain] = true;
      reference[domain] = 1600;
      sense_volt[domain] = 1600;
      tel_on[domain] = true;
      tel_volt[domain] = 1600;
      tel_cur[domain] = 100;
    }
    tel_period = 16;
    before_edge = nullptr;
  }

  Model model;
  Pins pins;
  bool sense_on[dpc::kMaxDomains] = {};
  uint16_t sense_volt[dpc::kMaxDomains] = {};
  uint16_t reference[dpc::kMaxDomains] = {};
  bool tel_on[dpc::kMaxDomains] = {};
  uint16_t tel_volt[dpc::kMaxDomains] = {};
  uint16_t tel_cur[dpc::kMaxDomains] = {};
  uint64_t tel_period = 16;
  std::function<void(Bench&)> before_edge;

  uint64_t cycle() const { return model.cycles(); }
  const dpc::Outs& outs() const { return model.outs(); }
  const dpc::ModelState& state() const { return model.state(); }

  // Drive the pins of the cycle that the next edge ends
  void edge() {
    for (int domain = 0; domain < domains_; ++domain) {
      pins.sns_valid[domain] = sense_on[domain];
      pins.sns_volt[domain] = sense_volt[domain];
      pins.vr_ref[domain] = reference[domain];
      pins.tel_valid[domain] = tel_on[domain] && (cycle() % tel_period == 0);
      pins.tel_volt[domain] = tel_volt[domain];
      pins.tel_cur[domain] = tel_cur[domain];
    }
    if (before_edge) before_edge(*this);
    model.edge(pins);
  }

  void run(uint64_t count) {
    for (uint64_t index = 0; index < count; ++index) edge();
  }

  void run_to(uint64_t target) {
    while (cycle() < target) edge();
  }

  // Leave reset so that the next edge ends cycle 0
  void reset() {
    pins = Pins();
    model.async_reset();
    model.edge(pins);
    pins.rst_n = true;
    model.edge(pins);
    model.edge(pins);
  }

  // One APB transfer whose setup cycle is the current cycle
  Transfer access(bool write, uint32_t address, uint32_t data = 0, uint8_t strobe = 0xF) {
    pins.psel = true;
    pins.penable = false;
    pins.pwrite = write;
    pins.paddr = address;
    pins.pwdata = write ? data : 0;
    pins.pstrb = write ? strobe : 0;
    edge();
    pins.penable = true;
    edge();
    Transfer result;
    result.ready = outs().pready;
    result.data = outs().prdata;
    result.error = outs().pslverr;
    result.ready_cycle = cycle();
    edge();
    pins.psel = false;
    pins.penable = false;
    pins.pwrite = false;
    return result;
  }

  uint32_t read(uint32_t address) { return access(false, address).data; }
  void write(uint32_t address, uint32_t data, uint8_t strobe = 0xF) { access(true, address, data, strobe); }

 private:
  int domains_;
};

// Default plant, block enabled
void start(Bench& bench) {
  bench.plant_defaults();
  bench.reset();
  bench.write(kCtrl, 0xF01);
}

void test_arithmetic() {
  section("arithmetic");

  // drop = (rll x current) >> 10 with rll 256 (1 mOhm) and 100 A (code 800): 204800 >> 10 = 200
  check("load-line drop 1 mOhm at 100 A", dpc::load_line_drop(256, 800), 200);
  // (300 x 1001) >> 10 = 300300 / 1024 = 293.26, truncated to 293
  check("load-line drop truncates", dpc::load_line_drop(300, 1001), 293);
  // base = max(1600 - 200, 0) - 0 = 1400; deficit for a sample of 1350 is 1400 - 1350 = 50
  check("deficit below the load line", dpc::port_base(1600, 200, 0) - 1350, 50);
  // effective = max(100 - 200, 0) = 0, base = 0 - (-5) = 5
  check("effective reference clamps at 0", dpc::port_base(100, 200, -5), 5);
  // base = 1600 - 0 - 12 = 1588
  check("sample offset", dpc::port_base(1600, 0, 12), 1588);

  // (1000 + 0) x 2048 >> 11 = 1000
  check("telemetry gain 1.0", dpc::correct_telemetry(1000, 0, 2048), 1000);
  // (808 - 8) x 2100 = 1,680,000; >> 11 = 820.31, truncated to 820
  check("telemetry offset and gain", dpc::correct_telemetry(808, -8, 2100), 820);
  // (3 - 10) x 2048 = -14336; >>> 11 = -7, clamped to 0
  check("telemetry clamps at 0", dpc::correct_telemetry(3, -10, 2048), 0);
  // (4095 + 100) x 4095 = 17,178,525; >> 11 = 8387, clamped to 4095
  check("telemetry clamps at 4095", dpc::correct_telemetry(4095, 100, 4095), 4095);
  // (5 - 6) x 2049 = -2049; >>> 11 rounds toward minus infinity to -2, clamped to 0
  check("telemetry negative product", dpc::correct_telemetry(5, -6, 2049), 0);

  // Arithmetic shifts round toward minus infinity: -1 >>> 4 = -1, -17 >>> 4 = -2, 17 >>> 4 = 1
  check("shift -1 by 4", dpc::arithmetic_shift(-1, 4), -1);
  check("shift -17 by 4", dpc::arithmetic_shift(-17, 4), -2);
  check("shift 17 by 4", dpc::arithmetic_shift(17, 4), 1);
}

void test_averages() {
  section("running averages");
  const uint64_t one = uint64_t{1} << 20;

  // k = 0: avg + ((3 << 20) - avg) >>> 0 = 3 << 20, the input itself
  check("k = 0 takes the input", static_cast<int64_t>(dpc::average_step(5 * one, 3, 0)), static_cast<int64_t>(3 * one));
  // k = 1: 10 << 20 + ((3 << 20) - (10 << 20)) >>> 1 = 10,485,760 - 3,670,016 = 6,815,744 (6.5 units)
  check("k = 1 with a negative difference", static_cast<int64_t>(dpc::average_step(10 * one, 3, 1)), 6815744);
  // k = 20: difference (99 << 20) - (100 << 20) = -1,048,576; >>> 20 = -1; 104,857,600 - 1 = 104,857,599
  check("k = 20 with a negative difference", static_cast<int64_t>(dpc::average_step(100 * one, 99, 20)), 104857599);
  // k = 20: difference -1 >>> 20 = -1, so the average reaches its input from above exactly
  check("k = 20 reaches the input from above", static_cast<int64_t>(dpc::average_step(3 * one + 1, 3, 20)),
        static_cast<int64_t>(3 * one));
  // k = 20: difference +1 >>> 20 = 0, so from below the average stays 1 fraction unit short
  check("k = 20 stays short from below", static_cast<int64_t>(dpc::average_step(3 * one - 1, 3, 20)),
        static_cast<int64_t>(3 * one - 1));
  // k = 31 acts as 20: same as the k = 20 case above
  check("k above 20 acts as 20", static_cast<int64_t>(dpc::average_step(100 * one, 99, 31)), 104857599);
  // k = 10 from 0 toward 80 W (1,280,000): (1,280,000 << 20) >> 10 = 1,310,720,000, integer part 1250
  check("k = 10 first step", static_cast<int64_t>(dpc::average_step(0, 1280000, 10) >> 20), 1250);
}

void test_pi() {
  section("PI step, anti-windup and caps");
  dpc::Gains gains;

  // Limit 1,000,000, average 1,160,000: (-160,000) >>> 8 = -625; kp 26,843 gives p = -16,776,875
  // ki 1000 gives q = -625,000; I = 200 << 16 = 13,107,200, so icand = 12,482,200
  // o = (-16,776,875 + 12,482,200) >>> 16 = -4,294,675 >>> 16 = -66 (floor of -65.53); out = 0
  gains.kp = 26843;
  gains.ki = 1000;
  gains.err_shift = 8;
  dpc::LoopResult over = dpc::pi_step(1000000, 1160000, gains, 200u << 16);
  check("PI error", over.error, -625);
  check("PI proportional", over.proportional, -16776875);
  check("PI integrator candidate", over.candidate, 12482200);
  check("PI raw output", over.output_raw, -66);
  check("PI clipped output", over.output, 0);
  // Applied 0, o = -66 below it: I = clip(0 x 2^16 - p) = 16,776,875
  check("anti-windup pulls back a clipped loop", dpc::anti_windup(over, 0, 4, 4, 200u << 16, false), 16776875);
  // Held loop keeps 13,107,200
  check("held loop keeps its integrator", dpc::anti_windup(over, 0, 4, 4, 200u << 16, true), 13107200);

  // Limit 1,000,000, average 990,000: 10,000 >>> 8 = 39; kp 1000 gives p = 39,000; ki 5000 gives q = 195,000
  // I = 100 << 16 = 6,553,600, icand = 6,748,600; o = 6,787,600 >>> 16 = 103
  gains.kp = 1000;
  gains.ki = 5000;
  dpc::LoopResult under = dpc::pi_step(1000000, 990000, gains, 100u << 16);
  check("PI error under the limit", under.error, 39);
  check("PI output under the limit", under.output, 103);
  // Cap 100 before the pass, raise_step 4: rise 104, applied 103 equals o and lies below rise, I = icand
  check("binding loop integrates", dpc::anti_windup(under, 103, 104, 4, 100u << 16, false), 6748600);
  // Cap 97 before the pass: rise 101 sets the cap, o = 103 above it and e > 0,
  // target = min(255, 101 + 4) = 105, I = 105 x 65,536 - 39,000 = 6,842,280
  check("rate-limited loop held one step above the cap", dpc::anti_windup(under, 101, 101, 4, 100u << 16, false), 6842280);
  // Cap 99 before the pass: rise 103 sets the cap and equals o, so the loop does not integrate:
  // target = 107, I = 107 x 65,536 - 39,000 = 6,973,352
  check("loop at the rate limit held one step above", dpc::anti_windup(under, 103, 103, 4, 100u << 16, false), 6973352);
  // Same loop with a raise_step of 0: target = applied = 101, I = 101 x 65,536 - 39,000 = 6,580,136
  check("no headroom with a raise step of 0", dpc::anti_windup(under, 101, 101, 0, 100u << 16, false), 6580136);
  // Applied 250 near the top: target = min(255, 254) = 254 with raise_step 4, o = 103 is below 250:
  // pulled up to the applied value, I = 250 x 65,536 - 39,000 = 16,345,000
  check("loop below the cap pulled up to it", dpc::anti_windup(under, 250, 254, 4, 100u << 16, false), 16345000);

  // Limit 1,000,000, average 1,010,000: -10,000 >>> 8 = -40 (floor of -39.06); kp 1000 gives p = -40,000,
  // ki 5000 gives q = -200,000; I = 110 << 16 = 7,208,960, icand = 7,008,960;
  // o = 6,968,960 >>> 16 = 106 (106.34)
  dpc::LoopResult negative = dpc::pi_step(1000000, 1010000, gains, 110u << 16);
  check("PI negative error", negative.error, -40);
  check("PI output with a negative error", negative.output_raw, 106);
  // Applied 100, rise 104: o above applied and e < 0, so target = applied,
  // I = 100 x 65,536 + 40,000 = 6,593,600
  check("negative error pulled back to the cap", dpc::anti_windup(negative, 100, 104, 4, 110u << 16, false), 6593600);
  // Applied 106 set by the rate limit (rise 106): o equals it with e < 0, target = 106,
  // I = 106 x 65,536 + 40,000 = 6,986,816
  check("negative error at the rate limit pulled back to it", dpc::anti_windup(negative, 106, 106, 4, 110u << 16, false),
        6986816);

  // Error clip: (67,108,863 - 0) >>> 0 clips to 32767
  gains.err_shift = 0;
  check("error clips at 32767", dpc::pi_step(67108863, 0, gains, 0).error, 32767);
  // Integrator clip: 16,711,680 + 5000 x 32767 exceeds 2^24 - 1 = 16,777,215
  check("integrator clips at 2^24 - 1", dpc::pi_step(67108863, 0, gains, 255u << 16).candidate, 16777215);
  // Reset integrator with zero gains: o = 16,711,680 >>> 16 = 255
  dpc::Gains zero;
  check("zero gains give no cap", dpc::pi_step(0, 4095, zero, 255u << 16).output, 255);

  // cap = max(floor, min(bound, min(255, cap + raise)))
  // max(16, min(255, 104)) = 104
  check("cap rises by the raise step", dpc::next_cap(100, 255, 4, 16), 104);
  // max(16, min(255, 14)) = 16
  check("cap never below the floor", dpc::next_cap(10, 255, 4, 16), 16);
  // 250 + 10 = 260 in 9 bits, min(255, 260) = 255
  check("raise saturates at 255", dpc::next_cap(250, 255, 10, 0), 255);
  // max(60, min(50, 104)) = 60: the floor wins over a lower bound
  check("floor wins over the bound", dpc::next_cap(100, 50, 4, 60), 60);
  // max(0, min(40, 104)) = 40: a decrease takes effect at once
  check("cap falls at once", dpc::next_cap(100, 40, 4, 0), 40);
}

void test_reset_and_registers() {
  section("reset values and the first access after reset (D1)");
  Bench bench;
  bench.reset();
  check("cycle 0 after reset", static_cast<int64_t>(bench.cycle()), 0);

  // Setup in cycle 0, first access in cycle 1, PREADY high in cycle 2
  Transfer id = bench.access(false, kId);
  check("first transfer completes", id.ready, 1);
  check("PREADY in cycle 2", static_cast<int64_t>(id.ready_cycle), 2);
  check("ID", id.data, 0x44500101);
  check("PREADY low after the transfer", bench.outs().pready, 0);

  // Reset values from the register map
  check("CTRL reset", bench.read(kCtrl), 0x00000F00);
  check("TICK reset", bench.read(kTick), 399);
  check("PROCHOT_MIN reset", bench.read(kProchotMin), 400);
  check("PKG_AVG_K reset (LONG_K 14, SHORT_K 10)", bench.read(kPkgAvgK), 0x00000A0E);
  check("LIM_CTL reset (9, 4, 16)", bench.read(kLimCtl), 0x10040009);
  check("DET_LEVEL1 reset (40, filter 0, hysteresis 10)", bench.read(domain_register(0, kDetLevel1)), 0x0A000028);
  check("DET_LEVEL3 reset (120)", bench.read(domain_register(3, kDetLevel3)), 0x0A000078);
  check("DET_SLOPE reset (40, SPAN_4, off, floor 20)", bench.read(domain_register(1, kDetSlope)), 0x00142028);
  check("THR_TIMING reset (hold 400, release 200)", bench.read(domain_register(2, kThrTiming)), 0x00C80190);
  check("PWR_CTRL reset (timeout 400, k 10)", bench.read(domain_register(0, kPwrCtrl)), 0x000A0190);
  check("LIM_CAPS reset (255, 128, 16)", bench.read(domain_register(0, kLimCaps)), 0x001080FF);
  check("DOM_STATUS reset (cap 255)", bench.read(domain_register(0, kDomStatus)), 0x00FF0000);
  check("outputs idle: cap", bench.outs().cap_value[0], 255);
  check("outputs idle: PROCHOT", bench.outs().prochot_n, 1);

  // NOW reads the time base in the first access cycle: setup in cycle n, read in n + 1
  const uint64_t setup = bench.cycle();
  check("NOW in the first access cycle", bench.read(kNow), static_cast<int64_t>(setup + 1));

  // A write whose setup is cycle 0 takes effect at edge 3
  bench.reset();
  bench.access(true, kCtrl, 0xF01);
  check("enable visible in cycle 3", static_cast<int64_t>(bench.cycle()), 3);
  check("enable set by the first write", bench.model.enabled(), 1);

  // Errors: a gap, an unaligned address and a write to an RO register
  Transfer gap = bench.access(false, 0x02C);
  check("gap gives PSLVERR", gap.error, 1);
  check("refused read returns 0", gap.data, 0);
  check("unaligned address gives PSLVERR", bench.access(false, 0x005).error, 1);
  check("write to ID gives PSLVERR", bench.access(true, kId, 0).error, 1);
  check("read of COMMIT returns 0", bench.read(kCommit), 0);
  check("read of a W1 register is no error", bench.access(false, kLogPop).error, 0);

  // Strobes: lane 0 alone sets THRESHOLD bits 7:0 to 0xFF, 40 = 0x028 keeps bits 11:8 at 0
  bench.write(domain_register(0, kDetLevel1), 0xFFFFFFFF, 0x1);
  check("write with one strobe", bench.read(domain_register(0, kDetLevel1)), 0x0A0000FF);

  // The one-domain build: domain 1's block is not in the map, DOMAIN_MASK keeps bit 0
  Bench single(1);
  single.reset();
  check("one domain: CTRL reset", single.read(kCtrl), 0x00000100);
  check("one domain: domain 0 block", single.access(false, domain_register(0, kDetLevel1)).error, 0);
  check("one domain: domain 1 block refused", single.access(false, domain_register(1, kDetLevel1)).error, 1);

  // Reset in mid-transfer: the write to TICK is abandoned
  bench.reset();
  bench.pins.psel = true;
  bench.pins.pwrite = true;
  bench.pins.paddr = kTick;
  bench.pins.pwdata = 99;
  bench.pins.pstrb = 0xF;
  bench.edge();
  bench.pins.penable = true;
  bench.edge();
  bench.reset();
  check("write abandoned by reset", bench.read(kTick), 399);
  check("transfer after a reset in mid-traffic", bench.access(false, kId).data, 0x44500101);

  // Setup cycle one cycle before cycle 0, while the synchronizer still holds the core: the first
  // access cycle out of reset is cycle 0, so PREADY and PSLVERR are high in cycle 1 with read
  // data 0, and a write has no effect
  for (int write = 0; write < 2; ++write) {
    bench.pins = Pins();
    bench.model.async_reset();
    bench.model.edge(bench.pins);
    bench.pins.rst_n = true;
    bench.model.edge(bench.pins);
    bench.pins.psel = true;
    bench.pins.pwrite = write;
    bench.pins.paddr = write ? kCtrl : kId;
    bench.pins.pwdata = 0xF01;
    bench.pins.pstrb = 0xF;
    bench.model.edge(bench.pins);
    bench.pins.penable = true;
    bench.model.edge(bench.pins);
    const std::string kind = write ? "early write" : "early read";
    check(kind + " completes in cycle 1", static_cast<int64_t>(bench.cycle()), 1);
    check(kind + " PREADY", bench.outs().pready, 1);
    check(kind + " refused", bench.outs().pslverr, 1);
    check(kind + " returns 0", bench.outs().prdata, 0);
    bench.model.edge(bench.pins);
    bench.pins.psel = false;
    bench.pins.penable = false;
    if (write) check("early write has no effect", bench.read(kCtrl), 0x00000F00);
  }
}

void test_time_base() {
  section("time base");
  Bench bench;
  bench.reset();
  // With TICK.DIV at 399, us_tick is high in cycles 400, 800, ...
  bench.run_to(399);
  check("no tick in cycle 399", bench.state().registers.us_tick, 0);
  bench.run_to(400);
  check("tick in cycle 400", bench.state().registers.us_tick, 1);
  bench.run_to(401);
  check("no tick in cycle 401", bench.state().registers.us_tick, 0);
  bench.run_to(800);
  check("tick in cycle 800", bench.state().registers.us_tick, 1);
}

void test_droop_levels() {
  section("deficit, load line, filter and hysteresis");
  Bench bench;
  start(bench);

  // Load line: rll 256 (1 mOhm) with 100 A (code 800) gives a drop of 200 codes
  bench.tel_cur[0] = 800;
  bench.write(domain_register(0, kDetLoadLine), 256u << 16);
  bench.write(kCommit, 0x1);
  bench.sense_volt[0] = 1400;
  bench.run(100);
  // deficit = 1600 - 200 - 1400 = 0
  check("deficit on the load line", bench.model.deficit(0), 0);
  bench.sense_volt[0] = 1350;
  bench.run(10);
  // deficit = 1600 - 200 - 1350 = 50, at or above 40: level 1
  check("deficit below the load line", bench.model.deficit(0), 50);
  check("level 1 tripped", bench.model.detector_level(0), 1);

  // Fast path: a sample at the port in cycle c shows at thr_level_o in cycle c + 4
  start(bench);
  bench.run_to(100);
  bench.sense_volt[0] = 1550;  // deficit 50
  bench.run_to(101);
  bench.sense_volt[0] = 1600;
  bench.run_to(102);
  check("detector level 0 in cycle c + 2", bench.model.detector_level(0), 0);
  bench.run_to(103);
  check("detector level 1 in cycle c + 3", bench.model.detector_level(0), 1);
  check("throttle level 0 in cycle c + 3", bench.outs().thr_level[0], 0);
  bench.run_to(104);
  check("throttle level 1 in cycle c + 4", bench.outs().thr_level[0], 1);
  check("no boost at level 1", bench.outs().vr_boost[0], 0);

  // Filter of three samples (FILTER_M1 2) and hysteresis 10 on level 1
  start(bench);
  bench.write(domain_register(0, kDetLevel1), 0x0A020028);
  bench.write(kCommit, 0x1);
  bench.sense_volt[0] = 1555;  // deficit 45: over 40
  bench.run(2);
  bench.sense_volt[0] = 1600;
  bench.run(10);
  check("two over samples do not trip", bench.model.detector_level(0), 0);
  const uint64_t first = bench.cycle();
  bench.sense_volt[0] = 1555;
  bench.run(3);
  bench.run_to(first + 4);
  // Third over sample at first + 2, level in cycle first + 2 + 3
  check("two cycles before the third sample's level", bench.model.detector_level(0), 0);
  bench.run_to(first + 5);
  check("third over sample trips", bench.model.detector_level(0), 1);
  // 35 is not under 40 - 10 = 30, 29 is
  bench.sense_volt[0] = 1565;
  bench.run(20);
  check("deficit 35 holds the level", bench.model.detector_level(0), 1);
  bench.sense_volt[0] = 1571;
  bench.run(2);
  bench.sense_volt[0] = 1565;
  bench.run(1);
  bench.sense_volt[0] = 1571;
  bench.run(2);
  bench.sense_volt[0] = 1565;
  bench.run(10);
  check("interrupted under samples do not release", bench.model.detector_level(0), 1);
  bench.sense_volt[0] = 1571;
  bench.run(3);
  bench.run(3);
  check("three under samples (29) release", bench.model.detector_level(0), 0);
}

void test_slope() {
  section("slope spans");
  // Steady 1630 (deficit -30), then 1615, 1600, 1585, 1570: deficits -15, 0, 15, 30
  // At 1570 the fall over 1, 2, 4 and 8 samples is 15, 30, 60 and 60; threshold 40, floor 20
  // Only spans 4 and 8 trip, and only at 1570 (at 1585 the deficit 15 is not above the floor 20)
  const int expected[4] = {0, 0, 1, 1};
  for (int span = 0; span < 4; ++span) {
    Bench bench;
    start(bench);
    bench.sense_volt[0] = 1630;
    bench.write(domain_register(0, kDetSlope), 0x00148028u | (static_cast<uint32_t>(span) << 12));
    bench.write(kCommit, 0x1);
    bench.run(20);
    const uint16_t ramp[4] = {1615, 1600, 1585, 1570};
    int level_at_1585 = 0;
    for (int index = 0; index < 4; ++index) {
      bench.sense_volt[0] = ramp[index];
      bench.edge();
      if (index == 3) level_at_1585 = bench.model.detector_level(0);
    }
    bench.run(3);
    check("span " + std::to_string(1 << span) + " no trip before 1570", level_at_1585, 0);
    check("span " + std::to_string(1 << span) + " slope trip", bench.model.detector_level(0), expected[span]);
  }
}

void test_blanking() {
  section("reference-step blanking");
  Bench bench;
  start(bench);
  bench.write(domain_register(0, kDetBlank), (50u << 16) | 20);
  bench.write(kCommit, 0x1);
  bench.run(10);
  // Step of 30 > 20 at the port in cycle c with a deficit of 50 from then on
  const uint64_t step = bench.cycle();
  bench.reference[0] = 1630;
  bench.sense_volt[0] = 1580;
  // Decision cycles c + 2 to c + 51 are blanked; the sample of c + 50 is decided in c + 52,
  // so its level shows in c + 53
  bench.run_to(step + 52);
  check("blanked for blank_time decision cycles", bench.model.detector_level(0), 0);
  bench.run_to(step + 53);
  check("first unblanked sample trips", bench.model.detector_level(0), 1);
}

// A trip and release on domain 0 by single samples
void pulse(Bench& bench, uint16_t volt) {
  bench.sense_volt[0] = volt;
  bench.edge();
  bench.sense_volt[0] = 1600;
}

void test_merge() {
  section("event merge inside and just outside the merge time (D4)");
  for (int outside = 0; outside < 2; ++outside) {
    Bench bench;
    start(bench);
    bench.write(domain_register(0, kDetTiming), (400u << 16) | 100);
    bench.write(kCommit, 0x1);
    bench.run(10);

    // An earlier event to pop between the trips
    pulse(bench, 1550);
    bench.run(200);
    check("earlier event logged", static_cast<int64_t>(bench.model.log().size()), 1);

    // Event A: deficit 50 at c0, release at c0 + 1, so m = c0 + 3
    const uint64_t c0 = bench.cycle();
    pulse(bench, 1550);
    const uint64_t m = c0 + 3;

    // A pop and a commit of a new level 1 threshold while the event is in its merge time
    bench.write(kLogPop, 1);
    bench.write(domain_register(0, kDetLevel1), 0x0A00002A);
    bench.write(kCommit, 0x1);
    check("commit waits for the event", bench.read(kPending) & 1, 1);

    // Re-trip with deficit 90 (level 2) decided in m + 100 (inside) or m + 101 (outside)
    const uint64_t retrip = m + 100 + static_cast<uint64_t>(outside);
    bench.run_to(retrip - 2);
    pulse(bench, 1510);
    bench.run(400);
    const auto& log = bench.model.log();
    if (!outside) {
      // One entry: start c0 + 2; the level is above 0 from c0 + 3 and last in retrip + 1, so the
      // duration is retrip + 1 - (c0 + 3) + 1; peak 2, deepest 90
      check("inside: one entry for the merged event", static_cast<int64_t>(log.size()), 2);
      check("inside: start time", log[1].time_stamp, static_cast<int64_t>(c0 + 2));
      check("inside: duration", log[1].duration, static_cast<int64_t>(retrip + 1 - (c0 + 3) + 1));
      check("inside: peak level", log[1].level, 2);
      check("inside: deepest deficit", log[1].deficit, 90);
      // m2 = retrip + 1; the event closes at the end of m2 + 100, its request is valid in
      // m2 + 101 and the log holds it from m2 + 102
      check("inside: entry written after the merge time", static_cast<int64_t>(log[1].cycle), static_cast<int64_t>(retrip + 1 + 100 + 2));
    } else {
      // Event A closes at the end of m + 100 with duration 1, the re-trip opens event B
      check("outside: two entries", static_cast<int64_t>(log.size()), 3);
      check("outside: first event duration", log[1].duration, 1);
      check("outside: first event peak", log[1].level, 1);
      check("outside: first event deepest", log[1].deficit, 50);
      check("outside: second event start", log[2].time_stamp, static_cast<int64_t>(retrip));
      check("outside: second event peak", log[2].level, 2);
    }
    check("commit applied after the close", bench.read(kPending) & 1, 0);
    check("log holds the remaining entries", bench.read(kLogStatus) & 0x1F, outside ? 2 : 1);
  }
}

void test_hold_release_prochot() {
  section("hold, one-level release and PROCHOT minimum time");
  Bench bench;
  start(bench);
  bench.run(10);

  // Deficit 130 at c: levels 1 to 3 trip in decision c + 2, all release in c + 3
  const uint64_t c = bench.cycle();
  pulse(bench, 1470);
  bench.run_to(c + 4);
  check("throttle level 3 in c + 4", bench.outs().thr_level[0], 3);
  check("boost at level 3", bench.outs().vr_boost[0], 1);
  check("PROCHOT asserted in c + 4", bench.outs().prochot_n, 0);
  bench.run_to(c + 5);
  check("boost follows the level without hold", bench.outs().vr_boost[0], 0);

  // Last request at n0 = c + 3; H = 400, P = 200: level 3 up to n0 + 600, 2 from n0 + 601
  const uint64_t n0 = c + 3;
  bench.run_to(n0 + 600);
  check("level held for H + P", bench.outs().thr_level[0], 3);
  bench.run_to(n0 + 601);
  check("one level down after H + P", bench.outs().thr_level[0], 2);
  bench.run_to(n0 + 800);
  check("level 2 for P cycles", bench.outs().thr_level[0], 2);
  bench.run_to(n0 + 801);
  check("next level down after P", bench.outs().thr_level[0], 1);
  bench.run_to(n0 + 1001);
  check("level 0 after 2 P more", bench.outs().thr_level[0], 0);

  // PROCHOT from the request of decision cycle c + 3 (D = 3) lasts 400 cycles: c + 4 to c + 403
  Bench again;
  start(again);
  again.run(10);
  const uint64_t c2 = again.cycle();
  pulse(again, 1470);
  again.run_to(c2 + 100);
  check("STATUS.PROCHOT while asserted", again.read(kStatus) & 1, 1);
  again.run_to(c2 + 403);
  check("PROCHOT held for prochot_min", again.outs().prochot_n, 0);
  again.run_to(c2 + 404);
  check("PROCHOT released after prochot_min", again.outs().prochot_n, 1);
  check("trip counter of level 3", again.read(domain_register(0, kDomTrips1 + 8)), 1);

  // Forced level: THR_FORCE 2 ending at edge n raises the output in cycle n + 1
  again.run(2000);
  again.write(domain_register(1, kThrForce), 2);
  const uint64_t forced = again.cycle();
  check("force level not yet at the port", again.outs().thr_level[1], 0);
  again.run_to(forced + 1);
  check("force level at the port in the next cycle", again.outs().thr_level[1], 2);
}

void test_telemetry() {
  section("telemetry correction, V x I and the current trip");
  Bench bench;
  start(bench);
  bench.tel_on[0] = false;
  bench.write(domain_register(0, kPwrCurCorr), (2100u << 16) | (0x3FF & static_cast<uint32_t>(-8)));
  bench.write(domain_register(0, kPwrPeak), 819);
  bench.run(100);

  // One sample at s: raw 1600 V and 808 A codes
  bench.tel_volt[0] = 1600;
  bench.tel_cur[0] = 808;
  bench.before_edge = [](Bench& self) { self.pins.tel_valid[0] = self.cycle() == 200; };
  bench.run_to(202);
  check("current not yet corrected in s + 2", bench.state().power.domain[0].current, 0);
  bench.run_to(203);
  // (808 - 8) x 2100 >> 11 = 820
  check("corrected current in s + 3", bench.state().power.domain[0].current, 820);
  check("power not yet in s + 3", bench.state().power.domain[0].power, 0);
  bench.run_to(204);
  // 1600 x 820 = 1,312,000 units of 62.5 uW (82 W)
  check("V x I in s + 4", bench.state().power.domain[0].power, 1312000);
  check("current trip in s + 4 (820 > 819)", bench.state().power.domain[0].cur_trip, 1);
  check("throttle not yet in s + 4", bench.outs().thr_level[0], 0);
  bench.run_to(205);
  check("throttle at the trip level in s + 5", bench.outs().thr_level[0], 2);
  check("PROCHOT on the current trip", bench.outs().prochot_n, 0);
  bench.before_edge = nullptr;
  bench.tel_on[0] = true;
  check("DOM_METER", bench.read(domain_register(0, kDomMeter)), 1600 | (820 << 16));
  check("DOM_POWER", bench.read(domain_register(0, kDomPower)), 1312000);
  const auto& log = bench.model.log();
  check("current trip logged", log.empty() ? 0 : log[0].cause, dpc::kCauseDomCurrent);
  check("current trip time stamp s + 4", log.empty() ? 0 : log[0].time_stamp, 204);
}

struct PowerStep {
  int ticks;
  uint16_t volt[4];
  uint16_t current[4];
};

void set_power(Bench& bench, const PowerStep& step) {
  for (int domain = 0; domain < 4; ++domain) {
    bench.tel_volt[domain] = step.volt[domain];
    bench.tel_cur[domain] = step.current[domain];
  }
}

void wait_tick(Bench& bench) {
  do {
    bench.edge();
  } while (!bench.state().registers.us_tick);
}

// Run each step's power for its number of ticks, changing the telemetry just after a tick so
// that every tick sees settled power, then leave the power of next on the ports
void accumulate(Bench& bench, const std::vector<PowerStep>& steps, const PowerStep& next) {
  const PowerStep zero = {0, {0, 0, 0, 0}, {0, 0, 0, 0}};
  bench.plant_defaults();
  bench.reset();
  set_power(bench, zero);
  bench.tel_period = 4;
  bench.write(kTick, 99);
  bench.write(kPkgAvgK, 0x0000);
  bench.write(kCtrl, 0xF01);
  wait_tick(bench);
  for (const PowerStep& step : steps) {
    set_power(bench, step);
    for (int tick = 0; tick < step.ticks; ++tick) wait_tick(bench);
  }
  set_power(bench, next);
  bench.run(30);
}

void test_energy() {
  section("energy carry into the high word (D5)");
  // Full scale on four domains is 4 x 4095 x 4095 = 67,076,100 per tick, and 512 ticks give
  // 34,342,963,200. One tick of 4095 x 4095 + 2047 x 1 = 16,771,072 more gives
  // 34,359,734,272 = 0x0000_0007_FFFF_F000. The next tick adds 2000 x 1600 = 3,200,000.
  const std::vector<PowerStep> steps = {
      {512, {4095, 4095, 4095, 4095}, {4095, 4095, 4095, 4095}},
      {1, {4095, 2047, 0, 0}, {4095, 1, 0, 0}},
  };
  const PowerStep last = {1, {2000, 0, 0, 0}, {1600, 0, 0, 0}};

  // Reads of ENERGY_LO then ENERGY_HI with the low read's first access cycle in every cycle from
  // t + 9 to t + 15 around the tick t: copies change in t + N + 8 = t + 12
  for (uint64_t first_access = 9; first_access <= 15; ++first_access) {
    Bench bench;
    accumulate(bench, steps, last);
    const std::string at = " (first access t + " + std::to_string(first_access) + ")";
    if (first_access == 9) {
      check("energy before the carry", static_cast<int64_t>(bench.model.energy()), 0x00000007FFFFF000LL);
      check("PKG_POWER of that update", bench.read(kPkgPower), 16771072);
      check("long average with k = 0 is the input", bench.read(kPkgLongAvg), 16771072);
    }
    wait_tick(bench);
    const uint64_t tick = bench.cycle();
    bench.run_to(tick + first_access - 1);
    const uint32_t low = bench.read(kEnergyLo);
    const uint32_t high = bench.read(kEnergyHi);
    // 0x0000_0007_FFFF_F000 + 3,200,000 = 0x0000_0008_0030_C400
    const bool after = first_access >= 12;
    check("ENERGY_LO" + at, low, after ? 0x0030C400 : 0xFFFFF000);
    check("ENERGY_HI" + at, high, after ? 8 : 7);
    if (first_access == 15) check("energy after the carry", static_cast<int64_t>(bench.model.energy()), 0x000000080030C400LL);
  }
}

void test_clear_during_update() {
  section("mask pulse and enable clear during an average update");
  Bench bench;
  bench.reset();
  bench.tel_period = 4;
  bench.write(kTick, 99);
  bench.write(domain_register(0, kPwrCtrl), 400);
  bench.write(domain_register(1, kPwrCtrl), (1u << 16) | 400);
  bench.write(domain_register(2, kPwrCtrl), 400);
  bench.write(kCtrl, 0xF01);
  for (int tick = 0; tick < 40; ++tick) wait_tick(bench);

  // Every domain at 1600 x 100. Domains 0 and 2 have k = 0, so their copies are the current, 100. Domain 1 has
  // k = 1: the difference to 100 << 20 goes 104,857,600, 52,428,800, ... 100, 50, 25, 13, 7, 4, 2, 1
  // and stays at 1, so the average settles at 104,857,599 and its integer part is 99
  check("domain 0 copy before the pulse", bench.state().power.domain[0].current_average_copy, 100);
  check("domain 1 copy before the pulse", bench.state().power.domain[1].current_average_copy, 99);
  check("domain 2 copy before the pulse", bench.state().power.domain[2].current_average_copy, 100);

  // New currents of 200 on domain 0 and 300 on domain 2, settled well before the next tick
  bench.tel_cur[0] = 200;
  bench.tel_cur[2] = 300;

  // Mask domain 1 in cycles t + 5 to t + 7 of the update of tick t, inside its job (job 4, stages in
  // t + 5 to t + 8). CTRL written with its setup in t + 2 takes effect in t + 5, and the second
  // write, set up in t + 5, in t + 8
  const uint64_t tick = bench.cycle() + 100;
  bench.run_to(tick);
  const uint64_t energy = bench.model.energy();
  bench.run_to(tick + 2);
  bench.write(kCtrl, 0xD01);
  check("domain 1 live in t + 5", static_cast<int64_t>(bench.state().power.domain[1].current_average), 104857599);
  bench.write(kCtrl, 0xF01);
  check("domain 1 cleared in t + 8", static_cast<int64_t>(bench.state().power.domain[1].current_average), 0);
  check("domain 1 copy reads 0 after its clear", bench.state().power.domain[1].current_average_copy, 0);

  // Copies in t + N + 8 = t + 12. Domain 1's job was dropped by the clear, so its average stays at 0
  // instead of the 104,857,599 + ((100 << 20) - 104,857,599) >>> 1 = 104,857,599 of its job.
  // Domains 0 and 2 take their new currents (k = 0), and the package job adds
  // 1600 x (200 + 100 + 300 + 100) = 1,120,000 to the energy
  bench.run_to(tick + 11);
  check("no copies in t + 11", bench.state().power.averages_done, 0);
  bench.run_to(tick + 12);
  check("copies in t + 12 after the pulse", bench.state().power.averages_done, 1);
  check("domain 1 average not written", static_cast<int64_t>(bench.state().power.domain[1].current_average), 0);
  check("domain 1 copy stays 0", bench.state().power.domain[1].current_average_copy, 0);
  check("domain 0 copy written as usual", bench.state().power.domain[0].current_average_copy, 200);
  check("domain 2 copy written as usual", bench.state().power.domain[2].current_average_copy, 300);
  check("energy of the update", static_cast<int64_t>(bench.model.energy() - energy), 1120000);

  // Next update: domain 1 restarts from 0, 0 + ((100 << 20) - 0) >>> 1 = 50 << 20, copy 50
  bench.run_to(tick + 112);
  check("next update after the pulse", bench.state().power.averages_done, 1);
  check("domain 1 restarts from the cleared average", bench.state().power.domain[1].current_average_copy, 50);

  // Enable low in cycles t2 + 4 to t2 + 6 abandons the update of tick t2: no done pulse at all
  const uint64_t second = tick + 200;
  bench.run_to(second + 1);
  bench.write(kCtrl, 0xF00);
  bench.write(kCtrl, 0xF01);
  int done = 0;
  while (bench.cycle() < second + 40) {
    done += bench.state().power.averages_done;
    bench.edge();
  }
  check("abandoned update gives no done pulse", done, 0);
  check("energy cleared by the enable", static_cast<int64_t>(bench.model.energy()), 0);

  // The first tick after the enable returns starts a new update, which adds the 1,120,000 of
  // the package power visible in its tick cycle
  wait_tick(bench);
  const uint64_t third = bench.cycle();
  check("package power at the new tick", bench.model.package_power(), 1120000);
  bench.run_to(third + 12);
  check("new update after the enable returns", bench.state().power.averages_done, 1);
  check("energy of the new update", static_cast<int64_t>(bench.model.energy()), 1120000);
  check("PKG_POWER of the new update", bench.read(kPkgPower), 1120000);
}

void test_stale() {
  section("stale domain: load line, fail-safe cap, stale power and held loops (D2, D3)");
  Bench bench;
  bench.reset();
  // Load line 1 mOhm with a stale current of 40 A (code 320); stale power 5000; timeout 100
  bench.write(domain_register(0, kDetLoadLine), 256u << 16);
  bench.write(domain_register(0, kDetStale), (64u << 16) | 320);
  bench.write(kCommit, 0x1);
  bench.write(domain_register(0, kPwrStale), 5000);
  bench.write(domain_register(0, kPwrCtrl), (10u << 16) | 100);
  bench.write(kLimCtl, 0x10040000);
  bench.write(kCommit, 1u << 24);
  bench.tel_cur[0] = 1200;  // 150 A: drop 300
  bench.tel_volt[0] = 1600;
  bench.sense_volt[0] = 1300;
  bench.write(kCtrl, 0xF01);
  bench.run(1000);
  // deficit = 1600 - 300 - 1300 = 0
  check("deficit with live telemetry", bench.model.deficit(0), 0);
  check("not stale", bench.model.telemetry_stale(0), 0);

  // Telemetry stops; the current falls, so the sense voltage rises to 1520
  bench.tel_on[0] = false;
  bench.sense_volt[0] = 1520;
  bench.run(200);
  check("stale after the timeout", bench.model.telemetry_stale(0), 1);
  // drop = (256 x 320) >> 10 = 80; deficit = 1600 - 80 - 1520 = 0 (a frozen 150 A would give -220)
  check("stale current in the load line (D3)", bench.model.deficit(0), 0);
  // Stale level 1 is the only request
  check("throttle at the stale level", bench.outs().thr_level[0], 1);
  // Package power: stale power 5000 plus three domains at 1600 x 100 = 160,000 each
  check("stale power in the package sum (D2)", bench.model.package_power(), 5000 + 3 * 160000);

  // Fail-safe cap 128 joins at the next pass; integrators are held while stale
  const int64_t current_loop = bench.model.integrator(2);
  const int64_t package_loop = bench.model.integrator(0);
  bench.run(2000);
  check("fail-safe cap while stale", bench.outs().cap_value[0], 128);
  check("other domains keep no cap", bench.outs().cap_value[1], 255);
  check("current loop integrator held", bench.model.integrator(2), current_loop);
  check("package loop integrator held", bench.model.integrator(0), package_loop);

  // Telemetry returns: one lost and one returned entry for domain 0
  bench.tel_on[0] = true;
  bench.run(100);
  check("stale cleared", bench.model.telemetry_stale(0), 0);
  const auto& log = bench.model.log();
  int lost = 0;
  int returned = 0;
  for (const auto& record : log) {
    if (record.cause == dpc::kCauseTelemLost && record.domain == 0) ++lost;
    if (record.cause == dpc::kCauseTelemReturned && record.domain == 0) ++returned;
  }
  check("one telemetry-lost entry", lost, 1);
  check("one telemetry-returned entry", returned, 1);
}

void test_caps() {
  section("cap timing and the rate-limited raise");
  Bench bench;
  bench.reset();
  // Control tick at every average update; sw_max 100 committed while disabled
  bench.write(kLimCtl, 0x10040000);
  bench.write(kCommit, 1u << 24);
  bench.write(domain_register(0, kLimCaps), 0x00108064);
  bench.write(domain_register(0, kLimCurGains), 0xFFFF0000);
  bench.write(kCommit, 1u << 16);
  bench.write(kCtrl, 0xF01);
  while (!bench.state().registers.us_tick) bench.edge();
  const uint64_t tick = bench.cycle();
  // Copies at t + 12, control tick T = t + 13, caps at T + C + 6 = t + 25
  bench.run_to(tick + 24);
  check("cap unchanged in t + 24", bench.outs().cap_value[0], 255);
  bench.run_to(tick + 25);
  check("cap falls to sw_max in t + 25", bench.outs().cap_value[0], 100);
  check("cap update strobe", bench.outs().cap_update[0], 1);
  bench.run_to(tick + 26);
  check("strobe for one cycle", bench.outs().cap_update[0], 0);

  // Package loops: e clips to 32,767 (limit at its maximum), p = 256 x 32,767 = 8,388,352,
  // icand = 16,711,680 + 16 x 32,767 clips to 16,777,215 and o = 25,165,567 >>> 16 = 383, not 255,
  // so the loop is pulled back to
  // its applied value, the package cap 255, and not to domain 0's cap of 100:
  // I = 255 x 65,536 - 8,388,352 = 8,323,328 (loop 0 written in t + 25, loop 1 in t + 26)
  check("long loop pulled back to the package cap", bench.model.integrator(0), 8323328);
  bench.run_to(tick + 27);
  check("short loop pulled back to the package cap", bench.model.integrator(1), 8323328);

  // sw_max back to 255: the current loop was pulled back to 100, but with ki 65,535 and an error of
  // about 4000 its integrator saturates in one pass, so the cap rises by raise_step 4 per control tick
  bench.write(domain_register(0, kLimCaps), 0x001080FF);
  bench.write(kCommit, 1u << 16);
  while (bench.outs().cap_value[0] == 100) bench.edge();
  check("cap rises by 4", bench.outs().cap_value[0], 104);
  bench.edge();
  while (!bench.outs().cap_update[0]) bench.edge();
  check("cap rises by 4 again", bench.outs().cap_value[0], 108);
}

// Domain 0's loop with the given gains and limit, sw_max 100, a control tick at every update
void start_current_loop(Bench& bench, uint32_t limit, uint32_t gains) {
  bench.reset();
  bench.write(domain_register(0, kPwrCtrl), 400);
  bench.write(domain_register(0, 0x80), limit);
  bench.write(domain_register(0, kLimCurGains), gains);
  bench.write(domain_register(0, kLimCaps), 0x00108064);
  bench.write(kCommit, 1u << 16);
  bench.write(kLimCtl, 0x10040000);
  bench.write(kCommit, 1u << 24);
  bench.write(kCtrl, 0xF01);
}

// Wait for the next update's pass and check the cap in t + 25 and loop 2's integrator in t + 28
void check_pass(Bench& bench, const std::string& name, int64_t cap, int64_t integrator) {
  wait_tick(bench);
  const uint64_t tick = bench.cycle();
  bench.run_to(tick + 25);
  check(name + " cap", bench.outs().cap_value[0], cap);
  bench.run_to(tick + 28);
  check(name + " integrator", bench.model.integrator(2), integrator);
}

void test_released_cap() {
  section("released cap climbs by raise_step per control tick");
  Bench bench;

  // kp = ki = 0, limit 4095 against an average of 100: e = 3995 > 0, and only the
  // anti-windup moves the integrator, so o = I >> 16
  start_current_loop(bench, 4095, 0);

  // Pass 1: o = 255, cap = max(16, min(255, 255, 100, rise 255)) = 100; o above the cap with e > 0,
  // target = 104, I = 104 x 65,536 = 6,815,744
  check_pass(bench, "sw_max pass 1", 100, 6815744);
  // Pass 2: o = 104, cap = min(104, 100, rise 104) = 100, again pulled to 104 x 65,536
  check_pass(bench, "sw_max pass 2", 100, 6815744);

  // sw_max 255 from the next control tick. Each pass: o = c + 4 where c is the cap before it,
  // rise = c + 4 sets the cap, o equals it but not below rise, so I = (c + 8) x 65,536
  bench.write(domain_register(0, kLimCaps), 0x001080FF);
  bench.write(kCommit, 1u << 16);
  for (int step = 1; step <= 4; ++step) {
    const int64_t cap = 100 + 4 * step;
    check_pass(bench, "released pass " + std::to_string(step), cap, (cap + 4) << 16);
  }
}

void test_negative_error() {
  section("loop with a negative error pulled back to its cap");
  Bench bench;

  // Limit 50 against an average of 100 (k = 0): e = -50, kp = 2000 gives p = -100,000, ki = 1000 gives
  // q = -50,000
  start_current_loop(bench, 50, (1000u << 16) | 2000);

  // Pass 1: icand = 16,711,680 - 50,000 = 16,661,680, o = 16,561,680 >>> 16 = 252, cap = 100 from
  // sw_max. o is above the cap with e < 0, so target = 100: I = 100 x 65,536 + 100,000 = 6,653,600
  check_pass(bench, "negative pass 1", 100, 6653600);
  // Pass 2: icand = 6,603,600, o = 6,503,600 >>> 16 = 99, cap = min(99, 100, rise 104) = 99.
  // o equals the cap below its rate limit, so the loop integrates: I = 6,603,600
  check_pass(bench, "negative pass 2", 99, 6603600);
  // Pass 3: icand = 6,553,600, o = 6,453,600 >>> 16 = 98, cap 98, I = 6,553,600
  check_pass(bench, "negative pass 3", 98, 6553600);
}

void test_log() {
  section("log order, drops and the interrupt");
  Bench bench;
  bench.reset();
  // Telemetry timeout 20 on every domain, interrupt on drops
  for (int domain = 0; domain < 4; ++domain) bench.write(domain_register(domain, kPwrCtrl), (10u << 16) | 20);
  bench.write(kIrqEnable, 0x2);
  bench.write(kCtrl, 0xF01);
  bench.run(100);

  // All four domains stop together: requests from sources 3, 10, 17 and 24 in one cycle
  for (int domain = 0; domain < 4; ++domain) bench.tel_on[domain] = false;
  bench.run(100);
  const auto& log = bench.model.log();
  check("four entries", static_cast<int64_t>(log.size()), 4);
  for (int index = 0; index < 4 && index < static_cast<int>(log.size()); ++index) {
    check("entry " + std::to_string(index) + " in domain order", log[index].domain, index);
    check("entry " + std::to_string(index) + " same cycle", static_cast<int64_t>(log[index].cycle), static_cast<int64_t>(log[0].cycle));
  }

  // Three more outages: 4 returned + 4 lost each; 4 + 8 = 12 fit, 4 more fill the log, the rest drop
  for (int outage = 0; outage < 3; ++outage) {
    for (int domain = 0; domain < 4; ++domain) bench.tel_on[domain] = true;
    bench.run(100);
    for (int domain = 0; domain < 4; ++domain) bench.tel_on[domain] = false;
    bench.run(100);
  }
  // Requests: 4 + 3 x 8 = 28; written 16, dropped 12
  check("entries written", static_cast<int64_t>(log.size()), 16);
  check("LOG_STATUS count 16 and 12 drops", bench.read(kLogStatus), 16 | (12 << 16));
  check("interrupt on drops", bench.outs().irq, 1);
  check("IRQ_STATUS both bits", bench.read(kIrqStatus), 3);

  // Head entry: domain 0 telemetry lost
  const uint32_t info = bench.read(kLogInfo);
  check("head cause", info & 0xF, dpc::kCauseTelemLost);
  check("head valid", info >> 31, 1);
  check("head time stamp", bench.read(kLogTime), static_cast<int64_t>(log[0].time_stamp));

  // Pop, clear the status, disable the drop interrupt
  bench.write(kLogPop, 1);
  check("count after a pop", bench.read(kLogStatus) & 0x1F, 15);
  bench.write(kIrqStatus, 0x3);
  check("status cleared", bench.read(kIrqStatus), 0);
  check("interrupt low", bench.outs().irq, 0);
}

void test_sense_health() {
  section("sense lost and stuck");
  Bench bench;
  start(bench);
  bench.run(10);

  // Last sample at the port in c, none after: with T = 400, lost from c + T + 2
  const uint64_t c = bench.cycle();
  bench.edge();
  bench.sense_on[0] = false;
  bench.run_to(c + 401);
  check("not lost in c + T + 1", bench.model.sense_lost(0), 0);
  bench.run_to(c + 402);
  check("lost in c + T + 2", bench.model.sense_lost(0), 1);
  check("throttle not yet at the blind level", bench.outs().thr_level[0], 0);
  bench.run_to(c + 403);
  check("blind level 2 one cycle later", bench.outs().thr_level[0], 2);
  check("sense-lost entry", bench.model.log().empty() ? 0 : bench.model.log()[0].cause, dpc::kCauseSenseLost);
  check("sense-lost time stamp c + T + 2", bench.model.log().empty() ? 0 : bench.model.log()[0].time_stamp,
        static_cast<int64_t>(c + 402));

  // A sample in v releases the mark from v + 2
  const uint64_t v = bench.cycle();
  bench.sense_on[0] = true;
  bench.run_to(v + 1);
  check("still lost in v + 1", bench.model.sense_lost(0), 1);
  bench.run_to(v + 2);
  check("released in v + 2", bench.model.sense_lost(0), 0);

  // Stuck at 4095: the 64th rail sample (port cycle s + 63) sets the mark from s + 65
  start(bench);
  bench.run(10);
  const uint64_t stuck = bench.cycle();
  bench.sense_volt[0] = 4095;
  bench.run_to(stuck + 64);
  check("not stuck after 63 judged samples", bench.state().sense[0].stuck, 0);
  bench.run_to(stuck + 65);
  check("stuck after 64 rail samples", bench.state().sense[0].stuck, 1);
  bench.run_to(stuck + 66);
  check("blind level while stuck", bench.outs().thr_level[0], 2);
  check("sense-stuck entry", bench.model.log().empty() ? 0 : bench.model.log()[0].cause, dpc::kCauseSenseStuck);
  check("sense-stuck time stamp", bench.model.log().empty() ? 0 : bench.model.log()[0].time_stamp, static_cast<int64_t>(stuck + 65));
  check("detector held at 0", bench.model.detector_level(0), 0);
}

void test_floor() {
  section("floor detection and its PROCHOT request");
  Bench bench;
  bench.reset();
  // Domain 0: current limit 50 under an average of 100 (k = 0), kp = ki = 65,535, floor 16
  // Control tick at every update, floor after 2 qualifying passes
  bench.write(domain_register(0, kPwrCtrl), 400);
  bench.write(domain_register(0, 0x80), 50);
  bench.write(domain_register(0, kLimCurGains), 0xFFFFFFFF);
  bench.write(kCommit, 1u << 16);
  bench.write(kLimCtl, 0x02040000);
  bench.write(kCommit, 1u << 24);
  bench.write(kCtrl, 0xF01);

  // e = 50 - 100 = -50, p = q = 65,535 x -50 = -3,276,750, I starts at 255 << 16 = 16,711,680
  // pass 1: icand 13,434,930, o = 10,158,180 >>> 16 = 155, applied 155, I = icand
  // pass 2: icand 10,158,180, o = 6,881,430 >>> 16 = 105
  // pass 3: icand 6,881,430, o = 3,604,680 >>> 16 = 55
  // pass 4: icand 3,604,680, o = 327,930 >>> 16 = 5, cap = max(16, 5) = 16, I = 16 x 65,536 + 3,276,750 = 4,325,326
  // pass 5: icand 1,048,576, o = -2,228,174 >>> 16 = -34, cap stays 16: second qualifying pass
  const int caps[5] = {155, 105, 55, 16, 16};
  for (int pass = 0; pass < 5; ++pass) {
    wait_tick(bench);
    const uint64_t tick = bench.cycle();
    bench.run_to(tick + 25);
    check("pass " + std::to_string(pass + 1) + " cap", bench.outs().cap_value[0], caps[pass]);
    check("pass " + std::to_string(pass + 1) + " strobe", bench.outs().cap_update[0], pass < 4 ? 1 : 0);
    check("pass " + std::to_string(pass + 1) + " other domains", bench.outs().cap_value[1], 255);
    if (pass == 3) {
      // Loop 2 writes its integrator in T + C + 6 + 2 = t + 27, visible in t + 28
      bench.run_to(tick + 27);
      check("integrator not yet written in t + 27", bench.model.integrator(2), 6881430);
      bench.run_to(tick + 28);
      check("integrator pulled back at the floor", bench.model.integrator(2), 4325326);
    }
    if (pass == 4) {
      check("floor request with the cap", bench.state().limiter.floor[0], 1);
      check("PROCHOT not yet", bench.outs().prochot_n, 1);
      bench.run_to(tick + 26);
      check("PROCHOT from the floor request", bench.outs().prochot_n, 0);
      const auto& log = bench.model.log();
      check("floor entry", log.empty() ? 0 : log.back().cause, dpc::kCauseCapFloor);
      check("floor entry time stamp t + 25", log.empty() ? 0 : log.back().time_stamp, static_cast<int64_t>(tick + 25));
    } else {
      check("no floor request yet", bench.state().limiter.floor[0], 0);
    }
  }
}

void test_forced_close_and_enable() {
  section("forced commit closes an event, and the enable clears the outputs");
  Bench bench;
  start(bench);
  bench.run(10);

  // Trip at c (deficit 50), release at c + 1: m = c + 3, merge time 400
  const uint64_t c = bench.cycle();
  pulse(bench, 1550);
  bench.run_to(c + 20);
  check("event open in its merge time", bench.state().droop[0].open, 1);

  // FORCE_COMMIT ending at edge n closes the event at edge n + 1, its request is valid in n + 1
  bench.write(kForceCommit, 0x1);
  const uint64_t n = bench.cycle();
  bench.run_to(n + 1);
  check("closed by the forced commit", bench.state().droop[0].open, 0);
  bench.run_to(n + 2);
  const auto& log = bench.model.log();
  check("one entry at the forced close", static_cast<int64_t>(log.size()), 1);
  check("entry written at n + 2", log.empty() ? 0 : static_cast<int64_t>(log[0].cycle), static_cast<int64_t>(n + 2));
  // The level was above 0 only in c + 3
  check("duration of the closed event", log.empty() ? 0 : log[0].duration, 1);
  check("start time of the closed event", log.empty() ? 0 : log[0].time_stamp, static_cast<int64_t>(c + 2));
  check("LOG_DURATION of the head", bench.read(kLogDuration), 1);

  // A force level, then the enable cleared at edge n2: outputs idle from n2 + 1
  bench.write(domain_register(2, kThrForce), 3);
  bench.run(5);
  check("forced level 3", bench.outs().thr_level[2], 3);
  bench.write(kCtrl, 0xF00);
  const uint64_t n2 = bench.cycle();
  check("level still 3 in n2", bench.outs().thr_level[2], 3);
  bench.run_to(n2 + 1);
  check("level 0 in n2 + 1", bench.outs().thr_level[2], 0);
  check("log kept while disabled", bench.read(kLogStatus) & 0x1F, 1);
}

}  // namespace

int main() {
  test_arithmetic();
  test_averages();
  test_pi();
  test_reset_and_registers();
  test_time_base();
  test_droop_levels();
  test_slope();
  test_blanking();
  test_merge();
  test_hold_release_prochot();
  test_telemetry();
  test_energy();
  test_clear_during_update();
  test_stale();
  test_caps();
  test_released_cap();
  test_negative_error();
  test_log();
  test_sense_health();
  test_floor();
  test_forced_close_and_enable();

  std::printf("selftest: %d checks, %d misses\n", checks, failures);
  if (failures) {
    std::printf("TEST FAILED %d of %d checks\n", failures, checks);
    return 1;
  }
  std::printf("TEST PASSED\n");
  return 0;
}
