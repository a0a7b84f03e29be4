+incdir+dv/sva
rtl/qps_pkg.sv
rtl/qps_fifo.sv
rtl/qps_rr_arb.sv
rtl/qps_ram_1r1w.sv
rtl/qps_tlp_gen_store.sv
rtl/qps_tlp_gen.sv
dv/sva/qps_tlp_gen_read_props.sv
dv/sva/qps_tlp_gen_read_bind.sv
dv/unit/tlp_gen/qps_tb_tlp_gen_env.sv
dv/unit/tlp_gen/tb_tlp_gen.sv
