// Murter-COT packages and wrappers
//
// The head of mrt.f, for unit testbenches that build one unit on its own.
// Read it with -F and keep it in step with mrt.f.

// Packages
pkg/mrt_pkg.sv
pkg/mrt_reg_pkg.sv

// Wrappers
common/mrt_sync.sv
common/mrt_rst_sync.sv
common/mrt_pulse_gate.sv
