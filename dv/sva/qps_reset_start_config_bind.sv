// Reset start property binding of the configuration unit

bind qps_config qps_reset_start_props #(
    .CONTAIN(1'b0)
) u_reset_start_props (
    .clk(clk),
    .rst_n(rst_n),
    .fc_enable(1'b0),
    .settle(2'd0),
    .reg_valid(reg_valid)
);
