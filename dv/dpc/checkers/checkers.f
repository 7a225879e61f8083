// Murter-DPC bound checkers

// Read with -F after rtl/mrt_dpc.f

// Checker modules
mrt_dpc_commit_formal_chk.sv
mrt_dpc_droop_chk.sv
mrt_dpc_limit_chk.sv
mrt_dpc_limit_formal_chk.sv
mrt_dpc_limit_pi_chk.sv
mrt_dpc_log_chk.sv
mrt_dpc_log_formal_chk.sv
mrt_dpc_power_chk.sv
mrt_dpc_regs_chk.sv
mrt_dpc_sense_chk.sv
mrt_dpc_throttle_chk.sv
mrt_dpc_throttle_formal_chk.sv

// Cover modules
mrt_dpc_commit_cover.sv
mrt_dpc_droop_cover.sv
mrt_dpc_limit_cover.sv
mrt_dpc_log_cover.sv
mrt_dpc_meter_cover.sv
mrt_dpc_power_cover.sv
mrt_dpc_prochot_cover.sv
mrt_dpc_sense_cover.sv
mrt_dpc_throttle_cover.sv

// Binds
+incdir+.
mrt_dpc_bind.sv
