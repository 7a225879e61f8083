// APB4 master
#pragma once

#include <cstdint>

namespace mrt::bench {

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
// each rising edge; the slave's wait states are always honoured. Each bench
// has its own pin bundles, so the bus methods take them as template types.
class ApbMaster {
 public:
  void start(const ApbTransfer& transfer) {
    transfer_ = transfer;
    transfer_.done = false;
    transfer_.timed_out = false;
    has_request_ = true;
  }

  template <typename Inputs>
  void drive(Inputs& inputs, uint64_t edge);

  template <typename Outputs>
  void sample(const Outputs& outputs, uint64_t edge);

  template <typename Inputs>
  void abort(Inputs& inputs);

  bool idle() const { return state_ == State::kIdle && !has_request_; }
  bool finished() const { return transfer_.done; }
  const ApbTransfer& result() const { return transfer_; }

 private:
  enum class State { kIdle, kSetup, kAccess };

  State state_ = State::kIdle;
  bool has_request_ = false;
  ApbTransfer transfer_;
};

template <typename Inputs>
void ApbMaster::drive(Inputs& inputs, uint64_t edge) {
  switch (state_) {
    case State::kIdle:
      if (!has_request_) {
        inputs.psel = false;
        inputs.penable = false;
        return;
      }
      has_request_ = false;
      state_ = State::kSetup;
      transfer_.start_edge = edge;
      inputs.psel = true;
      inputs.penable = false;
      inputs.pwrite = transfer_.write;
      inputs.paddr = transfer_.address;
      inputs.pwdata = transfer_.write ? transfer_.data : 0;
      inputs.pstrb = transfer_.write ? transfer_.strobe : 0;
      inputs.pprot = 0;
      return;
    case State::kSetup:
      state_ = State::kAccess;
      inputs.penable = true;
      return;
    case State::kAccess:
      return;
  }
}

template <typename Outputs>
void ApbMaster::sample(const Outputs& outputs, uint64_t edge) {
  if (state_ != State::kAccess || !outputs.pready) return;
  transfer_.done = true;
  transfer_.slverr = outputs.pslverr;
  transfer_.read_data = outputs.prdata;
  transfer_.end_edge = edge;
  state_ = State::kIdle;
}

template <typename Inputs>
void ApbMaster::abort(Inputs& inputs) {
  state_ = State::kIdle;
  has_request_ = false;
  transfer_.done = true;
  transfer_.timed_out = true;
  inputs.psel = false;
  inputs.penable = false;
}

}  // namespace mrt::bench
