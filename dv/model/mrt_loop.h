// Voltage loop arithmetic: PID, ramp, trigger and boost
#pragma once

#include <cstdint>

namespace mrt {

class RegisterFile;

struct LoopConfig {
  uint32_t kp = 1024;
  uint32_t ki = 4;
  uint32_t kd = 0;
  uint32_t int_limit = 4096;
  bool boost_enable = true;
  int boost_on = 100;
  int boost_off = 60;
  int boost_settle = 0;
  uint32_t ramp1_gain = 21;
  uint32_t ramp1_leak = 10;
  int ramp2_start = 40;
  uint32_t ramp2_slope = 128;
  int ramp2_floor = -40;
};

LoopConfig loop_config(const RegisterFile& registers);

// Values of cycle t that the registers of edge t+1 take in
struct LoopCycle {
  bool sample_valid = false;  // a sample was registered at edge t
  int sample = 0;
  bool running = false;
  bool regulate = false;
  int64_t ripple = 0;  // s(t-2) of the ramp's first term
};

class LoopModel {
 public:
  LoopModel() { reset(); }
  void reset();

  // Registers of edge t+1; returns the trigger that edge registers
  bool step(const LoopConfig& config, const LoopCycle& cycle);

  // Replaces the trigger of the last step (resynchronization)
  void override_trigger(bool trigger);

  int32_t u() const { return u_; }
  int32_t ramp() const { return ramp_; }
  int64_t ramp_one() const { return a1_; }
  int64_t ramp_two() const { return a2_; }
  bool boost() const { return boost_; }
  bool boost_armed() const { return boost_armed_; }
  bool trigger() const { return trigger_; }
  bool held_off() const { return trigger_ || trigger_before_; }

  // Triggers registered at both edge t and edge t-3; the rail state is the caller's
  bool saturated() const { return trigger_ && trigger_third_; }
  int boost_rise_limit() const { return boost_rise_limit_; }
  int64_t integrator() const { return integrator_; }

  // Trigger caused by a new PID output: the edge that registered its sample
  bool trigger_from_sample() const { return trigger_from_sample_; }
  uint64_t trigger_sample_edge() const { return trigger_sample_edge_; }
  void set_edge(uint64_t edge) { edge_ = edge; }

 private:
  uint64_t edge_ = 0;

  // Pipeline stage one (E0+1) and two (E0+2)
  bool stage1_valid_ = false;
  int64_t p1_ = 0, d1_ = 0, integ_in1_ = 0;
  uint64_t sample_edge1_ = 0;
  bool stage2_valid_ = false;
  int64_t sum2_ = 0, candidate2_ = 0, d2_ = 0;
  uint64_t sample_edge2_ = 0;

  // Outputs and state (E0+3)
  int32_t u_ = 0;
  int64_t integrator_ = 0;
  int64_t d_prev_ = 0;
  bool u_new_ = false;
  uint64_t u_sample_edge_ = 0;

  bool boost_ = false;

  // In-band samples in a row since the last boost, and whether boost may set
  int settle_run_ = 0;
  bool boost_armed_ = true;

  // e + ON of the sample that set the present boost
  int boost_rise_limit_ = 0;

  // Ramp, with the gain of the previous cycle
  int64_t a1_ = 0;
  int64_t a2_ = 0;
  int32_t ramp_ = 0;
  uint32_t ramp1_gain_before_ = 21;

  // Triggers registered at the last two edges
  bool trigger_ = false;
  bool trigger_before_ = false;
  bool trigger_second_ = false;
  bool trigger_third_ = false;
  bool trigger_from_sample_ = false;
  uint64_t trigger_sample_edge_ = 0;
};

}  // namespace mrt
