+incdir+dv/unit/ingress
+incdir+dv/sva
rtl/qps_pkg.sv
rtl/qps_rr_arb.sv
rtl/qps_ram_1r1w.sv
rtl/qps_ingress_credit.sv
rtl/qps_ingress_store.sv
rtl/qps_ingress_pack.sv
rtl/qps_ingress_track.sv
rtl/qps_ingress_rx.sv
rtl/qps_ingress.sv
dv/sva/qps_ingress_credit_props.sv
dv/sva/qps_ingress_credit_bind.sv
dv/unit/ingress/qps_tb_ingress_pkg.sv
dv/unit/ingress/qps_tb_ingress_unit.sv
dv/unit/ingress/tb_ingress.sv
