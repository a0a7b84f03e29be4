// Order queue property binding

bind qps_order_queue qps_order_queue_props #(
    .CFG (CFG),
    .PORT(PORT),
    .DEPTH_LIMIT(DEPTH_LIMIT)
) u_order_queue_props (
    .clk(clk),
    .rst_n(rst_n),
    .enq_in(enq_in),
    .takeback_req(takeback_req),
    .takeback_rsp(takeback_rsp),
    .pop(pop),
    .head_valid(head_valid),
    .head_token(head_token),
    .head_order_ok(head_order_ok),
    .fresh(fresh),
    .stale_queued()
);
