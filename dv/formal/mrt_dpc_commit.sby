# Shadow commit proofs, two domains
#
# check  pending flags, applies at the safe point or a forced commit, live
#        copies held otherwise and the event close, by k-induction at depth 2
#        (unbounded)
# reach  a throttle group that waits for its safe point and applies, and a
#        commit that lands on an apply, found by a bounded search of 8 steps
#        that must fail
#
# A copy of the commit unit whose throttle safe point always held failed
# commit_thr_held at step 3 of a bounded search.

[tasks]
check
reach

[options]
check: mode prove
check: depth 2
reach: mode bmc
reach: depth 8
reach: expect fail
timeout 300

[engines]
smtbmc yices

[script]
check: read_slang mrt_dpc_pkg.sv mrt_dpc_regs_pkg.sv mrt_dpc_regs_commit.sv mrt_dpc_commit_props.sv --top mrt_dpc_commit_props
reach: read_slang -D MRT_DPC_COMMIT_REACH mrt_dpc_pkg.sv mrt_dpc_regs_pkg.sv mrt_dpc_regs_commit.sv mrt_dpc_commit_props.sv --top mrt_dpc_commit_props
prep -top mrt_dpc_commit_props

[files]
$MRT_RTL_ROOT/dpc/pkg/mrt_dpc_pkg.sv
$MRT_RTL_ROOT/dpc/regs/mrt_dpc_regs_pkg.sv
$MRT_RTL_ROOT/dpc/regs/mrt_dpc_regs_commit.sv
dv/formal/mrt_dpc_commit_props.sv
