+incdir+dv/tb
dv/tb/qps_tb_if.sv
dv/tb/qps_tb_pkg.sv
dv/tb/qps_tb_cover.sv
dv/tb/qps_tb_top.sv
dv/tb/qps_tb_regs_dpi.c
