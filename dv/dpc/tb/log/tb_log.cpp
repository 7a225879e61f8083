// Event log unit testbench

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <string>
#include <vector>

#include "Vmrt_dpc_log.h"
#include "port_bits.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

using mrt::dpc::tb::get_bits;
using mrt::dpc::tb::put_bits;
using mrt::dpc::tb::Random;

#ifndef MRT_NUM_DOMAINS
#define MRT_NUM_DOMAINS 4
#endif
constexpr int kDomains = MRT_NUM_DOMAINS;
constexpr int kSources = kDomains * 7 + 1;
constexpr int kDepth = 16;
constexpr unsigned kReqBits = 79;
constexpr unsigned kDropMax = 65535;

// Causes of the sources of one domain, by index within the domain
constexpr unsigned kDomainCause[7] = {1, 5, 6, 7, 8, 3, 4};
constexpr unsigned kPkgPowerCause = 2;

struct Entry {
  uint64_t time_stamp = 0;
  uint64_t duration = 0;
  uint64_t cause = 0;
  uint64_t domain = 0;
  uint64_t level = 0;
  uint64_t deficit = 0;

  bool operator==(const Entry& other) const {
    return time_stamp == other.time_stamp && duration == other.duration && cause == other.cause &&
           domain == other.domain && level == other.level && deficit == other.deficit;
  }
};

std::string describe(const Entry& e) {
  char text[160];
  std::snprintf(text, sizeof text, "time %llu duration %llu cause %llu domain %llu level %llu deficit %llu",
                (unsigned long long)e.time_stamp, (unsigned long long)e.duration, (unsigned long long)e.cause,
                (unsigned long long)e.domain, (unsigned long long)e.level, (unsigned long long)e.deficit);
  return text;
}

// Write one request into the packed request port, entry fields lowest first
void put_request(Vmrt_dpc_log& dut, int source, bool valid, const Entry& e) {
  const unsigned lsb = static_cast<unsigned>(source) * kReqBits;
  put_bits(dut.all_log_req_i, lsb + 0, 14, e.deficit);
  put_bits(dut.all_log_req_i, lsb + 14, 2, e.level);
  put_bits(dut.all_log_req_i, lsb + 16, 2, e.domain);
  put_bits(dut.all_log_req_i, lsb + 18, 4, e.cause);
  put_bits(dut.all_log_req_i, lsb + 22, 24, e.duration);
  put_bits(dut.all_log_req_i, lsb + 46, 32, e.time_stamp);
  put_bits(dut.all_log_req_i, lsb + 78, 1, valid ? 1 : 0);
}

Entry get_head(const Vmrt_dpc_log& dut) {
  Entry e;
  e.deficit = get_bits(dut.log_regs_head_o, 0, 14);
  e.level = get_bits(dut.log_regs_head_o, 14, 2);
  e.domain = get_bits(dut.log_regs_head_o, 16, 2);
  e.cause = get_bits(dut.log_regs_head_o, 18, 4);
  e.duration = get_bits(dut.log_regs_head_o, 22, 24);
  e.time_stamp = get_bits(dut.log_regs_head_o, 46, 32);
  return e;
}

// Reference of the log as its section describes it
struct LogModel {
  std::deque<Entry> fifo;
  unsigned drops = 0;
  bool pushed = false;
  bool dropped = false;

  void reset() {
    fifo.clear();
    drops = 0;
    pushed = false;
    dropped = false;
  }

  void step(const std::vector<Entry>& requests, bool pop) {
    if (pop && !fifo.empty()) fifo.pop_front();
    unsigned written = 0;
    unsigned lost = 0;
    for (const Entry& e : requests) {
      if (fifo.size() < static_cast<size_t>(kDepth)) {
        fifo.push_back(e);
        ++written;
      } else {
        ++lost;
      }
    }
    drops = std::min(kDropMax, drops + lost);
    pushed = written > 0;
    dropped = lost > 0;
  }
};

struct Counts {
  unsigned long long full = 0;
  unsigned long long over_depth = 0;
  unsigned long long drop_cycles = 0;
  unsigned long long saturated = 0;
  unsigned long long empty_pops = 0;
  unsigned long long droop_heads = 0;
  unsigned long long resets = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  long cycles = 1000000;
  uint64_t seed = 1;
  for (int i = 1; i + 1 < argc; ++i) {
    if (std::strcmp(argv[i], "--cycles") == 0) cycles = std::atol(argv[i + 1]);
    if (std::strcmp(argv[i], "--seed") == 0) seed = std::strtoull(argv[i + 1], nullptr, 10);
  }
  std::printf("tb_dpc_log: %d domains, %d sources, seed %llu, %ld cycles\n", kDomains, kSources,
              (unsigned long long)seed, cycles);

  Random random(seed);
  Vmrt_dpc_log dut;
  LogModel model;
  Counts counts;
  const double densities[] = {0.0, 0.01, 0.05, 0.2, 0.5, 1.0};
  const double pop_rates[] = {0.0, 0.1, 0.5, 0.9, 1.0};
  double density = 0.05;
  double pop_rate = 0.5;
  uint32_t now = 0;
  unsigned long long misses = 0;

  // Apply reset over two clock edges with every request idle
  auto reset = [&]() {
    for (int s = 0; s < kSources; ++s) put_request(dut, s, false, Entry{});
    dut.regs_log_pop_i = 0;
    dut.rst_ni = 0;
    dut.eval();
    for (int edge = 0; edge < 2; ++edge) {
      dut.clk_i = 1;
      dut.eval();
      dut.clk_i = 0;
      dut.eval();
    }
    dut.rst_ni = 1;
    dut.eval();
    model.reset();
    now = static_cast<uint32_t>(random.next());
    ++counts.resets;
  };

  dut.clk_i = 0;
  reset();
  for (long cycle = 0; cycle < cycles; ++cycle) {
    if (cycle % 2000 == 0) {
      density = densities[random.range(0, 5)];
      pop_rate = pop_rates[random.range(0, 4)];
    }
    if (cycle > 0 && random.range(0, 19999) == 0) reset();

    // Draw the requests of the cycle, following the rules of the log's inputs
    std::vector<Entry> requests;
    for (int s = 0; s < kSources; ++s) {
      const bool package = s == kSources - 1;
      const bool droop = !package && s % 7 == 0;
      if (!random.chance(density)) {
        Entry junk;
        if (random.chance(0.25)) {
          junk.time_stamp = random.next() & 0xFFFFFFFFULL;
          junk.duration = random.next() & 0xFFFFFF;
          junk.cause = random.next() & 0xF;
          junk.domain = random.next() & 0x3;
          junk.level = random.next() & 0x3;
          junk.deficit = random.next() & 0x3FFF;
        }
        put_request(dut, s, false, junk);
        continue;
      }
      Entry e;
      e.cause = package ? kPkgPowerCause : kDomainCause[s % 7];
      e.domain = package ? 0 : static_cast<uint64_t>(s / 7);
      if (droop) {
        e.time_stamp = now - static_cast<uint32_t>(random.range(1, 100000));
        e.duration = random.next() & 0xFFFFFF;
        e.level = static_cast<uint64_t>(random.range(1, 3));
        e.deficit = random.next() & 0x3FFF;
      } else {
        e.time_stamp = now;
      }
      put_request(dut, s, true, e);
      requests.push_back(e);
    }
    const bool pop = random.chance(pop_rate);
    dut.regs_log_pop_i = pop ? 1 : 0;
    if (pop && model.fifo.empty()) ++counts.empty_pops;
    if (requests.size() + model.fifo.size() > static_cast<size_t>(kDepth)) ++counts.over_depth;

    dut.eval();
    dut.clk_i = 1;
    dut.eval();
    dut.clk_i = 0;
    dut.eval();
    model.step(requests, pop);
    ++now;

    // Compare every output with the model
    const Entry want_head = model.fifo.empty() ? Entry{} : model.fifo.front();
    const Entry head = get_head(dut);
    std::string detail;
    if (dut.log_regs_count_o != model.fifo.size()) {
      detail += " count " + std::to_string(dut.log_regs_count_o) + " want " + std::to_string(model.fifo.size());
    }
    if (!(head == want_head)) detail += " head {" + describe(head) + "} want {" + describe(want_head) + "}";
    if (dut.log_regs_drops_o != model.drops) {
      detail += " drops " + std::to_string(dut.log_regs_drops_o) + " want " + std::to_string(model.drops);
    }
    if (dut.log_regs_pushed_o != model.pushed) detail += " pushed strobe differs";
    if (dut.log_regs_dropped_o != model.dropped) detail += " dropped strobe differs";
    if (!detail.empty()) {
      if (misses < 10) std::printf("  miss at cycle %ld:%s\n", cycle, detail.c_str());
      ++misses;
    }

    counts.full += model.fifo.size() == static_cast<size_t>(kDepth);
    counts.drop_cycles += model.dropped;
    counts.saturated += model.drops == kDropMax;
    counts.droop_heads += !model.fifo.empty() && model.fifo.front().cause == 1;
    if ((cycle + 1) % 200000 == 0) {
      std::printf("  %ld cycles, %llu missed\n", cycle + 1, misses);
      std::fflush(stdout);
    }
  }

  std::printf("  %llu cycles full, %llu over the depth, %llu with drops, %llu saturated\n", counts.full,
              counts.over_depth, counts.drop_cycles, counts.saturated);
  std::printf("  %llu pops of an empty log, %llu cycles with a droop entry at the head, %llu resets\n",
              counts.empty_pops, counts.droop_heads, counts.resets);
  bool pass = misses == 0;
  auto need = [&](const char* what, unsigned long long seen) {
    if (seen == 0) {
      std::printf("  FAIL %s: never seen\n", what);
      pass = false;
    }
  };
  need("full log", counts.full);
  need("more requests than room", counts.over_depth);
  need("drops", counts.drop_cycles);
  need("saturated drop count", counts.saturated);
  need("pop of an empty log", counts.empty_pops);
  need("droop entry at the head", counts.droop_heads);
  need("reset while running", counts.resets > 1 ? counts.resets : 0);

#if VM_COVERAGE
  const char* coverage_dir = std::getenv("MRT_COVERAGE_DIR");
  if (coverage_dir) {
    Verilated::threadContextp()->coveragep()->write(
        (std::string(coverage_dir) + "/tb_dpc_log_" + std::to_string(kDomains) + "_" + std::to_string(seed) + ".dat")
            .c_str());
  }
#endif
  dut.final();
  std::printf(pass ? "TEST PASSED\n" : "TEST FAILED: %llu cycles missed\n", misses);
  return pass ? 0 : 1;
}
