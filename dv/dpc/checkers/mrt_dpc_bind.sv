// DPC checker binds

`include "mrt_dpc_log_bind.svh"
`include "mrt_dpc_regs_bind.svh"
