// Ingress unit harness

module qps_tb_ingress_unit
  import qps_pkg::*;
  import qps_tb_ingress_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter string NAME = "ingress",
    localparam int unsigned WIDTH = qps_port_width(CFG, PORT),
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned NSRC = NPORTS + 1
) (
    input  logic        clk,
    input  int unsigned seed,
    output logic        done,
    output int          passed,
    output int          failed
);

  localparam qps_fc_t CREDITS = qps_port_credits(CFG, PORT);
  localparam int unsigned GAP_LIMIT = CFG.rx_gap_limit;
  localparam int unsigned FC_RESET_LIMIT = 128;
  localparam int unsigned FC_RESTART_LIMIT = 1000;
  localparam int unsigned DRAIN_LIMIT = 20000;

  // Ports of the unit
  logic rst_n;
  logic rx_valid;
  logic rx_sop;
  logic rx_eop;
  logic rx_nullify;
  logic [WIDTH-1:0] rx_data;
  logic [QPS_DWORDS_W-1:0] rx_dwords;
  logic link_up;
  logic fc_valid;
  qps_fc_t fc_adv;
  logic fc_enable;
  logic contain_drop;
  logic self_close;
  logic quiescent;
  qps_snap_t snap;
  qps_route_req_t route_req;
  qps_route_rsp_t route_rsp;
  qps_enq_t enq;
  qps_takeback_req_t takeback_req;
  qps_takeback_rsp_t takeback_rsp[NPORTS];
  qps_live_t live;
  qps_hdr_rd_req_t hdr_rd_req[NSRC];
  logic hdr_rd_gnt[NSRC];
  qps_hdr_rd_rsp_t hdr_rd_rsp;
  qps_release_t release_in[NSRC];
  qps_line_wr_t line_wr;
  qps_line_ref_t line_wr_done;
  qps_line_ref_t line_free;
  qps_pool_req_t pool_req;
  logic pool_gnt;
  logic pool_low;
  qps_gen_req_t gen_req;
  qps_cfg_req_t cfg_req;
  qps_log_rec_t log_rec;
  qps_rx_event_t rx_event;
  logic poison_arm;

  qps_ingress #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_valid(rx_valid),
      .rx_sop(rx_sop),
      .rx_eop(rx_eop),
      .rx_nullify(rx_nullify),
      .rx_data(rx_data),
      .rx_dwords(rx_dwords),
      .link_up(link_up),
      .fc_valid(fc_valid),
      .fc_adv(fc_adv),
      .fc_enable(fc_enable),
      .contain_drop(contain_drop),
      .quiescent(quiescent),
      .snap(snap),
      .route_req(route_req),
      .route_rsp(route_rsp),
      .enq(enq),
      .takeback_req(takeback_req),
      .takeback_rsp(takeback_rsp),
      .live(live),
      .hdr_rd_req(hdr_rd_req),
      .hdr_rd_gnt(hdr_rd_gnt),
      .hdr_rd_rsp(hdr_rd_rsp),
      .release_in(release_in),
      .line_wr(line_wr),
      .line_wr_done(line_wr_done),
      .line_free(line_free),
      .pool_req(pool_req),
      .pool_gnt(pool_gnt),
      .pool_low(pool_low),
      .gen_req(gen_req),
      .cfg_req(cfg_req),
      .log_rec(log_rec),
      .rx_event(rx_event),
      .poison_drop(poison_arm),
      .overflow_close(self_close),
      .malformed_close(self_close)
  );

  harness_c harness;
  int now;
  bit in_reset;
  bit takeback_pending;
  int traffic_epoch;

  // Publish the counts every cycle, so that the watchdog report sees them too
  always @(posedge clk) begin
    if (harness != null) begin
      passed = harness.passed;
      failed = harness.failed;
    end
  end

  // Count cycles for the sender and the samples alike
  always @(posedge clk) now <= now + 1;

  // Sample the unit and drive its partner ports
  always @(posedge clk) begin
    if (!in_reset && rst_n) begin
      sample_t sample;
      logic [QPS_MAX_SRC-1:0] grants;
      grants = '0;
      for (int r = 0; r < NSRC; r++) grants[r] = hdr_rd_gnt[r];
      sample = '{
          route_req: route_req,
          line_wr: line_wr,
          line_free: line_free,
          pool_req: pool_req,
          log_rec: log_rec,
          rx_event: rx_event,
          enq: enq,
          live: live,
          takeback_req: takeback_req,
          takeback_pending: takeback_pending,
          gen_req: gen_req,
          cfg_req: cfg_req,
          hdr_rd_gnt: grants,
          hdr_rd_rsp: hdr_rd_rsp,
          ido_req_enable: snap[PORT].ido_req_enable,
          ido_cpl_enable: snap[PORT].ido_cpl_enable,
          self_close: self_close
      };
      harness.clock(sample, now);
      route_rsp <= harness.route_rsp_out;
      line_wr_done <= harness.line_wr_done_out;
      pool_gnt <= harness.pool_gnt_out;
      for (int k = 0; k < NPORTS; k++) takeback_rsp[k] <= harness.takeback_rsp_out[k];
      for (int r = 0; r < NSRC; r++) begin
        hdr_rd_req[r] <= harness.hdr_rd_req_out[r];
        release_in[r] <= harness.release_out[r];
      end
    end
  end

  // Expect closed-port records
  always @(posedge clk) begin
    if (!in_reset && rst_n) begin
      harness.expect_closed_records();
      takeback_pending <= takeback_req.valid;
    end
  end

  task automatic check(bit ok, string what);
    harness.check(ok, what);
  endtask

  // Wait until everything sent has been disposed
  task automatic drain(string what);
    int waited;
    waited = 0;
    while (harness.draining(quiescent) && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    harness.check_drained(what, waited, DRAIN_LIMIT, quiescent, fc_adv);
  endtask

  task automatic wait_sent();
    while (harness.send_q.size() > 0 || harness.sending) @(posedge clk);
  endtask

  // Reset the unit and wait for its credits
  task automatic do_reset(int length);
    in_reset = 1'b1;
    rst_n <= 1'b0;
    rx_valid <= 1'b0;
    repeat (length) begin
      @(posedge clk);
      check(!fc_valid, "fc_valid low in reset");
    end
    harness.reset_models();
    takeback_pending = 1'b0;
    link_up <= 1'b1;
    foreach (hdr_rd_req[r]) hdr_rd_req[r] <= '0;
    foreach (release_in[r]) release_in[r] <= '0;
    foreach (takeback_rsp[k]) takeback_rsp[k] <= '0;
    route_rsp <= '0;
    line_wr_done <= '0;
    pool_gnt <= 1'b0;
    harness.pool_lines = 0;
    rst_n <= 1'b1;
    in_reset = 1'b0;
    wait_fc("reset", FC_RESET_LIMIT);
  endtask

  task automatic wait_fc(string what, int limit);
    int waited;
    waited = 0;
    while (!fc_valid && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    harness.check_fc_init(what, limit, fc_valid, fc_adv);
  endtask

  // Send a number of TLPs from the driver
  task automatic traffic(int count, bit errors);
    int epoch;
    epoch = traffic_epoch;
    for (int i = 0; i < count && epoch == traffic_epoch; i++) begin
      harness.send_q.push_back(harness.random_tlp(errors));
      while (harness.send_q.size() > 4 && epoch == traffic_epoch) @(posedge clk);
    end
  endtask

  // Contain the port while one TLP is open, and end that TLP by each receive rule that comes
  // ahead of contained in flight
  task automatic rules_at_trigger();
    for (int c = 0; c < 7; c++) begin
      tlp_c t;
      string what;
      int waited;
      t = harness.trigger_case(c, what);
      if (t.hdr_bad) snap[PORT].max_payload = 3'd0;
      harness.send_q.push_back(t);
      while (harness.send_q.size() > 0 || harness.sending || harness.link_down_left > 0)
        @(posedge clk);
      repeat (10) @(posedge clk);
      harness.contain_drop_next = 1'b0;
      harness.check_trigger_case(c, what, t);
      if (t.fc_drop) begin
        waited = 0;
        while ((!quiescent || harness.busy_readers()) && waited < 5000) begin
          @(posedge clk);
          waited++;
        end
        check(quiescent, $sformatf("%s: quiescent with fc_valid low", what));
        fc_enable = 1'b1;
        wait_fc(what, FC_RESTART_LIMIT);
      end
      drain(what);
      snap[PORT].max_payload = 3'(harness.mps_code);
    end
  endtask

  // Drive the partner
  always @(posedge clk) begin
    if (!in_reset && rst_n) begin
      beat_t beat;
      beat = harness.drive(fc_valid, fc_adv, self_close, now);
      if (beat.link_back) link_up <= 1'b1;
      if (beat.fc_drop) fc_enable <= 1'b0;
      if (beat.link_down) link_up <= 1'b0;
      rx_valid <= beat.valid;
      rx_sop <= beat.sop;
      rx_eop <= beat.eop;
      rx_nullify <= beat.nullify;
      rx_data <= beat.data[WIDTH-1:0];
      rx_dwords <= beat.dwords;
      contain_drop <= beat.contain_drop;
    end
  end

`include "qps_tb_ingress_nullify.svh"
`include "qps_tb_ingress_framing.svh"
`include "qps_tb_ingress_events.svh"

  initial begin
    harness = new(NAME, PORT, NPORTS, WIDTH, GAP_LIMIT, CREDITS, seed, CFG.num_down);
    done = 1'b0;
    passed = 0;
    failed = 0;
    traffic_epoch = 0;
    for (int k = 0; k < int'(NPORTS); k++) begin
      if (qps_can_reach(CFG, PORT, k)) harness.reach.push_back(k);
    end
    snap = '0;
    snap[PORT].max_payload = 3'(harness.mps_code);
    snap[PORT].ido_req_enable = 1'($urandom);
    snap[PORT].ido_cpl_enable = 1'($urandom);
    fc_enable = 1'b1;
    contain_drop = 1'b0;
    self_close = 1'b0;
    poison_arm = 1'b0;
    now = 0;
    link_up = 1'b1;
    pool_low = 1'b0;
    rx_valid = 1'b0;
    rx_sop = 1'b0;
    rx_eop = 1'b0;
    rx_nullify = 1'b0;
    rx_data = '0;
    rx_dwords = '0;
    in_reset = 1'b1;
    rst_n = 1'b0;
    harness.reset_models();
    takeback_pending = 1'b0;
    foreach (hdr_rd_req[r]) hdr_rd_req[r] = '0;
    foreach (release_in[r]) release_in[r] = '0;
    foreach (takeback_rsp[k]) takeback_rsp[k] = '0;
    route_rsp = '0;
    line_wr_done = '0;
    pool_gnt = 1'b0;
    repeat (3) @(posedge clk);
    do_reset(2);

    // Clean traffic
    $display("[%s] clean traffic", NAME);
    traffic(300, 1'b0);
    drain("clean traffic");

    // Errors, nullify, smaller payload limits and a pool running low
    for (int m = 0; m < 3; m++) begin
      harness.mps_code = m;
      snap[PORT].max_payload = 3'(m);
      pool_low = m == 1;
      $display("[%s] errors with Max_Payload_Size code %0d", NAME, m);
      traffic(250, 1'b1);
      drain("errors");
    end
    pool_low = 1'b0;

    // Stalls that end a TLP at the gap limit
    $display("[%s] truncation", NAME);
    for (int i = 0; i < 6; i++) begin
      harness.send_q.push_back(harness.stalled_write());
      traffic(3, 1'b0);
    end
    drain("truncation");

    // Receiver overflow on the non-posted headers
    $display("[%s] overflow", NAME);
    harness.force_forward = 1'b1;
    harness.hold_readers  = 1'b1;
    for (int i = 0; i <= harness.hdr_credit(1); i++) begin
      tlp_c t;
      t = harness.make_tlp(1, 1'b0);
      t.overflow = i == harness.hdr_credit(1);
      harness.send_q.push_back(t);
    end
    wait_sent();
    repeat (30) @(posedge clk);
    harness.hold_readers  = 1'b0;
    harness.force_forward = 1'b0;
    drain("overflow");

    // Nullified writes while the posted credits are in use
    $display("[%s] nullified run", NAME);
    nullify_run(12, 6, 7);
    $display("[%s] nullified run beside a drain", NAME);
    nullify_drain_run(12);
    $display("[%s] nullified run of long writes", NAME);
    nullify_run(24, 8, 9);

    // Containment in mid-traffic
    $display("[%s] containment", NAME);
    fork
      traffic(200, 1'b1);
      begin
        repeat (int'(harness.urange(100, 400))) @(posedge clk);
        harness.contain_drop_next = 1'b1;
        repeat (int'(harness.urange(20, 80))) @(posedge clk);
        harness.contain_drop_next = 1'b0;
      end
    join
    drain("containment");

    // Containment from malformed, truncated and armed poisoned TLPs of the port itself
    $display("[%s] containment on the port's own triggers", NAME);
    self_close = 1'b1;
    poison_arm = PORT != 0;
    harness.poison_arm = poison_arm;
    for (int i = 0; i < 4; i++) begin
      harness.send_q.push_back(harness.stalled_write());
      traffic(60, 1'b1);
    end
    for (int pass = 0; pass < 2; pass++) begin
      while (harness.send_q.size() > 0 || harness.sending || harness.contain_drop_next
             || harness.closed_model)
        @(posedge clk);
      repeat (10) @(posedge clk);
    end
    self_close = 1'b0;
    poison_arm = 1'b0;
    harness.poison_arm = 1'b0;
    drain("own triggers");
    check(PORT == 0 || harness.seen_self_close > 0,
          "run reached containment on the port's own triggers");

    // Receive rules for a TLP open at a containment trigger
    harness.force_forward = 1'b1;
    rules_at_trigger();
    harness.force_forward = 1'b0;

    // A sop inside an open TLP
    sop_inside_run();
    check(harness.seen_fail_open > 0, "run reached a sop inside an open TLP");

    // Receive events without a record, and two trigger events in one cycle
    receive_event_cases();

    // Credit restart on fc_enable
    $display("[%s] fc_enable restart", NAME);
    fc_enable = 1'b0;
    repeat (3) @(posedge clk);
    check(!fc_valid, "fc_valid falls with fc_enable");
    repeat (int'(harness.urange(5, 40))) @(posedge clk);
    fc_enable = 1'b1;
    wait_fc("restart", FC_RESTART_LIMIT);
    traffic(100, 1'b1);
    drain("after restart");

    // Reset in mid-traffic, then traffic from the first cycle
    $display("[%s] reset in mid-traffic", NAME);
    fork
      traffic(150, 1'b1);
      begin
        repeat (int'(harness.urange(200, 500))) @(posedge clk);
      end
    join_any
    traffic_epoch++;
    do_reset(3);
    traffic(200, 1'b1);
    drain("after reset");

    harness.report();
    passed = harness.passed;
    failed = harness.failed;
    done = 1'b1;
  end

endmodule
