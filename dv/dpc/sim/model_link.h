// Reference model hook-up
#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "dut.h"

namespace dpc::sim {

// One log entry as the model pushed it
struct ModelLogEntry {
  uint64_t cycle = 0;
  uint32_t time_stamp = 0;
  uint32_t duration = 0;
  int cause = 0;
  int domain = 0;
  int level = 0;
  int deficit = 0;
};

class ReferenceModel {
 public:
  virtual ~ReferenceModel() = default;
  virtual void async_reset() = 0;
  virtual void edge(const DutInputs& pins) = 0;
  virtual const DutOutputs& outputs() const = 0;

  // Entries that the model's log wrote since reset, and its live energy
  virtual std::vector<ModelLogEntry> log_entries() const = 0;
  virtual uint64_t energy() const = 0;
};

// Returns nullptr and a reason when the model is not linked in this build
std::unique_ptr<ReferenceModel> make_reference_model(int domains, std::string& reason);

}  // namespace dpc::sim
