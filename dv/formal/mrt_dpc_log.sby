# Event log proofs, one domain (eight sources)
#
# check  count, drops and strobes against the model, and a freely chosen
#        written request that keeps its place and reaches the head unchanged,
#        with lemmas, by k-induction at depth 1 (unbounded)
# reach  a full log that drops and a followed entry written behind three
#        others that reaches the head, found by a bounded search of 24 steps
#        that must fail
#
# Copies of the log whose room ignored a pop of the same cycle, or that placed
# one cycle's requests in reverse source order, failed log_drops at step 4 and
# log_entry_at_head at step 2 of bounded searches without the lemmas.

[tasks]
check
reach

[options]
check: mode prove
check: depth 1
reach: mode bmc
reach: depth 24
reach: expect fail
timeout 300

[engines]
smtbmc bitwuzla

[script]
check: read_slang -D MRT_DPC_LOG_LEMMAS mrt_dpc_pkg.sv mrt_dpc_log.sv mrt_dpc_log_props.sv --top mrt_dpc_log_props
reach: read_slang -D MRT_DPC_LOG_REACH mrt_dpc_pkg.sv mrt_dpc_log.sv mrt_dpc_log_props.sv --top mrt_dpc_log_props
prep -top mrt_dpc_log_props

[files]
$MRT_RTL_ROOT/dpc/pkg/mrt_dpc_pkg.sv
$MRT_RTL_ROOT/dpc/log/mrt_dpc_log.sv
dv/formal/mrt_dpc_log_props.sv
