// Build without the reference model

#include "model_link.h"

namespace dpc::sim {

std::unique_ptr<ReferenceModel> make_reference_model(int, std::string& reason) {
  reason = "the reference model is not linked in this build";
  return nullptr;
}

}  // namespace dpc::sim
