// Fast path checker binds

`include "mrt_dpc_droop_bind.svh"
`include "mrt_dpc_sense_bind.svh"
`include "mrt_dpc_throttle_bind.svh"
