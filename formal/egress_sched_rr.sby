[tasks]
bound_prove

[options]
mode prove
depth 16

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I . qps_pkg.sv qps_rr_arb.sv qps_egress_sched.sv qps_egress_sched_rr_props.sv qps_fv_egress_sched_rr.sv --top qps_fv_egress_sched_rr -G DECISIONS=7 -G MIN_DATA_CREDITS=31
prep -top qps_fv_egress_sched_rr

[files]
rtl/qps_pkg.sv
rtl/qps_rr_arb.sv
rtl/qps_egress_sched.sv
dv/sva/qps_fv_defs.svh
dv/sva/qps_egress_sched_rr_props.sv
formal/qps_fv_egress_sched_rr.sv
