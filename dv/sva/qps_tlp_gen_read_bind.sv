// Generator header-read property binding

bind qps_tlp_gen qps_tlp_gen_read_props #(
    .NSRC(NSRC)
) u_tlp_gen_read_props (
    .clk(clk),
    .rst_n(rst_n),
    .read_present(read_present),
    .read_src(read_head.src)
);
