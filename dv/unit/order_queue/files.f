+incdir+dv/sva
rtl/qps_pkg.sv
rtl/qps_egress_path_queue.sv
rtl/qps_order_queue.sv
dv/sva/qps_path_props.sv
dv/sva/qps_order_queue_props.sv
dv/sva/qps_order_queue_bind.sv
dv/unit/order_queue/qps_tb_order_queue_env.sv
dv/unit/order_queue/tb_order_queue.sv
