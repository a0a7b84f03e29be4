// Nullified run against full credits

  // Peak posted entries in use, watched while the run is sent
  int nullify_peak;
  bit nullify_watch;

  always @(posedge clk) begin
    if (nullify_watch && int'(u_dut.entries_in_use[QPS_CLS_P]) > nullify_peak)
      nullify_peak = int'(u_dut.entries_in_use[QPS_CLS_P]);
  end

  // Hold every posted header credit but one in the store, send a run of nullified writes of the
  // given beats, then use the last credit. The last write is within credits and must be stored.
  task automatic nullify_run(int count, int low, int high);
    int held;
    int overflow_before;
    overflow_before = harness.seen_reason[QPS_RSN_OVERFLOW];
    held = harness.hdr_credit(QPS_CLS_P) - 1;
    harness.mps_code = 2;
    snap[PORT].max_payload = 3'(harness.mps_code);
    harness.force_forward = 1'b1;
    harness.hold_readers = 1'b1;
    nullify_peak = 0;
    nullify_watch = 1'b1;

    // Fill the credits
    for (int i = 0; i < held; i++) harness.send_q.push_back(harness.small_posted());
    wait_sent();

    // Send the nullified run
    for (int i = 0; i < count; i++) begin
      tlp_c t;
      t = harness.posted_of_beats(low, high);
      t.nullify = 1'b1;
      harness.send_q.push_back(t);
    end

    // Use the last credit right behind the run
    harness.send_q.push_back(harness.small_posted());
    wait_sent();
    repeat (60) @(posedge clk);
    nullify_watch = 1'b0;
    $display("[%s] nullified run of %0d to %0d beats: %0d posted credits held, %0d nullified writes, peak %0d posted entries of %0d, entries freed up to %0d cycles after eop",
             NAME, low, high, held, count, nullify_peak,
             harness.hdr_credit(QPS_CLS_P) + QPS_SPARE_ENTRIES, u_dut.null_free_peak);
    check(harness.seen_reason[QPS_RSN_OVERFLOW] == overflow_before,
          "nullified run: no OVERFLOW record for a write within credits");
    harness.hold_readers = 1'b0;
    harness.force_forward = 1'b0;
    drain("nullified run");
  endtask

  // Cycles in which a counted drain waited for the lines of a nullified TLP
  int gave_way;

  always @(posedge clk) begin
    if (nullify_watch && u_dut.u_store.null_left && u_dut.u_store.drain_busy
        && u_dut.u_store.drain_left)
      gave_way++;
  end

  // Hold every posted header credit but one, with long writes among them. Hand the long writes
  // back through a drain while a run of nullified writes of six and seven beats goes to another
  // egress whose reader starts each of them at once, then use the last credit.
  task automatic nullify_drain_run(int count);
    int held;
    int long_count;
    int holding;
    int running;
    int overflow_before;
    int drained_before;
    int nullified_before;
    overflow_before = harness.seen_reason[QPS_RSN_OVERFLOW];
    drained_before = harness.seen_drained;
    nullified_before = harness.seen_nullified_tail;
    held = harness.hdr_credit(QPS_CLS_P) - 1;
    long_count = (harness.min_data_credit(QPS_CLS_P) - harness.hdr_credit(QPS_CLS_P)) / 32;
    holding = harness.reach[0];
    running = harness.reach[harness.reach.size()-1];
    harness.mps_code = 2;
    snap[PORT].max_payload = 3'(harness.mps_code);
    harness.force_forward = 1'b1;
    harness.hold_egress[holding] = 1'b1;
    harness.route_egress = holding;

    // Fill the credits, long writes first
    for (int i = 0; i < held; i++) begin
      tlp_c t;
      if (i < long_count) begin
        t = harness.long_write();
        while (t.credits < 24) begin
          harness.tlps.delete(t.id);
          t = harness.long_write();
        end
      end else begin
        t = harness.small_posted();
      end
      harness.send_q.push_back(t);
    end
    wait_sent();
    repeat (20) @(posedge clk);

    // Drain the long writes while the nullified run arrives
    harness.route_egress = running;
    harness.prompt_readers = 1'b1;
    gave_way = 0;
    nullify_watch = 1'b1;
    harness.drain_budget[holding] = long_count;
    for (int i = 0; i < count; i++) begin
      tlp_c t;
      t = harness.posted_of_beats(6 + i % 2, 6 + i % 2);
      t.nullify = 1'b1;
      harness.send_q.push_back(t);
    end

    // Use the last credit right behind the run
    harness.send_q.push_back(harness.small_posted());
    wait_sent();
    repeat (60) @(posedge clk);
    nullify_watch = 1'b0;
    $display("[%s] nullified run beside a drain: %0d posted credits held, %0d long writes drained, %0d nullified writes toward egress %0d, %0d nullified tails read, drain gave way in %0d cycles",
             NAME, held, harness.seen_drained - drained_before, count, running,
             harness.seen_nullified_tail - nullified_before, gave_way);
    check(gave_way > 0, "nullified run beside a drain: nullified lines freed while a drain was in progress");
    check(harness.seen_reason[QPS_RSN_OVERFLOW] == overflow_before,
          "nullified run beside a drain: no OVERFLOW record for a write within credits");
    check(harness.seen_drained - drained_before == long_count,
          "nullified run beside a drain: every long write handed back");
    harness.hold_egress[holding] = 1'b0;
    harness.prompt_readers = 1'b0;
    harness.route_egress = -1;
    harness.force_forward = 1'b0;
    drain("nullified run beside a drain");
  endtask
