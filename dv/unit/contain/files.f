+incdir+dv/sva
rtl/qps_pkg.sv
rtl/qps_rr_arb.sv
rtl/qps_contain_port.sv
rtl/qps_contain.sv
dv/sva/qps_reset_start_props.sv
dv/sva/qps_reset_start_bind.sv
dv/unit/contain/qps_tb_contain_env.sv
dv/unit/contain/tb_contain.sv
