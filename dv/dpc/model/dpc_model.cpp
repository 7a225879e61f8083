// Droop and power controller model top

#include "dpc_model.h"

#include <algorithm>
#include <stdexcept>

#include "dpc_state.h"

namespace dpc {

struct Model::Impl {
  int num_domains = kMaxDomains;
  ModelState state;
  Outs outs;
  std::vector<LogRecord> written;
};

namespace {

void reset_state(ModelState& state, int num_domains) {
  state = ModelState();
  reset_registers(state.registers, num_domains);
  decode_settings(state.registers, num_domains, state.settings);
  for (int domain = 0; domain < kMaxDomains; ++domain) {
    reset_sense(state.sense[domain], false);
    reset_droop(state.droop[domain]);
  }
  state.throttle = ThrottleState();
  reset_power(state.power);
  reset_limiter(state.limiter);
  state.log = LogState();
}

void show_outputs(const ModelState& state, int num_domains, Outs& outs) {
  outs = Outs();
  if (!state.core_out_of_reset) return;
  const ApbState& apb = state.registers.apb;
  outs.prdata = apb.read_data;
  outs.pready = apb.ready;
  outs.pslverr = apb.error;
  for (int domain = 0; domain < num_domains; ++domain) {
    outs.thr_level[domain] = static_cast<uint8_t>(state.throttle.domain[domain].level);
    outs.vr_boost[domain] = state.throttle.domain[domain].boost;
    outs.cap_value[domain] = state.limiter.cap[domain];
    outs.cap_update[domain] = state.limiter.cap_update[domain];
  }
  outs.prochot_n = !state.throttle.prochot;
  const uint32_t irq_enable = read_register(state, num_domains, 0x01C);
  outs.irq = state.settings.global.enable && (state.registers.irq_status & irq_enable) != 0;
}

}  // namespace

Model::Model(int num_domains) : impl_(new Impl) {
  if (num_domains < 1 || num_domains > kMaxDomains) throw std::invalid_argument("dpc::Model: num_domains must be 1 to 4");
  impl_->num_domains = num_domains;
  async_reset();
}

Model::~Model() = default;

void Model::async_reset() {
  reset_state(impl_->state, impl_->num_domains);
  impl_->written.clear();
  show_outputs(impl_->state, impl_->num_domains, impl_->outs);
}

void Model::edge(const Pins& pins) {
  Impl& model = *impl_;
  ModelState& state = model.state;
  if (!pins.rst_n) {
    async_reset();
    return;
  }

  // Release the reset through two flops
  if (!state.core_out_of_reset) {
    const bool released = state.sync1;
    state.sync1 = true;
    state.sync2 = released;
    if (released) {
      state.core_out_of_reset = true;
      state.cycle = 0;
    }
    show_outputs(state, model.num_domains, model.outs);
    return;
  }

  // Gather the signals that cross units in this cycle
  CycleView view;
  view.num_domains = model.num_domains;
  view.now = state.registers.now;
  view.us_tick = state.registers.us_tick;
  view.cycle = state.cycle;
  const GlobalSettings& global = state.settings.global;
  for (int domain = 0; domain < model.num_domains; ++domain) {
    view.active[domain] = global.enable && (global.domain_mask & (1u << domain));
    view.close[domain] = (state.registers.force & (1u << domain)) && state.droop[domain].open;
  }

  // Load every flop from the values of this cycle
  ModelState next = state;
  registers_edge(state, pins, view, next);
  sense_edge(state, pins, view, next);
  droop_edge(state, view, next);
  throttle_edge(state, view, next);
  power_edge(state, pins, view, next);
  limiter_edge(state, view, next);
  log_edge(state, view, next, model.written);
  if (next.registers.words_changed) decode_settings(next.registers, model.num_domains, next.settings);
  next.cycle = state.cycle + 1;
  state = next;
  show_outputs(state, model.num_domains, model.outs);
}

const Outs& Model::outs() const { return impl_->outs; }

const std::vector<LogRecord>& Model::log() const { return impl_->written; }

uint64_t Model::energy() const { return impl_->state.power.energy_copy; }

int Model::detector_level(int domain) const { return impl_->state.droop[domain].level; }

uint64_t Model::cycles() const { return impl_->state.cycle; }

int Model::num_domains() const { return impl_->num_domains; }

bool Model::in_reset() const { return !impl_->state.core_out_of_reset; }

bool Model::enabled() const { return impl_->state.settings.global.enable; }

uint32_t Model::now() const { return impl_->state.registers.now; }

int64_t Model::deficit(int domain) const { return impl_->state.sense[domain].judge.deficit; }

uint32_t Model::domain_power(int domain) const { return impl_->state.power.domain[domain].power; }

uint32_t Model::package_power() const { return impl_->state.power.package_power; }

uint64_t Model::long_average() const { return impl_->state.power.long_average; }

uint64_t Model::short_average() const { return impl_->state.power.short_average; }

uint64_t Model::current_average(int domain) const { return impl_->state.power.domain[domain].current_average; }

int64_t Model::integrator(int loop) const { return impl_->state.limiter.integrator[loop]; }

bool Model::telemetry_stale(int domain) const { return impl_->state.power.domain[domain].stale; }

bool Model::sense_lost(int domain) const { return impl_->state.sense[domain].lost; }

uint32_t Model::log_drops() const { return impl_->state.log.drops; }

uint32_t Model::read_register(uint32_t address) const {
  return dpc::read_register(impl_->state, impl_->num_domains, address);
}

const ModelState& Model::state() const { return impl_->state; }

}  // namespace dpc
