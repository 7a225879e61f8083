// Murter-DPC bound checkers

// Read with -F after rtl/mrt_dpc.f

// Checker modules
mrt_dpc_log_chk.sv
mrt_dpc_regs_chk.sv

// Binds
+incdir+.
mrt_dpc_bind.sv
