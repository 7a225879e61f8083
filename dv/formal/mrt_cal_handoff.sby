# Trim hand-off proofs
#
# check  every property with its lemmas, by k-induction at depth 8 (unbounded)
# reach  a drained line after a pass, a delta and an aborted recalibration,
#        found by a bounded search of 24 steps that must fail

[tasks]
check
reach

[options]
check: mode prove
check: depth 8
reach: mode bmc
reach: depth 24
reach: expect fail
timeout 300

[engines]
smtbmc yices

[script]
check: read_slang -D MRT_HANDOFF_CHECK mrt_pkg.sv mrt_cal_handoff.sv mrt_cal_handoff_props.sv --top mrt_cal_handoff_props
reach: read_slang -D MRT_HANDOFF_REACH mrt_pkg.sv mrt_cal_handoff.sv mrt_cal_handoff_props.sv --top mrt_cal_handoff_props
prep -top mrt_cal_handoff_props

[files]
$MRT_RTL_ROOT/pkg/mrt_pkg.sv
$MRT_RTL_ROOT/cal/mrt_cal_handoff.sv
dv/formal/mrt_cal_handoff_props.sv
