// Sop inside an open TLP

  localparam int unsigned FAIL_PLACEMENTS = 11;

  // Count the cycles in which a failed TLP ended a stored copy, and in which its record met the
  // tail record of the new TLP
  int fail_detached;
  int fail_two_records;

  always @(posedge clk) begin
    if (rst_n && u_dut.fail_next && u_dut.detach) fail_detached++;
    if (rst_n && u_dut.fail5 && u_dut.tail_record) fail_two_records++;
  end

  // Time the record of every TLP that a sop fails, from that sop on the receive port. The
  // trigger cycle T is the cycle of the sop, and the containment unit must see the record in
  // T + 6. The open TLP is followed by its ID in header dword 1.
  localparam int unsigned FAIL_RECORD_DELAY = 6;

  bit fail_watch;
  bit watch_open;
  int watch_id;
  int port_cycle;
  int fail_cycle[int];
  int fail_timed;

  always @(posedge clk) begin
    port_cycle++;
    if (!rst_n || !fail_watch) begin
      watch_open = 1'b0;
    end else begin
      if (log_rec.valid && log_rec.reason != QPS_RSN_PORT_CLOSED
          && fail_cycle.exists(int'(qps_hdr_dw1_id(log_rec.hdr)))) begin
        int id;
        id = int'(qps_hdr_dw1_id(log_rec.hdr));
        check(port_cycle - fail_cycle[id] == FAIL_RECORD_DELAY, $sformatf(
              "record of TLP %0d failed by a sop %0d cycles after the sop", id,
              port_cycle - fail_cycle[id]));
        fail_cycle.delete(id);
        fail_timed++;
      end
      if (rx_valid && rx_sop && fc_valid) begin
        if (watch_open) fail_cycle[watch_id] = port_cycle;
        watch_open = !rx_eop;
        watch_id = int'({rx_data[39:32], rx_data[47:40]});
      end else if (rx_valid && rx_eop) begin
        watch_open = 1'b0;
      end
    end
  end

  // Send a long write and start the next TLP before its eop. Every case drains and checks the
  // records, credits, lines and deliveries against the model.
  task automatic sop_inside_case(int placement, int round);
    tlp_c open_tlp;
    tlp_c next_tlp;
    tlp_c last_tlp;
    string what;
    int beats;
    bit own_trigger;
    harness.mps_code = 2;
    snap[PORT].max_payload = 3'(harness.mps_code);
    harness.force_forward = round != 2;
    harness.prompt_readers = round == 1;
    own_trigger = 1'b0;
    last_tlp = null;

    // Build the case
    open_tlp = harness.long_write();
    beats = harness.beats_of(open_tlp);
    open_tlp.fail_beat = int'(harness.urange(1, beats - 1));
    next_tlp = null;
    case (placement)
      0: begin
        what = "sop as the second beat";
        open_tlp.fail_beat = 1;
      end
      1: begin
        what = "sop in place of the eop";
        open_tlp.fail_beat = beats - 1;
      end
      2: begin
        what = "back-to-back sops";
        open_tlp.fail_beat = 1;
        next_tlp = harness.long_write();
        next_tlp.fail_beat = 1;
        last_tlp = harness.random_tlp(1'b0);
      end
      3: begin
        what = "one-beat TLP with a header error as the new TLP";
        next_tlp = harness.one_beat_tlp(1'b1);
      end
      4: begin
        what = "idle cycles before the sop";
        open_tlp.fail_gap = int'(harness.urange(1, GAP_LIMIT - 2));
      end
      5: begin
        what = "sop in the cycle the gap limit fires";
        open_tlp.fail_gap = GAP_LIMIT;
      end
      6: begin
        what = "sop one cycle before the gap limit";
        open_tlp.fail_gap = GAP_LIMIT - 1;
      end
      7: begin
        what = "malformed trigger enabled";
        own_trigger = 1'b1;
        next_tlp = harness.long_write();
      end
      8: begin
        what = "malformed trigger enabled, one-beat TLP as the new TLP";
        own_trigger = 1'b1;
        next_tlp = harness.one_beat_tlp(1'b0);
      end
      9: begin
        what = "open TLP that was to end nullified";
        open_tlp.nullify = 1'b1;
      end
      default: begin
        what = "containment while the TLP is open";
        open_tlp.trigger_beat = 1;
        open_tlp.fail_beat = int'(harness.urange(2, beats - 1));
      end
    endcase
    if (next_tlp == null) next_tlp = harness.random_tlp(1'b0);
    $display("[%s] sop inside a TLP, %s, TLP %0d of %0d beats failed at beat %0d, round %0d",
             NAME, what, open_tlp.id, beats, open_tlp.fail_beat, round);

    // Send it
    self_close = own_trigger;
    harness.send_q.push_back(open_tlp);
    harness.send_q.push_back(next_tlp);
    if (last_tlp != null) harness.send_q.push_back(last_tlp);
    wait_sent();
    repeat (10) @(posedge clk);
    if (placement == FAIL_PLACEMENTS - 1) harness.contain_drop_next = 1'b0;
    while (harness.contain_drop_next || harness.closed_model) @(posedge clk);
    self_close = 1'b0;
    drain(what);

    // Check that the case happened as built
    check(open_tlp.failed, $sformatf("%s: TLP %0d met a sop while open", what, open_tlp.id));
    check(open_tlp.cut == (placement == 5), $sformatf(
          "%s: TLP %0d %s by the gap limit", what, open_tlp.id,
          (placement == 5) ? "ended" : "not ended"));
    if (placement == 2)
      check(next_tlp.failed, $sformatf("%s: TLP %0d met a sop while open", what, next_tlp.id));
    if (own_trigger && PORT != 0)
      check(next_tlp.caught, $sformatf("%s: TLP %0d caught by the trigger", what, next_tlp.id));
    harness.force_forward = 1'b0;
    harness.prompt_readers = 1'b0;
  endtask

  // Hold every posted header credit but two, send a chain of writes each failed by the next
  // one's sop, then use the last credits. A failed write that was stored keeps its entry after
  // its credits are back, as a nullified one does, so the chain runs on the spare entries.
  task automatic fail_chain_run(int count);
    int held;
    int overflow_before;
    overflow_before = harness.seen_reason[QPS_RSN_OVERFLOW];
    held = harness.hdr_credit(QPS_CLS_P) - 2;
    harness.mps_code = 2;
    snap[PORT].max_payload = 3'(harness.mps_code);
    harness.force_forward = 1'b1;
    harness.hold_readers = 1'b1;
    nullify_peak = 0;
    nullify_watch = 1'b1;

    // Fill the credits
    for (int i = 0; i < held; i++) harness.send_q.push_back(harness.small_posted());
    wait_sent();

    // Send the chain, the last write of it complete
    for (int i = 0; i < count; i++) begin
      tlp_c t;
      t = harness.posted_of_beats(2, 9);
      if (i < count - 1) t.fail_beat = int'(harness.urange(1, harness.beats_of(t) - 1));
      harness.send_q.push_back(t);
    end
    harness.send_q.push_back(harness.small_posted());
    wait_sent();
    repeat (60) @(posedge clk);
    nullify_watch = 1'b0;
    $display("[%s] chain of %0d failed writes: %0d posted credits held, peak %0d posted entries of %0d, entries freed up to %0d cycles after their tail",
             NAME, count - 1, held, nullify_peak,
             harness.hdr_credit(QPS_CLS_P) + QPS_SPARE_ENTRIES, u_dut.null_free_peak);
    check(harness.seen_reason[QPS_RSN_OVERFLOW] == overflow_before,
          "chain of failed writes: no OVERFLOW record for a write within credits");
    harness.hold_readers = 1'b0;
    harness.force_forward = 1'b0;
    drain("chain of failed writes");
  endtask

  task automatic sop_inside_run();
    int failed_before;
    failed_before = harness.seen_fail_open;
    fail_watch = 1'b1;
    fail_timed = 0;
    for (int round = 0; round < 3; round++) begin
      for (int p = 0; p < FAIL_PLACEMENTS; p++) sop_inside_case(p, round);
    end
    fail_chain_run(16);
    $display("[%s] sop inside a TLP: %0d TLPs failed, %0d records timed, %0d stored copies ended, %0d cycles with two records",
             NAME, harness.seen_fail_open - failed_before, fail_timed, fail_detached,
             fail_two_records);
    check(fail_detached > 0, "sop inside a TLP: a stored copy of the failed TLP ended");
    check(fail_two_records > 0, "sop inside a TLP: two records in one cycle");
    fail_watch = 1'b0;
    check(fail_timed == harness.seen_fail_open - failed_before && fail_cycle.size() == 0,
          $sformatf("sop inside a TLP: %0d of %0d failed TLPs timed, %0d records not seen",
                    fail_timed, harness.seen_fail_open - failed_before, fail_cycle.size()));
    eop_dwords_run();
  endtask

  // Eop dwords field out of range

  localparam int unsigned BEAT_DW = WIDTH / 32;
  localparam int unsigned DWORDS_CASES = 12;
  localparam int unsigned DWORDS_ROUNDS = 3;
  localparam int unsigned MAX_TLP_DW = 4 + 128 + 1;

  // Time the MALFORMED record of every received eop whose dwords field is 0 or above the beat.
  // The trigger cycle T is the eop beat, and the containment unit must see the record in T + 6.
  bit dwords_watch;
  int dwords_cycle;
  int dwords_eop_q[$];
  int dwords_timed;
  int dwords_read_open;

  always @(posedge clk) begin
    dwords_cycle++;
    if (!rst_n || !dwords_watch) begin
      dwords_eop_q.delete();
    end else begin
      if (log_rec.valid && log_rec.reason == QPS_RSN_MALFORMED && dwords_eop_q.size() > 0) begin
        int delay;
        delay = dwords_cycle - dwords_eop_q.pop_front();
        check(delay == FAIL_RECORD_DELAY, $sformatf(
              "MALFORMED record %0d cycles after an eop with a bad dwords field", delay));
        dwords_timed++;
      end
      if (rx_valid && rx_eop && !rx_nullify && (rx_dwords == '0 || int'(rx_dwords) > BEAT_DW
          || (rx_sop && rx_dwords < 3)))
        dwords_eop_q.push_back(dwords_cycle);
    end
  end

  // A memory write of k beats of dwords plus extra dwords, with k between the bounds
  function automatic tlp_c write_of_dwords(int low, int high, int extra);
    for (int tries = 0; tries < 50000; tries++) begin
      tlp_c t;
      int total;
      t = harness.make_tlp(0, 1'b0);
      total = t.bytes.size() / 4;
      if (total % BEAT_DW == extra && total / BEAT_DW >= low && total / BEAT_DW <= high) return t;
      harness.tlps.delete(t.id);
    end
    $fatal(1, "[%s] no write of %0d to %0d beats and %0d dwords", NAME, low, high, extra);
    return null;
  endfunction

  // Send the eop with one dword fewer than its TLP has, and a dwords field of one above the beat
  function automatic tlp_c short_by_one(int low, int high);
    tlp_c t;
    t = write_of_dwords(low, high, 1);
    for (int i = 0; i < 4; i++) void'(t.bytes.pop_back());
    t.eop_dwords = BEAT_DW + 1;
    return t;
  endfunction

  // A one-beat write cut to fewer than 3 dwords. Header dwords past the field read as 0.
  function automatic tlp_c short_one_beat(int dwords);
    tlp_c t;
    t = write_of_dwords(0, 0, int'(harness.urange(4, BEAT_DW - 1)));
    while (t.bytes.size() > 4 * dwords) void'(t.bytes.pop_back());
    for (int i = dwords; i < 4; i++) t.hdr = qps_hdr_set_dw(t.hdr, i, '0);
    t.eop_dwords = dwords;
    t.len_bad = 1'b1;
    return t;
  endfunction

  // A full-beat write followed by an empty eop beat with a dwords field of 0
  function automatic tlp_c empty_eop_write(int low, int high);
    tlp_c t;
    t = write_of_dwords(low, high, 0);
    t.empty_eop = 1'b1;
    t.eop_dwords = 0;
    return t;
  endfunction

  // Take every header credit of a class with forwarded TLPs that stay stored
  task automatic hold_credits(qps_class_e cls);
    harness.hold_readers = 1'b1;
    for (int i = 0; i < harness.hdr_credit(cls); i++) begin
      if (cls == QPS_CLS_P) harness.send_q.push_back(harness.small_posted());
      else harness.send_q.push_back(harness.make_tlp(1, 1'b0));
    end
    wait_sent();
  endtask

  // Send one TLP with an eop dwords field out of range, then a good one, and check both
  task automatic eop_dwords_case(int index, int round);
    tlp_c t;
    tlp_c next_tlp;
    string what;
    int long_low;
    int long_high;
    bit overflow_case;
    int closes_before;
    harness.mps_code = 2;
    snap[PORT].max_payload = 3'(harness.mps_code);
    long_low = (MAX_TLP_DW / BEAT_DW > 8) ? 8 : 6;
    long_high = (MAX_TLP_DW - 1) / BEAT_DW;
    overflow_case = 1'b0;

    // Build the case
    case (index)
      0: begin
        what = "empty eop beat with field 0";
        t = empty_eop_write(long_low, long_high);
      end
      1: begin
        what = $sformatf("eop field %0d one dword short", BEAT_DW + 1);
        t = short_by_one(long_low, long_high);
      end
      2: begin
        what = "one-beat TLP with field 0";
        t = write_of_dwords(0, 0, int'(harness.urange(4, BEAT_DW - 1)));
        harness.empty_one_beat(t);
      end
      3: begin
        what = $sformatf("one-beat TLP with field %0d one dword short", BEAT_DW + 1);
        t = short_by_one(1, 1);
      end
      4: begin
        what = "one-beat TLP with field 0 beyond the non-posted header credits";
        overflow_case = 1'b1;
        t = write_of_dwords(0, 0, int'(harness.urange(4, BEAT_DW - 1)));
        harness.empty_one_beat(t);
      end
      5: begin
        what = $sformatf("eop field %0d beyond the posted header credits", BEAT_DW + 1);
        overflow_case = 1'b1;
        t = short_by_one(2, long_high);
      end
      6: begin
        what = "empty eop beat with field 0, nullified";
        t = empty_eop_write(2, long_high);
        t.nullify = 1'b1;
      end
      7: begin
        what = $sformatf("one-beat TLP with field %0d, nullified", BEAT_DW + 1);
        t = short_by_one(1, 1);
        t.nullify = 1'b1;
      end
      8: begin
        what = "one-beat TLP with field 0, nullified";
        t = write_of_dwords(0, 0, int'(harness.urange(4, BEAT_DW - 1)));
        harness.empty_one_beat(t);
        t.nullify = 1'b1;
      end
      9, 10: begin
        what = $sformatf("one-beat TLP of %0d dwords beyond the posted header credits", index - 8);
        overflow_case = 1'b1;
        t = short_one_beat(index - 8);
      end
      default: begin
        what = "eop field 31";
        t = harness.posted_of_beats(long_low, long_high);
        t.eop_dwords = 31;
      end
    endcase
    $display("[%s] eop dwords, %s, TLP %0d of %0d bytes, round %0d", NAME, what, t.id,
             t.bytes.size(), round);

    // Fill the credits of the TLP's class as received, so that it overflows
    harness.force_forward = round != 1 || overflow_case;
    harness.prompt_readers = round == 0;
    if (overflow_case) begin
      hold_credits(t.cls);
      t.overflow = 1'b1;
      check(!harness.credit_fits(t, fc_adv), $sformatf(
            "%s: TLP %0d beyond the credits", what, t.id));
    end

    // Send it
    closes_before = harness.seen_self_close;
    self_close = round == 2;
    harness.send_q.push_back(t);
    wait_sent();
    repeat (30) @(posedge clk);
    harness.hold_readers = 1'b0;
    while (harness.contain_drop_next || harness.closed_model) @(posedge clk);
    self_close = 1'b0;

    // Follow with a good TLP
    next_tlp = harness.random_tlp(1'b0);
    harness.send_q.push_back(next_tlp);
    drain(what);

    // Check that the case happened as built
    check(t.dwords_bad == !t.nullify, $sformatf(
          "%s: TLP %0d eop %s the dwords check", what, t.id, t.nullify ? "passed" : "failed"));
    check(!next_tlp.dwords_bad && !next_tlp.contained_sop, $sformatf(
          "%s: TLP %0d after it received as usual", what, next_tlp.id));
    check(harness.seen_self_close - closes_before == int'(round == 2 && PORT != 0 && !t.nullify),
          $sformatf("%s: TLP %0d closed the port %0d times", what, t.id,
                    harness.seen_self_close - closes_before));
    if (t.read_open && t.dwords_bad) dwords_read_open++;
    harness.force_forward = 1'b0;
    harness.prompt_readers = 1'b0;
  endtask

  task automatic eop_dwords_run();
    int malformed_before;
    int overflow_before;
    malformed_before = harness.seen_reason[QPS_RSN_MALFORMED];
    overflow_before = harness.seen_reason[QPS_RSN_OVERFLOW];
    dwords_watch = 1'b1;
    dwords_timed = 0;
    dwords_read_open = 0;
    for (int round = 0; round < DWORDS_ROUNDS; round++) begin
      for (int c = 0; c < DWORDS_CASES; c++) begin
        eop_dwords_case(c, round);
      end
    end
    dwords_watch = 1'b0;
    $display("[%s] eop dwords: %0d MALFORMED records, %0d timed, %0d OVERFLOW, %0d read before their bad eop",
             NAME, harness.seen_reason[QPS_RSN_MALFORMED] - malformed_before, dwords_timed,
             harness.seen_reason[QPS_RSN_OVERFLOW] - overflow_before, dwords_read_open);
    check(dwords_timed == DWORDS_ROUNDS * 9 && dwords_eop_q.size() == 0, $sformatf(
          "eop dwords: %0d of %0d records timed", dwords_timed, DWORDS_ROUNDS * 9));
    check(harness.seen_reason[QPS_RSN_OVERFLOW] == overflow_before,
          "eop dwords: no OVERFLOW record where framing fails first");
    check(dwords_read_open > 0, "eop dwords: a TLP read at an egress before its bad eop");
  endtask
