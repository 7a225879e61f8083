# Rail state machine proofs
#
# step   each step against the rules with the limits free to change: FAULT_OFF
#        held for WAIT_US ticks, a restart response at MAX latches, one below
#        MAX counts once, the count rises only up to MAX, and CAL_DONE is held
#        from the CALIBRATE exit to the next OFF, with a lemma, by k-induction
#        at depth 2 (unbounded)
# bound  with MAX held, at most MAX off periods between clears, with lemmas,
#        by k-induction at depth 2 (unbounded)
# reach  a shutdown restart followed by the latch at MAX 1, found by a bounded
#        search of 12 steps that must fail

[tasks]
step
bound
reach

[options]
step: mode prove
step: depth 2
bound: mode prove
bound: depth 2
reach: mode bmc
reach: depth 12
reach: expect fail
timeout 300

[engines]
step: smtbmc bitwuzla
bound: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
step: read_slang -D MRT_RAIL_STEP mrt_pkg.sv mrt_fault_rail.sv mrt_fault_rail_props.sv --top mrt_fault_rail_props
bound: read_slang -D MRT_RAIL_BOUND mrt_pkg.sv mrt_fault_rail.sv mrt_fault_rail_props.sv --top mrt_fault_rail_props
reach: read_slang -D MRT_RAIL_REACH mrt_pkg.sv mrt_fault_rail.sv mrt_fault_rail_props.sv --top mrt_fault_rail_props
prep -top mrt_fault_rail_props

[files]
$MRT_RTL_ROOT/pkg/mrt_pkg.sv
$MRT_RTL_ROOT/fault/mrt_fault_rail.sv
dv/formal/mrt_fault_rail_props.sv
