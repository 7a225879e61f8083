`verilator_config

// Shared packages
// The packages hold every width, constant and type of the block, the register
// map included, for the RTL, the testbench and the register header alike. No
// single build reads all of them, and the two reduced builds read fewer still.
lint_off -rule UNUSEDPARAM -file "*pkg/mrt_*pkg.sv"

// Droop and power controller register map
// The package keeps the reset word of every writable register for the header
// check, and its word functions take the whole 32-bit register word while each
// register uses only its own fields.
lint_off -rule UNUSEDPARAM -file "*dpc/regs/mrt_dpc_regs_pkg.sv"
// The word functions take the whole register word, see above
lint_off -rule UNUSEDSIGNAL -file "*dpc/regs/mrt_dpc_regs_pkg.sv"
