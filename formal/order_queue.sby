[tasks]
port_posted_request
port_posted_completion
port_path_bmc
generator_path

[options]
~port_path_bmc: mode prove
port_path_bmc: mode bmc
port_path_bmc: depth 8

[engines]
~port_path_bmc: abc pdr
port_path_bmc: smtbmc bitwuzla

[script]
port_path_bmc: read_slang -D FORMAL -D SYNTHESIS -D QPS_FV_SOURCE=0 -I . qps_pkg.sv qps_egress_path_queue.sv qps_order_queue.sv qps_path_props.sv qps_order_queue_props.sv qps_fv_order_queue.sv --top qps_fv_order_queue
port_posted_request: read_slang -D FORMAL -D SYNTHESIS -D QPS_FV_SOURCE=0 -D QPS_FV_IDLE_CLASS=2 -I . qps_pkg.sv qps_egress_path_queue.sv qps_order_queue.sv qps_path_props.sv qps_order_queue_props.sv qps_fv_order_queue.sv --top qps_fv_order_queue
port_posted_completion: read_slang -D FORMAL -D SYNTHESIS -D QPS_FV_SOURCE=0 -D QPS_FV_IDLE_CLASS=1 -I . qps_pkg.sv qps_egress_path_queue.sv qps_order_queue.sv qps_path_props.sv qps_order_queue_props.sv qps_fv_order_queue.sv --top qps_fv_order_queue
generator_path: read_slang -D FORMAL -D SYNTHESIS -D QPS_FV_SOURCE=2 -I . qps_pkg.sv qps_egress_path_queue.sv qps_order_queue.sv qps_path_props.sv qps_order_queue_props.sv qps_fv_order_queue.sv --top qps_fv_order_queue
prep -top qps_fv_order_queue

[files]
rtl/qps_pkg.sv
rtl/qps_egress_path_queue.sv
rtl/qps_order_queue.sv
dv/sva/qps_fv_defs.svh
dv/sva/qps_path_props.sv
dv/sva/qps_order_queue_props.sv
formal/qps_fv_order_queue.sv
