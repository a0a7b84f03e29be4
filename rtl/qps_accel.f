rtl/qps_pkg.sv
rtl/qps_reset_sync.sv
rtl/qps_fifo.sv
rtl/qps_rr_arb.sv
rtl/qps_ram_1p.sv
rtl/qps_ram_1r1w.sv
rtl/qps_buffer_alloc.sv
rtl/qps_buffer_bank.sv
rtl/qps_buffer_pool.sv
rtl/qps_config_bridge.sv
rtl/qps_config_interrupt.sv
rtl/qps_contain_port.sv
rtl/qps_egress_beat.sv
rtl/qps_egress_line.sv
rtl/qps_egress_build.sv
rtl/qps_egress_header.sv
rtl/qps_egress_fetch.sv
rtl/qps_egress_path_queue.sv
rtl/qps_egress_sched.sv
rtl/qps_ingress_credit.sv
rtl/qps_ingress_pack.sv
rtl/qps_ingress_store.sv
rtl/qps_ingress_track.sv
rtl/qps_order_queue.sv
rtl/qps_tlp_gen.sv
rtl/qps_tlp_gen_store.sv
rtl/qps_route.sv
rtl/qps_ingress_rx.sv
rtl/qps_ingress.sv
rtl/qps_buffer.sv
rtl/qps_egress.sv
rtl/qps_config.sv
rtl/qps_contain.sv
rtl/qps_switch.sv
rtl/qps_switch_accel.sv
