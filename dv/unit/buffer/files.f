+incdir+dv/sva
rtl/qps_pkg.sv
rtl/qps_fifo.sv
rtl/qps_ram_1p.sv
rtl/qps_buffer_alloc.sv
rtl/qps_buffer_bank.sv
rtl/qps_buffer_pool.sv
rtl/qps_buffer.sv
dv/sva/qps_buffer_bank_props.sv
dv/sva/qps_buffer_bank_bind.sv
dv/unit/buffer/tb_buffer_env.sv
dv/unit/buffer/tb_buffer.sv
