+incdir+dv/sva
rtl/qps_pkg.sv
rtl/qps_fifo.sv
rtl/qps_config_bridge.sv
rtl/qps_config_interrupt.sv
rtl/qps_config.sv
dv/sva/qps_reset_start_props.sv
dv/sva/qps_reset_start_config_bind.sv
dv/unit/config/tb_config_env.sv
dv/unit/config/tb_config.sv
