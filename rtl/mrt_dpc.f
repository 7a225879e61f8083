// Murter-DPC RTL

// Read with -F, so that paths count from this folder

// Package
dpc/pkg/mrt_dpc_pkg.sv

// Wrappers
common/mrt_rst_sync.sv

// Registers
dpc/regs/mrt_dpc_regs_pkg.sv
dpc/regs/mrt_dpc_regs_apb.sv
dpc/regs/mrt_dpc_regs_commit.sv
dpc/regs/mrt_dpc_regs_time.sv
dpc/regs/mrt_dpc_regs_read.sv
dpc/regs/mrt_dpc_regs.sv

// Sense
dpc/sense/mrt_dpc_sense_domain.sv
dpc/sense/mrt_dpc_sense.sv

// Droop detector
dpc/droop/mrt_dpc_droop_domain.sv
dpc/droop/mrt_dpc_droop.sv

// Power meter
dpc/power/mrt_dpc_power_domain.sv
dpc/power/mrt_dpc_power_avg.sv
dpc/power/mrt_dpc_power.sv

// Limiter
dpc/limit/mrt_dpc_limit_pi.sv
dpc/limit/mrt_dpc_limit.sv

// Throttle arbiter
dpc/throttle/mrt_dpc_throttle_domain.sv
dpc/throttle/mrt_dpc_throttle.sv

// Event log
dpc/log/mrt_dpc_log.sv

// Top
dpc/top/mrt_dpc_top.sv
