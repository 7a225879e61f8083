// Build without the reference model

#include "model_link.h"

namespace mrt::sim {

ModelLink link_reference_model(const SimOptions&, const LineDelay&) {
  ModelLink link;
  link.reason = "reference model not linked";
  return link;
}

}  // namespace mrt::sim
