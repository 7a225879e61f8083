`verilator_config

// Shared packages
// The packages hold every width, constant and type of the block, the register
// map included, for the RTL, the testbench and the register header alike. No
// single build reads all of them, and the two reduced builds read fewer still.
lint_off -rule UNUSEDPARAM -file "*pkg/mrt_*pkg.sv"
