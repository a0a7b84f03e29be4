// Receive events of consumed and failing TLPs

  // Send a poisoned message that the port consumes without a record, as a local message or as a
  // broadcast that finds no open port
  task automatic consumed_poison_case(bit broadcast);
    tlp_c t;
    qps_rx_event_t events;
    qps_rx_event_t expected;
    string what;
    t = harness.poisoned_message(broadcast ? 3'b011 : 3'b100);
    t.route_fixed = 1'b1;
    t.fixed_rsp = '0;
    t.fixed_rsp.valid = 1'b1;
    t.fixed_rsp.bridge = QPS_PORT_W'(PORT);
    if (broadcast) begin
      what = "poisoned broadcast with an empty egress mask";
      t.fixed_rsp.target = QPS_TGT_EGRESS;
      t.fixed_rsp.broadcast = 1'b1;
    end else begin
      what = "poisoned local message";
      t.fixed_rsp.target = QPS_TGT_CONSUME;
    end
    $display("[%s] %s, TLP %0d", NAME, what, t.id);
    harness.send_q.push_back(t);
    wait_sent();
    repeat (20) @(posedge clk);
    events = harness.events_of(t);
    expected = '0;
    expected.poisoned = 1'b1;
    check(events == expected,
          $sformatf("%s: receive events %4b, expected poisoned only", what, events));
    drain(what);
  endtask

  // Fill the non-posted header credits, leave a write open and send a one-beat read beyond the
  // credits, so that the read's sop fails the write. The failed write and the read end their
  // checks in the same cycle.
  task automatic fail_overflow_case(bit own_trigger);
    tlp_c open_tlp;
    tlp_c read;
    qps_rx_event_t events;
    qps_rx_event_t expected;
    string what;
    what = own_trigger ? "failing sop of an overflowing read, triggers enabled"
        : "failing sop of an overflowing read";
    harness.mps_code = 2;
    snap[PORT].max_payload = 3'(harness.mps_code);
    harness.force_forward = 1'b1;
    harness.hold_readers = 1'b1;
    for (int i = 0; i < harness.hdr_credit(QPS_CLS_NP); i++)
      harness.send_q.push_back(harness.make_tlp(1, 1'b0));
    wait_sent();

    // Fail the write with the read
    open_tlp = harness.long_write();
    open_tlp.fail_beat = int'(harness.urange(1, harness.beats_of(open_tlp) - 1));
    read = harness.make_tlp(1, 1'b0);
    read.overflow = 1'b1;
    $display("[%s] %s, TLP %0d failed at beat %0d by TLP %0d", NAME, what, open_tlp.id,
             open_tlp.fail_beat, read.id);
    self_close = own_trigger;
    harness.send_q.push_back(open_tlp);
    harness.send_q.push_back(read);
    wait_sent();
    repeat (20) @(posedge clk);
    events = harness.events_of(read);
    check(open_tlp.failed && read.sent_done && open_tlp.end_cycle == read.end_cycle,
          $sformatf("%s: TLP %0d ended by the sop of TLP %0d", what, open_tlp.id, read.id));
    check(harness.beats_of(read) == 1, $sformatf("%s: TLP %0d of one beat", what, read.id));
    expected = '0;
    expected.overflow = 1'b1;
    expected.malformed = 1'b1;
    check(events == expected,
          $sformatf("%s: receive events %4b, expected overflow and malformed", what, events));

    // Release the credits and any containment
    harness.hold_readers = 1'b0;
    while (harness.contain_drop_next || harness.closed_model) @(posedge clk);
    self_close = 1'b0;
    harness.force_forward = 1'b0;
    drain(what);
  endtask

  task automatic receive_event_cases();
    $display("[%s] receive events", NAME);
    consumed_poison_case(1'b0);
    if (PORT == 0) consumed_poison_case(1'b1);
    fail_overflow_case(1'b0);
    fail_overflow_case(1'b1);
  endtask
