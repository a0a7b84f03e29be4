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
  endtask
