[tasks]
small_prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . qps_pkg.sv qps_fifo.sv qps_rr_arb.sv qps_ram_1r1w.sv qps_tlp_gen_store.sv qps_tlp_gen.sv qps_tlp_gen_read_props.sv qps_tlp_gen_read_bind.sv qps_fv_tlp_gen_read.sv --top qps_fv_tlp_gen_read
prep -top qps_fv_tlp_gen_read

[files]
rtl/qps_pkg.sv
rtl/qps_fifo.sv
rtl/qps_rr_arb.sv
rtl/qps_ram_1r1w.sv
rtl/qps_tlp_gen_store.sv
rtl/qps_tlp_gen.sv
dv/sva/qps_fv_defs.svh
dv/sva/qps_tlp_gen_read_props.sv
dv/sva/qps_tlp_gen_read_bind.sv
formal/qps_fv_tlp_gen_read.sv
