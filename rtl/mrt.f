// Murter-COT RTL
//
// Read this list with -F, so that every path counts from this folder and a copy
// of rtl/ elsewhere builds as it stands. Packages must come first; the modules
// after them may stand in any order, and are kept by unit.

// Packages
pkg/mrt_pkg.sv
pkg/mrt_reg_pkg.sv
regs/mrt_regs_layout_pkg.sv

// Wrappers
common/mrt_sync.sv
common/mrt_rst_sync.sv
common/mrt_pulse_gate.sv

// Registers
regs/mrt_regs.sv
// Further register submodules (regs/mrt_regs_*.sv) go here

// Reference
ref/mrt_ref.sv

// Voltage loop
vloop/mrt_vloop.sv
vloop/mrt_vloop_pid.sv
vloop/mrt_vloop_csa.sv
vloop/mrt_vloop_ramp.sv
// Further voltage loop submodules (vloop/mrt_vloop_*.sv) go here

// Phase sequencer
seq/mrt_phase_seq.sv
// Phase sequencer submodules (seq/mrt_phase_seq_*.sv) go here

// On-time generator
ontime/mrt_ontime.sv
ontime/mrt_ontime_phase.sv
ontime/mrt_ontime_recip.sv
ontime/mrt_ontime_ton.sv
// Further on-time generator submodules (ontime/mrt_ontime_*.sv) go here

// Calibration engine
cal/mrt_cal.sv
cal/mrt_cal_refcnt.sv
cal/mrt_cal_ring.sv
cal/mrt_cal_sar.sv
// Further calibration engine submodules (cal/mrt_cal_*.sv) go here

// Current sense
isense/mrt_isense.sv
// Current sense submodules (isense/mrt_isense_*.sv) go here

// Fault manager
fault/mrt_fault.sv
// Fault manager submodules (fault/mrt_fault_*.sv) go here

// Top
top/mrt_top.sv
