// Cycle bench around mrt_dpc_top

#include "bench.h"

#include <cstdarg>
#include <cstdio>
#include <iostream>

namespace dpc::sim {

namespace {

constexpr size_t kMismatchesKept = 40;
constexpr size_t kMismatchesPrinted = 10;
constexpr size_t kTransfersKept = 6;
constexpr uint64_t kPlantSeedSalt = 0x706C616E74ULL;

}  // namespace

std::string format(const char* pattern, ...) {
  char buffer[1024];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(buffer, sizeof buffer, pattern, args);
  va_end(args);
  return buffer;
}

PlantParams plant_params(const Options& options) {
  PlantParams params;
  params.vid = options.vid;
  params.r_ll = options.r_ll;
  params.adc_noise_lsb = options.adc_noise_lsb;
  params.adc_latency = options.adc_latency;
  params.tel_period = options.tel_period;
  params.tel_window = options.tel_window;
  params.tel_gain = options.tel_gain;
  params.tel_offset_a = options.tel_offset_a;
  return params;
}

Bench::Bench(const Options& options, std::unique_ptr<Dut> dut, std::unique_ptr<ReferenceModel> model, Report& report)
    : options_(options), report_(report), dut_(std::move(dut)), model_(std::move(model)), domains_(options.domains) {
  if (!dut_) throw std::runtime_error("bench needs a design to drive");
  watchdog_ = options.watchdog_cycles;
  const PlantParams params = plant_params(options);
  for (int domain = 0; domain < kMaxDomains; ++domain) {
    plants_[domain].reset(new DomainPlant(params, Random::mix(options.seed ^ kPlantSeedSalt) + domain));
    ref_target_[domain] = plants_[domain]->reference_code();
  }

  // Start with rst_ni high and pull it low at once, so that the falling edge
  // resets every flop before the first clock edge, random initial state too
  inputs_.clk = false;
  inputs_.rst_n = true;
  drive_inputs();
  dut_->eval(inputs_, outputs_, 0);
  assert_reset();
}

Bench::~Bench() { dut_->finish(); }

void Bench::assert_reset() {
  inputs_.rst_n = false;
  release_pending_ = false;
  first_pending_ = false;
  if (!apb_.idle()) {
    remember(apb_.result());
    apb_.abort(inputs_);
  }
  inputs_.psel = false;
  inputs_.penable = false;
  if (model_) model_->async_reset();
  dut_->eval(inputs_, outputs_, edge_ * kClockPeriodPs + kHalfPeriodPs);

  // The first fall of rst_ni finds the synchronized reset already low from
  // the initial state, so the design takes its reset at the first clock edge
  if (edge_ > 0) compare("reset");
  previous_ = outputs_;
}

void Bench::release_reset(const ApbTransfer* first_access, int first_drives) {
  release_pending_ = true;
  first_pending_ = first_access != nullptr;
  if (first_pending_) {
    first_access_ = *first_access;
    first_countdown_ = first_drives;
  }
}

void Bench::reset(uint64_t edges, const ApbTransfer* first_access, int first_drives) {
  assert_reset();
  run_edges(edges);
  release_reset(first_access, first_drives);
}

void Bench::set_reference(int domain, uint32_t code, uint64_t slew_edges) {
  ref_target_[domain] = code;
  ref_slew_edges_[domain] = slew_edges;
  ref_count_[domain] = 0;
}

void Bench::run_edges(uint64_t edges) {
  for (uint64_t count = 0; count < edges; ++count) cycle();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t limit_edges) {
  for (uint64_t count = 0; count < limit_edges; ++count) {
    if (done()) return true;
    cycle();
  }
  return done();
}

void Bench::drive_inputs() {
  for (int domain = 0; domain < kMaxDomains; ++domain) {
    DomainPlant& plant = *plants_[domain];
    const bool present = domain < domains_;
    inputs_.sns_valid[domain] = present && plant.sense_valid();
    inputs_.sns_volt[domain] = present ? plant.sense_code() : 0u;
    inputs_.vr_ref[domain] = present ? plant.reference_code() : 0u;
    inputs_.tel_valid[domain] = present && plant.tel_valid();
    inputs_.tel_volt[domain] = present ? plant.tel_volt_code() : 0u;
    inputs_.tel_cur[domain] = present ? plant.tel_cur_code() : 0u;
  }
}

void Bench::cycle() {
  if (watchdog_ != 0 && edge_ >= watchdog_) {
    throw WatchdogExpired(format("cycle watchdog: %llu edges run without the command finishing",
                                 static_cast<unsigned long long>(edge_)));
  }

  // Falling edge: step the plant on the outputs of the last edge and drive every input
  for (int domain = 0; domain < domains_; ++domain) {
    DomainPlant& plant = *plants_[domain];
    if (ref_target_[domain] != plant.reference_code() && ref_slew_edges_[domain] == 0) {
      plant.set_reference_code(ref_target_[domain]);
    } else if (ref_target_[domain] != plant.reference_code() && ++ref_count_[domain] >= ref_slew_edges_[domain]) {
      ref_count_[domain] = 0;
      const uint32_t code = plant.reference_code();
      plant.set_reference_code(ref_target_[domain] > code ? code + 1 : code - 1);
    }
    plant.step_cycle(outputs_.thr_level[domain], outputs_.cap_value[domain], outputs_.cap_update[domain]);
  }
  drive_inputs();
  if (release_pending_) {
    inputs_.rst_n = true;
    release_pending_ = false;
  }
  inputs_.clk = false;
  if (inputs_.rst_n && first_pending_) {
    if (first_countdown_ == 0) {
      first_pending_ = false;
      if (apb_.idle()) apb_.start(first_access_);
    } else {
      --first_countdown_;
    }
  }
  if (inputs_.rst_n) {
    apb_.drive(inputs_, edge_ + 1);
  } else {
    inputs_.psel = false;
    inputs_.penable = false;
  }
  if (input_hook_) input_hook_(edge_ + 1, inputs_);
  dut_->eval(inputs_, outputs_, edge_ * kClockPeriodPs + kHalfPeriodPs);

  // Rising edge: the master samples PREADY, the model and the design take the same inputs
  if (!apb_.idle()) {
    apb_.sample(outputs_, edge_ + 1);
    if (apb_.finished()) remember(apb_.result());
  }
  if (model_) model_->edge(inputs_);
  inputs_.clk = true;
  ++edge_;
  dut_->eval(inputs_, outputs_, edge_ * kClockPeriodPs);
  if (dut_->stopped()) throw DesignStopped(format("the design stopped itself at edge %llu", static_cast<unsigned long long>(edge_)));
  compare("edge");
  check_port_rules();

  EdgeView view;
  view.edge = edge_;
  view.inputs = &inputs_;
  view.outputs = &outputs_;
  view.expected = model_ ? &model_->outputs() : nullptr;
  for (auto& monitor : monitors_) {
    if (monitor) monitor(view);
  }
}

void Bench::compare(const char* phase) {
  if (!model_) return;
  const DutOutputs& expected = model_->outputs();
  if (expected.pready != outputs_.pready) note_mismatch("apb_pready_o", expected.pready, outputs_.pready, phase);
  if (expected.pslverr != outputs_.pslverr) note_mismatch("apb_pslverr_o", expected.pslverr, outputs_.pslverr, phase);
  if (outputs_.pready && expected.prdata != outputs_.prdata) {
    note_mismatch("apb_prdata_o", expected.prdata, outputs_.prdata, phase);
  }
  for (int domain = 0; domain < domains_; ++domain) {
    if (expected.thr_level[domain] != outputs_.thr_level[domain]) {
      note_mismatch(format("thr_level_o[%d]", domain), expected.thr_level[domain], outputs_.thr_level[domain], phase);
    }
    if (expected.vr_boost[domain] != outputs_.vr_boost[domain]) {
      note_mismatch(format("vr_boost_o[%d]", domain), expected.vr_boost[domain], outputs_.vr_boost[domain], phase);
    }
    if (expected.cap_value[domain] != outputs_.cap_value[domain]) {
      note_mismatch(format("cap_value_o[%d]", domain), expected.cap_value[domain], outputs_.cap_value[domain], phase);
    }
    if (expected.cap_update[domain] != outputs_.cap_update[domain]) {
      note_mismatch(format("cap_update_o[%d]", domain), expected.cap_update[domain], outputs_.cap_update[domain], phase);
    }
  }
  if (expected.prochot_n != outputs_.prochot_n) note_mismatch("prochot_no", expected.prochot_n, outputs_.prochot_n, phase);
  if (expected.irq != outputs_.irq) note_mismatch("irq_o", expected.irq, outputs_.irq, phase);
}

// A strobe only with a new cap, and every new cap other than the 255 of a
// clear with its strobe
void Bench::check_port_rules() {
  for (int domain = 0; domain < domains_; ++domain) {
    const bool changed = outputs_.cap_value[domain] != previous_.cap_value[domain];
    const bool strobe = outputs_.cap_update[domain];
    ++rule_checks_;
    if ((strobe && !changed) || (changed && !strobe && outputs_.cap_value[domain] != kCapNone)) {
      ++rule_miss_count_;
      if (rule_misses_.size() < kMismatchesKept) {
        rule_misses_.push_back(format("edge %llu: domain %d cap %u to %u with cap_update_o %d",
                                      static_cast<unsigned long long>(edge_), domain, previous_.cap_value[domain],
                                      outputs_.cap_value[domain], strobe ? 1 : 0));
      }
    }
  }
  previous_ = outputs_;
}

void Bench::report_port_rules(const std::string& name) {
  report_.check(name, rule_miss_count_ == 0,
                format("%llu domain-cycles checked, %llu broken", static_cast<unsigned long long>(rule_checks_),
                       static_cast<unsigned long long>(rule_miss_count_)),
                rule_misses_);
}

void Bench::note_mismatch(const std::string& signal, uint64_t expected, uint64_t seen, const char* phase) {
  ++mismatch_count_;
  auto& signal_count = mismatch_signals_[signal];
  if (signal_count.first == 0) signal_count.second = edge_;
  ++signal_count.first;
  if (mismatches_.size() >= kMismatchesKept) return;
  const std::string text = format("edge %llu (%s, %.3f us): %s expected 0x%llx, seen 0x%llx; last transfers: %s",
                                  static_cast<unsigned long long>(edge_), phase, now_s() * 1e6, signal.c_str(),
                                  static_cast<unsigned long long>(expected), static_cast<unsigned long long>(seen),
                                  recent_transfers().c_str());
  mismatches_.push_back(text);
  if (mismatches_.size() <= kMismatchesPrinted) report_.out() << "  model mismatch: " << text << '\n';
}

void Bench::report_model(const std::string& name) {
  if (!model_) {
    report_.fail(name, "the reference model is not linked in this build, so nothing was scored");
    return;
  }
  std::string signals;
  for (const auto& entry : mismatch_signals_) {
    signals += format("%s%s %llu from edge %llu", signals.empty() ? "; " : ", ", entry.first.c_str(),
                      static_cast<unsigned long long>(entry.second.first),
                      static_cast<unsigned long long>(entry.second.second));
  }
  report_.check(name, mismatch_count_ == 0,
                format("%llu edges compared, %llu mismatches", static_cast<unsigned long long>(edge_),
                       static_cast<unsigned long long>(mismatch_count_)) + signals,
                mismatches_);
}

void Bench::remember(const ApbTransfer& transfer) {
  std::string text = format("%s 0x%03x", transfer.write ? "wr" : "rd", transfer.address);
  if (transfer.write) text += format(" 0x%08x", transfer.data);
  if (transfer.timed_out) {
    text += " (aborted)";
  } else if (transfer.done) {
    if (!transfer.write) text += format(" -> 0x%08x", transfer.read_data);
    if (transfer.slverr) text += " SLVERR";
    text += format(" @%llu", static_cast<unsigned long long>(transfer.end_edge));
  }
  transfers_.push_back(text);
  while (transfers_.size() > kTransfersKept) transfers_.pop_front();
}

std::string Bench::recent_transfers() const {
  if (transfers_.empty()) return "none";
  std::string text;
  for (const auto& transfer : transfers_) text += (text.empty() ? "" : ", ") + transfer;
  return text;
}

void Bench::apb_start(const ApbTransfer& transfer) {
  if (!apb_.idle()) throw std::runtime_error("APB transfer started while another is in flight");
  apb_.start(transfer);
}

ApbTransfer Bench::apb_transfer(const ApbTransfer& request) {
  apb_start(request);
  const uint64_t start = edge_;
  while (!apb_.idle()) {
    if (in_reset()) break;
    if (edge_ - start > kApbTimeoutEdges) {
      apb_.abort(inputs_);
      remember(apb_.result());
      break;
    }
    cycle();
  }
  return apb_.result();
}

ApbTransfer Bench::apb_read(uint32_t address) {
  ApbTransfer request;
  request.address = address;
  return apb_transfer(request);
}

ApbTransfer Bench::apb_write(uint32_t address, uint32_t data, uint32_t strobe) {
  ApbTransfer request;
  request.write = true;
  request.address = address;
  request.data = data;
  request.strobe = strobe;
  return apb_transfer(request);
}

}  // namespace dpc::sim
