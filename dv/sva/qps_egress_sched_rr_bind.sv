// Egress scheduler round-robin property binding

bind qps_egress_sched qps_egress_sched_rr_props #(
    .CFG (CFG),
    .PORT(PORT)
) u_egress_sched_rr_props (
    .clk(clk),
    .rst_n(rst_n),
    .head_valid(head_valid),
    .head_token(head_token),
    .head_order_ok(head_order_ok),
    .head_removed(head_removed),
    .pop(pop),
    .pick_valid(pick_valid),
    .pick_drain(pick_drain),
    .pick_src(pick_src),
    .pick_cls(pick_cls),
    .pick_token(pick_token),
    .open(open),
    .room(room),
    .live_in(live_in),
    .weights(weights),
    .fc_limit(fc_limit),
    .fc_inf(fc_inf),
    .fc_limit_valid(fc_limit_valid),
    .restore_valid(restore_valid),
    .restore_cls(restore_cls),
    .restore_data(restore_data)
);
