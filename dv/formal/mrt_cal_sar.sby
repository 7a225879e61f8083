# SAR proofs
#
# control   results, aborts, resets and the ring, by PDR (unbounded)
# bracket   every pass against its last three windows, with lemmas, by
#           k-induction at depth 24 (unbounded)
# progress  at most 11 windows per attempt with 32- to 40-cycle windows, with
#           lemmas, by k-induction at depth 24 (unbounded)
# reach     a pass with fixed timing, found by a bounded search of 230
#           steps that must fail

[tasks]
control
bracket
progress
reach

[options]
control: mode prove
bracket: mode prove
bracket: depth 24
progress: mode prove
progress: depth 24
reach: mode bmc
reach: depth 230
reach: expect fail
timeout 480

[engines]
control: abc pdr
bracket: smtbmc yices
progress: smtbmc yices
reach: abc bmc3

[script]
control: read_slang -D MRT_SAR_CONTROL mrt_pkg.sv mrt_cal_sar.sv mrt_cal_sar_props.sv --top mrt_cal_sar_props
bracket: read_slang -D MRT_SAR_BRACKET -D MRT_SAR_LEMMAS mrt_pkg.sv mrt_cal_sar.sv mrt_cal_sar_props.sv --top mrt_cal_sar_props
progress: read_slang -D MRT_SAR_PROGRESS -D MRT_SAR_LEMMAS -D MRT_SAR_LONG_WINDOWS mrt_pkg.sv mrt_cal_sar.sv mrt_cal_sar_props.sv --top mrt_cal_sar_props
reach: read_slang -D MRT_SAR_REACH mrt_pkg.sv mrt_cal_sar.sv mrt_cal_sar_props.sv --top mrt_cal_sar_props
prep -top mrt_cal_sar_props

[files]
$MRT_RTL_ROOT/pkg/mrt_pkg.sv
$MRT_RTL_ROOT/cal/mrt_cal_sar.sv
dv/formal/mrt_cal_sar_props.sv
