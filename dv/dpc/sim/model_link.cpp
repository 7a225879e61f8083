// Build with the reference model

#include "model_link.h"

#include "dpc_model.h"

namespace dpc::sim {

namespace {

class LinkedModel : public ReferenceModel {
 public:
  explicit LinkedModel(int domains) : model_(domains), domains_(domains) { convert(); }

  void async_reset() override {
    model_.async_reset();
    convert();
  }

  void edge(const DutInputs& in) override {
    dpc::Pins pins;
    pins.rst_n = in.rst_n;
    pins.psel = in.psel;
    pins.penable = in.penable;
    pins.pwrite = in.pwrite;
    pins.paddr = in.paddr & 0xFFFu;
    pins.pwdata = in.pwdata;
    pins.pstrb = static_cast<uint8_t>(in.pstrb & 0xFu);
    for (int domain = 0; domain < domains_; ++domain) {
      pins.sns_valid[domain] = in.sns_valid[domain];
      pins.sns_volt[domain] = static_cast<uint16_t>(in.sns_volt[domain] & 0xFFFu);
      pins.vr_ref[domain] = static_cast<uint16_t>(in.vr_ref[domain] & 0xFFFu);
      pins.tel_valid[domain] = in.tel_valid[domain];
      pins.tel_volt[domain] = static_cast<uint16_t>(in.tel_volt[domain] & 0xFFFu);
      pins.tel_cur[domain] = static_cast<uint16_t>(in.tel_cur[domain] & 0xFFFu);
    }
    model_.edge(pins);
    convert();
  }

  const DutOutputs& outputs() const override { return outputs_; }

  std::vector<ModelLogEntry> log_entries() const override {
    std::vector<ModelLogEntry> entries;
    for (const auto& record : model_.log()) {
      ModelLogEntry entry;
      entry.cycle = record.cycle;
      entry.time_stamp = record.time_stamp;
      entry.duration = record.duration;
      entry.cause = static_cast<int>(record.cause);
      entry.domain = static_cast<int>(record.domain);
      entry.level = static_cast<int>(record.level);
      entry.deficit = static_cast<int>(record.deficit);
      entries.push_back(entry);
    }
    return entries;
  }

  uint64_t energy() const override { return model_.energy(); }

 private:
  dpc::Model model_;
  int domains_;
  DutOutputs outputs_;

  void convert() {
    const dpc::Outs& outs = model_.outs();
    outputs_.prdata = outs.prdata;
    outputs_.pready = outs.pready;
    outputs_.pslverr = outs.pslverr;
    for (int domain = 0; domain < kMaxDomains; ++domain) {
      const bool present = domain < domains_;
      outputs_.thr_level[domain] = present ? outs.thr_level[domain] : 0u;
      outputs_.vr_boost[domain] = present && outs.vr_boost[domain];
      outputs_.cap_value[domain] = present ? outs.cap_value[domain] : kCapNone;
      outputs_.cap_update[domain] = present && outs.cap_update[domain];
    }
    outputs_.prochot_n = outs.prochot_n;
    outputs_.irq = outs.irq;
  }
};

}  // namespace

std::unique_ptr<ReferenceModel> make_reference_model(int domains, std::string& reason) {
  reason.clear();
  return std::unique_ptr<ReferenceModel>(new LinkedModel(domains));
}

}  // namespace dpc::sim
