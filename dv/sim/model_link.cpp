// Build with the reference model

#include "model_link.h"

#include <cstdio>
#include <cstdlib>
#include <iostream>

#include "dut.h"
#include "mrt_model.h"

namespace mrt::sim {

ModelLink link_reference_model(const SimOptions& options, const LineDelay& line_delay) {
  ModelOptions model_options;
  model_options.enable_tracking = dut_tracking_enabled();
  model_options.enable_shedding = dut_shedding_enabled();
  model_options.progress = options.quiet ? nullptr : &std::cout;
  model_options.eop_delay_ps = line_delay;
  model_options.latency_limit = options.latency_limit;

  // MRT_MODEL_TRACE=FROM:TO prints the model's loop state for those cycles
  if (const char* trace = std::getenv("MRT_MODEL_TRACE")) {
    unsigned long long from = 0;
    unsigned long long to = 0;
    if (std::sscanf(trace, "%llu:%llu", &from, &to) == 2) {
      model_options.trace_from = from;
      model_options.trace_to = to;
    }
  }

  ModelLink link;
  std::unique_ptr<ReferenceModel> model = make_reference_model(model_options);
  if (!model) {
    link.reason = "reference model factory returned nothing";
    return link;
  }
  ReferenceModel* raw = model.get();
  link.report = [raw](std::ostream& out) { return raw->report(out); };
  link.latency = [raw]() { return std::make_pair(raw->max_sample_latency(), raw->latency_events()); };
  link.boost_request = [raw](uint64_t cycle) { return raw->boost_request(cycle); };
  link.trigger = [raw](uint64_t edge) { return raw->trigger(edge); };
  link.observer = std::move(model);
  return link;
}

}  // namespace mrt::sim
