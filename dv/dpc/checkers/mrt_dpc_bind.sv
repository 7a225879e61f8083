// Checker binds

`include "mrt_dpc_droop_bind.svh"
`include "mrt_dpc_limit_bind.svh"
`include "mrt_dpc_limit_pi_bind.svh"
`include "mrt_dpc_log_bind.svh"
`include "mrt_dpc_power_bind.svh"
`include "mrt_dpc_regs_bind.svh"
`include "mrt_dpc_sense_bind.svh"
`include "mrt_dpc_throttle_bind.svh"

// Cover binds
`include "mrt_dpc_commit_cover_bind.svh"
`include "mrt_dpc_droop_cover_bind.svh"
`include "mrt_dpc_limit_cover_bind.svh"
`include "mrt_dpc_log_cover_bind.svh"
`include "mrt_dpc_meter_cover_bind.svh"
`include "mrt_dpc_power_cover_bind.svh"
`include "mrt_dpc_prochot_cover_bind.svh"
`include "mrt_dpc_sense_cover_bind.svh"
`include "mrt_dpc_throttle_cover_bind.svh"

// Proof property binds
`include "mrt_dpc_commit_formal_bind.svh"
`include "mrt_dpc_limit_formal_bind.svh"
`include "mrt_dpc_log_formal_bind.svh"
`include "mrt_dpc_throttle_formal_bind.svh"
