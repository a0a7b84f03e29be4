// Egress stale-token property binding

bind qps_egress qps_egress_stale_props #(
    .CFG(CFG),
    .PORT(PORT),
    .enq_t(enq_t),
    .takeback_req_t(takeback_req_t),
    .token_t(qps_token_t)
) u_egress_stale_props (
    .clk(clk),
    .rst_n(rst_n),
    .port_open(port_open),
    .room(room),
    .enq_in(enq_stamped),
    .takeback_req(takeback_req),
    .taken(u_queue.taken),
    .head_valid(sched_valid),
    .head_token(head_token),
    .pop(pop),
    .pick_valid(pick_valid),
    .pick_drain(pick_drain),
    .pick_src(pick_src),
    .pick_cls(pick_cls),
    .pick_token(pick_token),
    .pick_charged(u_sched.pick_of_cls != '0),
    .tx_stale(accept && u_fetch.ctx[accept_ctx].token.stale),
    .fresh_queued(queue_fresh)
);
