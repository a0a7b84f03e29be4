[tasks]
rows8

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
rows8: read_slang -D FORMAL -D SYNTHESIS -I . qps_ram_1p.sv qps_buffer_bank.sv qps_buffer_bank_props.sv qps_fv_buffer_bank.sv --top qps_fv_buffer_bank -G ROWS=8
prep -top qps_fv_buffer_bank

[files]
rtl/qps_ram_1p.sv
rtl/qps_buffer_bank.sv
dv/sva/qps_fv_defs.svh
dv/sva/qps_buffer_bank_props.sv
formal/qps_fv_buffer_bank.sv
