# Throttle arbiter proofs, two domains
#
# check  the request, hold and release, boost and PROCHOT properties with
#        lemmas, by k-induction at depth 3 (unbounded)
# reach  a fall of two levels, each after its hold and release, found by a
#        bounded search of 16 steps that must fail
#
# A copy of the arbiter whose release counter was not cleared at a fall failed
# thr_hold_release_wait at step 5 of a bounded search without the lemmas.

[tasks]
check
reach

[options]
check: mode prove
check: depth 3
reach: mode bmc
reach: depth 16
reach: expect fail
timeout 300

[engines]
smtbmc yices

[script]
check: read_slang -D MRT_DPC_THR_LEMMAS mrt_dpc_pkg.sv mrt_dpc_throttle_domain.sv mrt_dpc_throttle.sv mrt_dpc_throttle_props.sv --top mrt_dpc_throttle_props
reach: read_slang -D MRT_DPC_THR_REACH mrt_dpc_pkg.sv mrt_dpc_throttle_domain.sv mrt_dpc_throttle.sv mrt_dpc_throttle_props.sv --top mrt_dpc_throttle_props
prep -top mrt_dpc_throttle_props

[files]
$MRT_RTL_ROOT/dpc/pkg/mrt_dpc_pkg.sv
$MRT_RTL_ROOT/dpc/throttle/mrt_dpc_throttle_domain.sv
$MRT_RTL_ROOT/dpc/throttle/mrt_dpc_throttle.sv
dv/formal/mrt_dpc_throttle_props.sv
