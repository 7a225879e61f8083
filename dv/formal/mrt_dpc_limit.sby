# Limiter cap proofs, one domain
#
# The PI engine runs as it is, with limits, averages and gains free in every
# cycle.
#
# check  cap floor, software maximum, fail-safe cap, raise limit, one change
#        per pass and the update strobe, with lemmas, by k-induction at
#        depth 2 (unbounded)
# reach  a cap that falls and then rises by exactly its raise step, found by
#        a bounded search of 30 steps that must fail
#
# Copies of the limiter whose cap skipped the rate limit, or whose bound left
# out the fail-safe cap, failed lim_raise_limit at step 23 and
# lim_cap_failsafe at step 11 of bounded searches without the lemmas.

[tasks]
check
reach

[options]
check: mode prove
check: depth 2
reach: mode bmc
reach: depth 30
reach: expect fail
timeout 300

[engines]
smtbmc yices

[script]
check: read_slang -D MRT_DPC_LIM_LEMMAS mrt_dpc_pkg.sv mrt_dpc_limit_pi.sv mrt_dpc_limit.sv mrt_dpc_limit_props.sv --top mrt_dpc_limit_props
reach: read_slang -D MRT_DPC_LIM_REACH mrt_dpc_pkg.sv mrt_dpc_limit_pi.sv mrt_dpc_limit.sv mrt_dpc_limit_props.sv --top mrt_dpc_limit_props
prep -top mrt_dpc_limit_props

[files]
$MRT_RTL_ROOT/dpc/pkg/mrt_dpc_pkg.sv
$MRT_RTL_ROOT/dpc/limit/mrt_dpc_limit_pi.sv
$MRT_RTL_ROOT/dpc/limit/mrt_dpc_limit.sv
dv/formal/mrt_dpc_limit_props.sv
