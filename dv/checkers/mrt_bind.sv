// Checker binds

`include "mrt_cal_bind.svh"
`include "mrt_cal_formal_bind.svh"
`include "mrt_fault_bind.svh"
`include "mrt_fault_log_formal_bind.svh"
`include "mrt_isense_bind.svh"
`include "mrt_ontime_bind.svh"
`include "mrt_ontime_formal_bind.svh"
`include "mrt_ref_bind.svh"
`include "mrt_regs_bind.svh"
`include "mrt_seq_bind.svh"
`include "mrt_seq_formal_bind.svh"
`include "mrt_vloop_bind.svh"

// Cover binds
`include "mrt_cal_cover_bind.svh"
`include "mrt_fault_cover_bind.svh"
`include "mrt_ontime_cover_bind.svh"
`include "mrt_regs_cover_bind.svh"
`include "mrt_seq_cover_bind.svh"
`include "mrt_vloop_cover_bind.svh"
