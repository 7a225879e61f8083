// APB4 master

#include "apb_master.h"

namespace dpc::sim {

void ApbMaster::start(const ApbTransfer& transfer) {
  transfer_ = transfer;
  transfer_.done = false;
  transfer_.timed_out = false;
  has_request_ = true;
}

void ApbMaster::drive(DutInputs& inputs, uint64_t edge) {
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

void ApbMaster::sample(const DutOutputs& outputs, uint64_t edge) {
  if (state_ != State::kAccess || !outputs.pready) return;
  transfer_.done = true;
  transfer_.slverr = outputs.pslverr;
  transfer_.read_data = outputs.prdata;
  transfer_.end_edge = edge;
  state_ = State::kIdle;
}

void ApbMaster::abort(DutInputs& inputs) {
  state_ = State::kIdle;
  has_request_ = false;
  transfer_.done = true;
  transfer_.timed_out = true;
  inputs.psel = false;
  inputs.penable = false;
}

}  // namespace dpc::sim
