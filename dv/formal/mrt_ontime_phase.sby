# On-time phase proofs
#
# check  the pulse against its count, armed and pulse-done, with lemmas, by
#        k-induction at depth 3 (unbounded)
# reach  a fine pulse that clears at its count with end of pulse seen and
#        reaches pulse-done, found by a bounded search of 12 steps that must
#        fail

[tasks]
check
reach

[options]
check: mode prove
check: depth 3
reach: mode bmc
reach: depth 12
reach: expect fail
timeout 300

[engines]
smtbmc yices

[script]
check: read_slang -D MRT_PULSE_CHECK mrt_pkg.sv mrt_sync.sv mrt_pulse_gate.sv mrt_ontime_phase.sv mrt_ontime_phase_model.sv mrt_ontime_phase_props.sv --top mrt_ontime_phase_props
reach: read_slang -D MRT_PULSE_REACH mrt_pkg.sv mrt_sync.sv mrt_pulse_gate.sv mrt_ontime_phase.sv mrt_ontime_phase_model.sv mrt_ontime_phase_props.sv --top mrt_ontime_phase_props
prep -top mrt_ontime_phase_props

[files]
$MRT_RTL_ROOT/pkg/mrt_pkg.sv
$MRT_RTL_ROOT/common/mrt_sync.sv
$MRT_RTL_ROOT/common/mrt_pulse_gate.sv
$MRT_RTL_ROOT/ontime/mrt_ontime_phase.sv
dv/checkers/mrt_ontime_phase_model.sv
dv/formal/mrt_ontime_phase_props.sv
