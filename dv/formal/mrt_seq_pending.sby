# Pending trigger proofs
#
# check  the pending request, the pick against the pick model and the timing
#        safe point, without shedding, with lemmas, by k-induction at depth 4
#        (unbounded)
# shed   the same in the build with shedding
# reach  a trigger merged into a held request that a start then serves, found
#        by a bounded search of 12 steps that must fail
# safe   a timing safe point while a request is held, found by a bounded
#        search of 12 steps that must fail

[tasks]
check
shed
reach
safe

[options]
check: mode prove
check: depth 4
shed: mode prove
shed: depth 4
reach: mode bmc
reach: depth 12
reach: expect fail
safe: mode bmc
safe: depth 12
safe: expect fail
timeout 300

[engines]
smtbmc yices

[script]
check: read_slang -D MRT_SEQ_PENDING mrt_pkg.sv mrt_phase_seq_takeout.sv mrt_phase_seq_shed.sv mrt_phase_seq.sv mrt_seq_pick_model.sv mrt_seq_takeout_model.sv mrt_phase_seq_props.sv --top mrt_phase_seq_props
shed: read_slang -D MRT_SEQ_SHED -D MRT_SEQ_PENDING mrt_pkg.sv mrt_phase_seq_takeout.sv mrt_phase_seq_shed.sv mrt_phase_seq.sv mrt_seq_pick_model.sv mrt_seq_takeout_model.sv mrt_phase_seq_props.sv --top mrt_phase_seq_props
reach: read_slang -D MRT_SEQ_PENDING_REACH mrt_pkg.sv mrt_phase_seq_takeout.sv mrt_phase_seq_shed.sv mrt_phase_seq.sv mrt_seq_pick_model.sv mrt_seq_takeout_model.sv mrt_phase_seq_props.sv --top mrt_phase_seq_props
safe: read_slang -D MRT_SEQ_SAFE_REACH mrt_pkg.sv mrt_phase_seq_takeout.sv mrt_phase_seq_shed.sv mrt_phase_seq.sv mrt_seq_pick_model.sv mrt_seq_takeout_model.sv mrt_phase_seq_props.sv --top mrt_phase_seq_props
prep -top mrt_phase_seq_props

[files]
$MRT_RTL_ROOT/pkg/mrt_pkg.sv
$MRT_RTL_ROOT/seq/mrt_phase_seq_takeout.sv
$MRT_RTL_ROOT/seq/mrt_phase_seq_shed.sv
$MRT_RTL_ROOT/seq/mrt_phase_seq.sv
dv/checkers/mrt_seq_pick_model.sv
dv/checkers/mrt_seq_takeout_model.sv
dv/formal/mrt_phase_seq_props.sv
