# Cause log proofs
#
# check    the log against its reference model with three slots, with lemmas,
#          by k-induction at depth 1 (unbounded)
# latency  no slot waits more than three cycles while each slot is raised at
#          most once in any three cycles, by PDR (unbounded)
# reach    a full log, a drop of each kind and a pop of the full log, found by
#          a bounded search of 26 steps that must fail

[tasks]
check
latency
reach

[options]
check: mode prove
check: depth 1
latency: mode prove
reach: mode bmc
reach: depth 26
reach: expect fail
timeout 300

[engines]
check: smtbmc bitwuzla
latency: abc pdr
reach: smtbmc bitwuzla

[script]
check: read_slang -D MRT_LOG_CHECK mrt_pkg.sv mrt_fault_log.sv mrt_fault_log_model.sv mrt_fault_log_props.sv --top mrt_fault_log_props
latency: read_slang -D MRT_LOG_LATENCY mrt_pkg.sv mrt_fault_log.sv mrt_fault_log_model.sv mrt_fault_log_props.sv --top mrt_fault_log_props
reach: read_slang -D MRT_LOG_REACH mrt_pkg.sv mrt_fault_log.sv mrt_fault_log_model.sv mrt_fault_log_props.sv --top mrt_fault_log_props
prep -top mrt_fault_log_props

[files]
$MRT_RTL_ROOT/pkg/mrt_pkg.sv
$MRT_RTL_ROOT/fault/mrt_fault_log.sv
dv/checkers/mrt_fault_log_model.sv
dv/formal/mrt_fault_log_props.sv
