[tasks]
start_prove

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I . qps_pkg.sv qps_fifo.sv qps_config_bridge.sv qps_config_interrupt.sv qps_config.sv qps_contain_port.sv qps_reset_start_props.sv qps_reset_start_bind.sv qps_reset_start_config_bind.sv qps_fv_ingress_start.sv --top qps_fv_ingress_start
prep -top qps_fv_ingress_start

[files]
rtl/qps_pkg.sv
rtl/qps_fifo.sv
rtl/qps_config_bridge.sv
rtl/qps_config_interrupt.sv
rtl/qps_config.sv
rtl/qps_contain_port.sv
dv/sva/qps_fv_defs.svh
dv/sva/qps_reset_start_props.sv
dv/sva/qps_reset_start_bind.sv
dv/sva/qps_reset_start_config_bind.sv
formal/qps_fv_ingress_start.sv
