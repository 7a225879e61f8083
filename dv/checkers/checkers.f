// Murter-COT bound checkers

// Read with -F after rtl/mrt.f

// Checker modules
mrt_cal_chk.sv
mrt_cal_formal_chk.sv
mrt_fault_chk.sv
mrt_fault_log_formal_chk.sv
mrt_isense_chk.sv
mrt_ontime_chk.sv
mrt_ontime_formal_chk.sv
mrt_ref_chk.sv
mrt_regs_chk.sv
mrt_seq_chk.sv
mrt_vloop_chk.sv

// Binds
+incdir+.
mrt_bind.sv
