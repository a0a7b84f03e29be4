// Nullified run against full credits

  // Peak posted entries in use, watched while the run is sent
  int nullify_peak;
  bit nullify_watch;

  always @(posedge clk) begin
    if (nullify_watch && int'(u_dut.entries_in_use[QPS_CLS_P]) > nullify_peak)
      nullify_peak = int'(u_dut.entries_in_use[QPS_CLS_P]);
  end

  // Hold every posted header credit but one in the store, send a run of nullified writes of six
  // beats or more, then use the last credit. The last write is within credits and must be stored.
  task automatic nullify_run(int count);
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
      t = harness.posted_of_beats(6, 7);
      t.nullify = 1'b1;
      harness.send_q.push_back(t);
    end

    // Use the last credit right behind the run
    harness.send_q.push_back(harness.small_posted());
    wait_sent();
    repeat (60) @(posedge clk);
    nullify_watch = 1'b0;
    $display("[%s] nullified run: %0d posted credits held, %0d nullified writes, peak %0d posted entries of %0d",
             NAME, held, count, nullify_peak, harness.hdr_credit(QPS_CLS_P) + QPS_SPARE_ENTRIES);
    check(harness.seen_reason[QPS_RSN_OVERFLOW] == overflow_before,
          "nullified run: no OVERFLOW record for a write within credits");
    harness.hold_readers = 1'b0;
    harness.force_forward = 1'b0;
    drain("nullified run");
  endtask
