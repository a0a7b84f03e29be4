[tasks]
narrow_prove
narrow_cover

[options]
narrow_prove: mode prove
narrow_prove: depth 4
narrow_cover: mode cover
narrow_cover: depth 12

[engines]
narrow_prove: smtbmc yices
narrow_cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I . qps_pkg.sv qps_ingress_credit.sv qps_ingress_credit_props.sv qps_ingress_credit_bind.sv qps_fv_ingress_credit.sv --top qps_fv_ingress_credit
prep -top qps_fv_ingress_credit

[files]
rtl/qps_pkg.sv
rtl/qps_ingress_credit.sv
dv/sva/qps_fv_defs.svh
dv/sva/qps_ingress_credit_props.sv
dv/sva/qps_ingress_credit_bind.sv
formal/qps_fv_ingress_credit.sv
