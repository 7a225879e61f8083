# Take-out state proofs
#
# check  the take-out states, strobes and stage enables against the take-out
#        model, without shedding, with lemmas, by k-induction at depth 10
#        (unbounded)
# shed   the same in the build with shedding
# reach  a cancelled drain, and a take-out that recalibrates, ends and returns
#        with its stage enabled, found by a bounded search of 24 steps that
#        must fail

[tasks]
check
shed
reach

[options]
check: mode prove
check: depth 10
shed: mode prove
shed: depth 10
reach: mode bmc
reach: depth 24
reach: expect fail
timeout 300

[engines]
smtbmc yices

[script]
check: read_slang -D MRT_SEQ_TAKEOUT mrt_pkg.sv mrt_phase_seq_takeout.sv mrt_phase_seq_shed.sv mrt_phase_seq.sv mrt_seq_pick_model.sv mrt_seq_takeout_model.sv mrt_phase_seq_props.sv --top mrt_phase_seq_props
shed: read_slang -D MRT_SEQ_SHED -D MRT_SEQ_TAKEOUT mrt_pkg.sv mrt_phase_seq_takeout.sv mrt_phase_seq_shed.sv mrt_phase_seq.sv mrt_seq_pick_model.sv mrt_seq_takeout_model.sv mrt_phase_seq_props.sv --top mrt_phase_seq_props
reach: read_slang -D MRT_SEQ_TAKEOUT_REACH mrt_pkg.sv mrt_phase_seq_takeout.sv mrt_phase_seq_shed.sv mrt_phase_seq.sv mrt_seq_pick_model.sv mrt_seq_takeout_model.sv mrt_phase_seq_props.sv --top mrt_phase_seq_props
prep -top mrt_phase_seq_props

[files]
$MRT_RTL_ROOT/pkg/mrt_pkg.sv
$MRT_RTL_ROOT/seq/mrt_phase_seq_takeout.sv
$MRT_RTL_ROOT/seq/mrt_phase_seq_shed.sv
$MRT_RTL_ROOT/seq/mrt_phase_seq.sv
dv/checkers/mrt_seq_pick_model.sv
dv/checkers/mrt_seq_takeout_model.sv
dv/formal/mrt_phase_seq_props.sv
