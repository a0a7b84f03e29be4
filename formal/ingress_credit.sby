[tasks]
upstream_bmc
downstream_bmc
upstream_prove

[options]
~upstream_prove: mode bmc
~upstream_prove: depth 6
upstream_prove: mode prove
upstream_prove: depth 4

[engines]
smtbmc bitwuzla

[script]
upstream_bmc: read_slang -D FORMAL -D SYNTHESIS -I . qps_pkg.sv qps_ingress_credit.sv qps_ingress_credit_props.sv qps_ingress_credit_bind.sv qps_fv_ingress_credit.sv --top qps_fv_ingress_credit -G PORT=0
downstream_bmc: read_slang -D FORMAL -D SYNTHESIS -I . qps_pkg.sv qps_ingress_credit.sv qps_ingress_credit_props.sv qps_ingress_credit_bind.sv qps_fv_ingress_credit.sv --top qps_fv_ingress_credit -G PORT=1
upstream_prove: read_slang -D FORMAL -D SYNTHESIS -I . qps_pkg.sv qps_ingress_credit.sv qps_ingress_credit_props.sv qps_ingress_credit_bind.sv qps_fv_ingress_credit.sv --top qps_fv_ingress_credit -G PORT=0
prep -top qps_fv_ingress_credit

[files]
rtl/qps_pkg.sv
rtl/qps_ingress_credit.sv
dv/sva/qps_fv_defs.svh
dv/sva/qps_ingress_credit_props.sv
dv/sva/qps_ingress_credit_bind.sv
formal/qps_fv_ingress_credit.sv
