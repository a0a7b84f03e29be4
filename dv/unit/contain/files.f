rtl/qps_pkg.sv
rtl/qps_rr_arb.sv
rtl/qps_contain_port.sv
rtl/qps_contain.sv
dv/unit/contain/qps_tb_contain_env.sv
dv/unit/contain/tb_contain.sv
