// Murter-COT bound checkers

// Read with -F after rtl/mrt.f

// Checker modules
mrt_cal_chk.sv
mrt_cal_formal_chk.sv
mrt_fault_chk.sv
mrt_fault_log_formal_chk.sv
mrt_fault_log_model.sv
mrt_isense_chk.sv
mrt_ontime_chk.sv
mrt_ontime_formal_chk.sv
mrt_ontime_phase_model.sv
mrt_ref_chk.sv
mrt_regs_chk.sv
mrt_seq_chk.sv
mrt_seq_formal_chk.sv
mrt_seq_pick_model.sv
mrt_seq_takeout_model.sv
mrt_vloop_chk.sv

// Cover modules
mrt_cal_handoff_cover.sv
mrt_cal_sar_cover.sv
mrt_cal_track_cover.sv
mrt_fault_cover.sv
mrt_ontime_cover.sv
mrt_regs_cover.sv
mrt_seq_cover.sv
mrt_vloop_cover.sv

// Binds
+incdir+.
mrt_bind.sv
