// APB4 master
#pragma once

#include <cstdint>

#include "dut.h"

namespace dpc::sim {

struct ApbTransfer {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint32_t strobe = 0xF;

  bool done = false;
  bool timed_out = false;
  bool slverr = false;
  uint32_t read_data = 0;
  uint64_t start_edge = 0;
  uint64_t end_edge = 0;
};

// Drives the bus just after each falling edge and samples it just before
// each rising edge; the slave's wait states are always honoured
class ApbMaster {
 public:
  void start(const ApbTransfer& transfer);
  void drive(DutInputs& inputs, uint64_t edge);
  void sample(const DutOutputs& outputs, uint64_t edge);
  void abort(DutInputs& inputs);

  bool idle() const { return state_ == State::kIdle && !has_request_; }
  bool finished() const { return transfer_.done; }
  const ApbTransfer& result() const { return transfer_; }

 private:
  enum class State { kIdle, kSetup, kAccess };

  State state_ = State::kIdle;
  bool has_request_ = false;
  ApbTransfer transfer_;
};

}  // namespace dpc::sim
