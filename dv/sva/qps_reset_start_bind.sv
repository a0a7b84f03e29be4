// Reset start property binding of the containment state

bind qps_contain_port qps_reset_start_props #(
    .CONTAIN   (1'b1),
    .SETTLE_MAX(SETTLE_MAX)
) u_reset_start_props (
    .clk(clk),
    .rst_n(rst_n),
    .fc_enable(fc_enable),
    .settle(settle),
    .reg_valid(1'b0)
);
