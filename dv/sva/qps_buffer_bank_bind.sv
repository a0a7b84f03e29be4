// Buffer bank property binding

bind qps_buffer_bank qps_buffer_bank_props #(
    .ROWS(ROWS)
) u_buffer_bank_props (
    .clk(clk),
    .rst_n(rst_n),
    .eligible(eligible),
    .alloc(alloc),
    .write_next(write_next),
    .write_next_row(write_next_row),
    .free_set(free_set),
    .free_map(free_map)
);
