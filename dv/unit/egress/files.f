+incdir+dv/sva
rtl/qps_pkg.sv
rtl/qps_fifo.sv
rtl/qps_rr_arb.sv
rtl/qps_egress_path_queue.sv
rtl/qps_order_queue.sv
rtl/qps_egress_sched.sv
rtl/qps_egress_line.sv
rtl/qps_egress_build.sv
rtl/qps_egress_header.sv
rtl/qps_egress_fetch.sv
rtl/qps_egress_beat.sv
rtl/qps_egress.sv
dv/sva/qps_path_props.sv
dv/sva/qps_order_queue_props.sv
dv/sva/qps_order_queue_bind.sv
dv/sva/qps_egress_sched_props.sv
dv/sva/qps_egress_sched_bind.sv
dv/sva/qps_egress_sched_rr_props.sv
dv/sva/qps_egress_sched_rr_bind.sv
dv/sva/qps_egress_stale_props.sv
dv/sva/qps_egress_stale_bind.sv
dv/unit/egress/qps_tb_egress_env.sv
dv/unit/egress/tb_egress.sv
