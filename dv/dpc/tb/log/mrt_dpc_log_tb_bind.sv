// Event log checker for the unit testbench

`include "mrt_dpc_log_bind.svh"
