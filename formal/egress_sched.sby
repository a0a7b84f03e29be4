[tasks]
upstream_bmc

[options]
mode bmc
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I . qps_pkg.sv qps_rr_arb.sv qps_egress_sched.sv qps_egress_sched_props.sv qps_fv_egress_sched.sv --top qps_fv_egress_sched
prep -top qps_fv_egress_sched

[files]
rtl/qps_pkg.sv
rtl/qps_rr_arb.sv
rtl/qps_egress_sched.sv
dv/sva/qps_fv_defs.svh
dv/sva/qps_egress_sched_props.sv
formal/qps_fv_egress_sched.sv
