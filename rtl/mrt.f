// Murter-COT RTL

// Read with -F, so that paths count from this folder

// Packages
pkg/mrt_pkg.sv
pkg/mrt_reg_pkg.sv
regs/mrt_regs_layout_pkg.sv
isense/mrt_isense_pkg.sv

// Wrappers
common/mrt_sync.sv
common/mrt_rst_sync.sv
common/mrt_pulse_gate.sv

// Registers
regs/mrt_regs.sv
regs/mrt_regs_apb.sv
regs/mrt_regs_commit.sv
regs/mrt_regs_irq.sv
regs/mrt_regs_read.sv

// Reference
ref/mrt_ref.sv

// Voltage loop
vloop/mrt_vloop.sv
vloop/mrt_vloop_csa.sv
vloop/mrt_vloop_pid.sv
vloop/mrt_vloop_ramp.sv

// Phase sequencer
seq/mrt_phase_seq.sv
seq/mrt_phase_seq_shed.sv
seq/mrt_phase_seq_takeout.sv

// On-time generator
ontime/mrt_ontime.sv
ontime/mrt_ontime_phase.sv
ontime/mrt_ontime_recip.sv
ontime/mrt_ontime_ton.sv

// Calibration engine
cal/mrt_cal.sv
cal/mrt_cal_handoff.sv
cal/mrt_cal_refcnt.sv
cal/mrt_cal_ring.sv
cal/mrt_cal_sar.sv
cal/mrt_cal_track.sv

// Current sense
isense/mrt_isense.sv
isense/mrt_isense_filter.sv
isense/mrt_isense_mul.sv
isense/mrt_isense_seq.sv
isense/mrt_isense_share.sv
isense/mrt_isense_temp.sv

// Fault manager
fault/mrt_fault.sv
fault/mrt_fault_log.sv
fault/mrt_fault_mode.sv
fault/mrt_fault_rail.sv

// Top
top/mrt_top.sv
