// Ingress credit property binding

bind qps_ingress_credit qps_ingress_credit_props #(
    .CFG   (CFG),
    .PORT  (PORT),
    .HDR_W (HDR_W),
    .DATA_W(DATA_W)
) u_ingress_credit_props (
    .clk(clk),
    .rst_n(rst_n),
    .fc_enable(fc_enable),
    .fc_valid(fc_valid),
    .hdr_alloc(hdr_alloc),
    .data_alloc(data_alloc),
    .count_valid(count_valid),
    .count_cls(count_cls),
    .count_data(count_data),
    .return_hdr(return_hdr),
    .return_data(return_data),
    .pool_req(pool_req),
    .pool_gnt(pool_gnt),
    .pool_low(pool_low),
    .hdr_in_use(hdr_in_use),
    .size(size),
    .data_in_use(data_in_use),
    .returned_hdr(returned_hdr),
    .returned_data(returned_data),
    .grow_asked(grow_asked),
    .grow_answer(grow_answer),
    .grow_cls(grow_cls)
);
