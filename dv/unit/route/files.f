rtl/qps_pkg.sv
rtl/qps_route.sv
dv/unit/route/tb_route.sv
