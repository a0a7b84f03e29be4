// Nullified run against full credits

  // Build a posted write of the given size in beats, without errors
  function automatic tlp_c posted_of_beats(int low, int high);
    for (int tries = 0; tries < 20000; tries++) begin
      tlp_c t;
      int beats;
      t = make_tlp(0, 1'b0);
      beats = (t.bytes.size() + BEAT_BYTES - 1) / BEAT_BYTES;
      if (beats >= low && beats <= high) return t;
      tlps.delete(t.id);
    end
    $fatal(1, "[%s] no posted write of %0d to %0d beats", NAME, low, high);
    return null;
  endfunction

  // Build a posted write of one data credit
  function automatic tlp_c small_posted();
    for (int tries = 0; tries < 20000; tries++) begin
      tlp_c t;
      t = make_tlp(0, 1'b0);
      if (t.credits == 1) return t;
      tlps.delete(t.id);
    end
    $fatal(1, "[%s] no posted write of one data credit", NAME);
    return null;
  endfunction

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
    overflow_before = seen_reason[QPS_RSN_OVERFLOW];
    held = hdr_credit(QPS_CLS_P) - 1;
    mps_code = 2;
    snap[PORT].max_payload = 3'(mps_code);
    force_forward = 1'b1;
    hold_readers = 1'b1;
    nullify_peak = 0;
    nullify_watch = 1'b1;

    // Fill the credits
    for (int i = 0; i < held; i++) send_q.push_back(small_posted());
    while (send_q.size() > 0 || sending) @(posedge clk);

    // Send the nullified run
    for (int i = 0; i < count; i++) begin
      tlp_c t;
      t = posted_of_beats(6, 7);
      t.nullify = 1'b1;
      send_q.push_back(t);
    end

    // Use the last credit right behind the run
    send_q.push_back(small_posted());
    while (send_q.size() > 0 || sending) @(posedge clk);
    repeat (60) @(posedge clk);
    nullify_watch = 1'b0;
    $display("[%s] nullified run: %0d posted credits held, %0d nullified writes, peak %0d posted entries of %0d",
             NAME, held, count, nullify_peak, hdr_credit(QPS_CLS_P) + QPS_SPARE_ENTRIES);
    check(seen_reason[QPS_RSN_OVERFLOW] == overflow_before,
          "nullified run: no OVERFLOW record for a write within credits");
    hold_readers  = 1'b0;
    force_forward = 1'b0;
    drain("nullified run");
  endtask
