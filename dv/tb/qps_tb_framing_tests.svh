// Receive framing tests

// TLPs left open and cut by the next sop, on a drive and on the upstream port
class qps_test_sop_in_open_tlp extends qps_contain_test;
  int faulty;
  int other;
  string selected_case;
  int cuts;

  // Delivery at port 0 of the TLP whose sop cut the failing one under containment
  bit [63:0] watched_address;
  longint watched_delivery;

  function new();
    super.new("sop_in_open_tlp");
    faulty = (NUM_DOWN >= 3) ? 3 : 2;
    other = 1;
    watched_address = '1;
    watched_delivery = -1;
    if (!$value$plusargs("framing_case=%s", selected_case)) selected_case = "all";
  endfunction

  // The faulty drive takes two reads at a time, so that reads can wait in the switch
  virtual function void prepare();
    env.dll[faulty].tx.init_h[CLASS_NP] = 2;
    env.dll[faulty].tx.init_d[CLASS_NP] = 2;
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (port == 0 && tlp.is_mem_write() && tlp.address == watched_address)
      watched_delivery = qps_report::cycle;
  endfunction

  function bit wanted(string label);
    return selected_case == "all" || selected_case == label;
  endfunction

  // Host memory below 4 GB, reached with a 3-dword header
  function bit [63:0] host_low(int index);
    return 64'h1000_0000 + 64'(index) * 64'h1000;
  endfunction

  // Memory write from a port: a drive writes to the host, the host to the other drive
  function qps_tlp write_from(int port, int index, int bytes);
    if (port == 0)
      return new_mem_write(address_in(other, 1'b1, 'h2_0000 + 4096 * index), bytes, root());
    return new_mem_write(host_low(index), bytes, device(port));
  endfunction

  function int beats_of(int port, qps_tlp tlp);
    int width = env.dll[port].width_bytes;
    return (tlp.to_bytes().size() + width - 1) / width;
  endfunction

  // Queue a TLP that the next queued TLP cuts after the given beats
  function qps_rx_item send_cut(int port, qps_tlp tlp, int beats, int delay = 1, bit hold = 1'b0);
    qps_rx_item item = new(tlp);
    item.cut_beats = beats;
    item.cut_delay = delay;
    item.cut_hold  = hold;
    env.send_item(port, item);
    cuts++;
    return item;
  endfunction

  // Confirm that the cutting sop came where the test placed it
  function void check_placement(int port, qps_rx_item item, qps_rx_item next, string what,
                                bit held = 1'b0);
    longint last_beat;
    check(item.sent && item.cut && !item.truncated && item.beat_cycles.size() == item.cut_beats,
          $sformatf(
          "%s: the port model sent %0d beats of the open TLP, cut %0d, truncated %0d",
          what,
          item.beat_cycles.size(),
          item.cut,
          item.truncated
          ));
    if (item.beat_cycles.size() == 0) return;
    last_beat = item.beat_cycles[item.beat_cycles.size()-1];
    check(next.start_cycle == item.end_cycle, $sformatf(
          "%s: the next sop came in cycle %0d, the open TLP ended in cycle %0d",
          what,
          next.start_cycle,
          item.end_cycle
          ));
    if (!held)
      check(next.start_cycle - last_beat == item.cut_delay, $sformatf(
            "%s: the next sop came %0d cycles after the last beat, expected %0d",
            what,
            next.start_cycle - last_beat,
            item.cut_delay
            ));
    note($sformatf(
         "%s: sop at %0d, %0d of %0d beats, cut by a sop at %0d",
         what,
         item.start_cycle,
         item.beat_cycles.size(),
         beats_of(
             port, item.tlp
         ),
         item.end_cycle
         ));
  endfunction

  // Records of one reason, read and compared with the model
  task record_count(int port, int reason, output int count);
    bit [31:0] value;
    read_bridge(port, REG_REASON_COUNT0 + 4 * reason, value);
    count = int'(value);
  endtask

  // Remove every record from a log
  task empty_log(int port);
    bit [31:0] value;
    read_bridge(port, REG_LOG_CTL, value);
    repeat (int'(value[2:0])) write_bridge(port, REG_LOG_CTL, 32'h100);
  endtask

  // The log holds one record, MALFORMED with the header of the cut TLP as received
  task expect_cut_record(int port, qps_tlp tlp, string what);
    byte_q_t bytes = tlp.to_bytes();
    int dwords = bytes[0][5] ? 4 : 3;
    read_expect(port, REG_LOG_CTL, 32'h7, 32'h1, {what, ": QPS_LOG_CTL COUNT"});
    read_expect(port, REG_LOG_INFO, 32'h7f1, {21'h0, 3'(port), 4'(REASON_MALFORMED), 4'h1}, {
                what, ": QPS_LOG_INFO"});
    for (int i = 0; i < 4; i++) begin
      bit [31:0] expected = 32'h0;
      if (i < dwords) expected = {bytes[4*i], bytes[4*i+1], bytes[4*i+2], bytes[4*i+3]};
      read_expect(port, REG_LOG_HDR0 + 4 * i, 32'hffff_ffff, expected, $sformatf(
                  "%s: QPS_LOG_HDR%0d", what, i));
    end
    write_bridge(port, REG_LOG_CTL, 32'h100);
  endtask

  // The model and the stimulus agree on the new MALFORMED records of a port
  task expect_malformed(int port, int count_before, int added, string what);
    int count;
    record_count(port, REASON_MALFORMED, count);
    check(count - count_before == added, $sformatf(
          "%s: %0d MALFORMED records in bridge %0d, expected %0d",
          what,
          count - count_before,
          port,
          added
          ));
    check(env.sb.record_count(port, REASON_MALFORMED) == count, $sformatf(
          "%s: the model counts %0d MALFORMED records in bridge %0d, the bridge %0d",
          what,
          env.sb.record_count(
              port, REASON_MALFORMED
          ),
          port,
          count
          ));
  endtask

  // Traffic of the other ports and the faulty drive, with a posted stream longer than its
  // header credits
  task traffic(int index);
    bit [31:0] value;
    int stream = initial_header_credits(faulty, CLASS_P) + 8;
    int delivered_before = delivered[0];
    note($sformatf(
         "traffic: host and port %0d both ways, a configuration read, %0d writes from port %0d",
         other,
         stream,
         faulty
         ));
    void'(send(0, new_mem_write(address_in(other, 1'b0, 'h1000 * index), 256, root())));
    void'(send(
        other, new_mem_write(qps_address_map::host_address(64 + index), 256, device(other))
    ));
    for (int i = 0; i < stream; i++)
      void'(send(faulty, new_mem_write(host_low(256 + 64 * index + i), 16, device(faulty))));
    read_bridge(faulty, REG_CTN_STS, value);
    settle(20000, 300);
    check(delivered[0] - delivered_before >= stream + 1, $sformatf(
          "traffic: port 0 delivered %0d TLPs, expected at least %0d",
          delivered[0] - delivered_before,
          stream + 1
          ));
  endtask

  // Case 1: a drive leaves a write open after two beats, MALFORMED_EN clear
  task drive_cut();
    qps_tlp open_tlp = write_from(faulty, 1, 128);
    qps_rx_item item;
    qps_rx_item next;
    int count_before;
    note($sformatf("drive: port %0d cuts a write after 2 beats with MALFORMED_EN clear", faulty));
    write_bridge(faulty, REG_CTN_CTL, 32'h0000_0217);
    empty_log(faulty);
    record_count(faulty, REASON_MALFORMED, count_before);

    item = send_cut(faulty, open_tlp, 2, 2);
    next = send(faulty, write_from(faulty, 2, 16));
    env.wait_sent(next, 2000);
    check_placement(faulty, item, next, "drive");
    traffic(1);

    expect_malformed(faulty, count_before, 1, "drive");
    expect_cut_record(faulty, open_tlp, "drive");
    read_expect(faulty, REG_ERR_STS, 32'h1, 32'h1, "MALFORMED error status");
    read_expect(faulty, REG_CTN_STS, 32'h1, 32'h0, "CONTAINED");
    check(env.dll[faulty].link_up, "drive: the port went down with MALFORMED_EN clear");

    // Wait out the credit round trip of the register accesses before the idle check
    settle(20000, 300);
    env.dll[faulty].rx.check_idle();
  endtask

  // Case 3: the upstream port cuts a write to a drive
  task upstream_cut();
    qps_tlp open_tlp = write_from(0, 1, 256);
    qps_rx_item item;
    qps_rx_item next;
    int count_before;
    note("upstream: port 0 cuts a write after 2 beats");
    empty_log(0);
    record_count(0, REASON_MALFORMED, count_before);

    item = send_cut(0, open_tlp, 2);
    next = send(0, write_from(0, 2, 32));
    env.wait_sent(next, 2000);
    check_placement(0, item, next, "upstream");
    traffic(2);

    expect_malformed(0, count_before, 1, "upstream");
    expect_cut_record(0, open_tlp, "upstream");
    settle(20000, 300);
    env.dll[0].rx.check_idle();
  endtask

  // Hold a cut until an egress has started the open TLP, and return whether it did
  task hold_until_started(qps_rx_item item, int egress, output bit started);
    byte_q_t bytes = item.tlp.to_bytes();
    qps_dll_tx tx = env.dll[egress].tx;
    int waited = 0;
    started = 1'b0;
    while (item.beat_cycles.size() < item.cut_beats && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    while (!started && qps_report::cycle - item.last_beat_cycle < 48) begin
      started = tx.in_frame && !tx.frame_cut && tx.frame_sop_cycle >= item.start_cycle &&
          tx.bytes.size() >= 16;
      for (int i = 0; started && i < 16; i++) started = (tx.bytes[i] == bytes[i]);
      if (!started) env.wait_cycles(1);
    end
    item.cut_hold = 1'b0;
  endtask

  // Case 4: an egress has started forwarding the open TLP when the sop cuts it
  task cut_through(int source, int egress, bit must_start);
    string what = $sformatf("cut-through %0d to %0d", source, egress);
    qps_tlp open_tlp = write_from(source, 3, 512);
    int beats = beats_of(source, open_tlp);
    int nullified_before = env.dll[egress].tx.nullified_count;
    qps_rx_item item;
    qps_rx_item next;
    bit started;
    int count_before;
    note($sformatf(
         "%s: %0d-beat write held before its eop until port %0d has started it", what, beats, egress
         ));
    settle();
    record_count(source, REASON_MALFORMED, count_before);

    item = send_cut(source, open_tlp, beats - 1, 1, 1'b1);
    next = send(source, write_from(source, 4, 16));
    hold_until_started(item, egress, started);
    env.wait_sent(next, 2000);
    check_placement(source, item, next, what, 1'b1);
    if (must_start)
      check(started, $sformatf(
            "%s: port %0d had not started the open TLP %0d cycles after its last beat",
            what,
            egress,
            item.end_cycle - item.last_beat_cycle
            ));
    else if (!started)
      note($sformatf("%s: port %0d did not start the open TLP before the cut", what, egress));
    settle();

    if (started) begin
      check(env.dll[egress].tx.nullified_count - nullified_before == 1, $sformatf(
            "%s: %0d nullified endings at port %0d, expected 1",
            what,
            env.dll[egress].tx.nullified_count - nullified_before,
            egress
            ));
      note($sformatf(
           "%s: port %0d started at %0d, nullified eop %0d cycles after the cutting sop",
           what,
           egress,
           env.dll[egress].tx.frame_sop_cycle,
           last_nullify[egress] - item.end_cycle
           ));
      check(last_nullify[egress] > item.end_cycle, $sformatf(
            "%s: no nullified eop at port %0d after the cutting sop", what, egress));
    end
    expect_malformed(source, count_before, 1, what);
  endtask

  // Case 5: the sop at the second beat, at the eop beat, and three TLPs cutting each other
  task placements(int port);
    string what = $sformatf("placements on port %0d", port);
    qps_rx_item item;
    qps_rx_item middle;
    qps_rx_item next;
    qps_tlp open_tlp;
    int count_before;
    note($sformatf("%s: x%0d", what, env.dll[port].lanes));
    record_count(port, REASON_MALFORMED, count_before);

    open_tlp = write_from(port, 5, 256);
    item = send_cut(port, open_tlp, 1);
    next = send(port, write_from(port, 6, 16));
    env.wait_sent(next, 2000);
    check_placement(port, item, next, {what, ", second beat"});

    open_tlp = write_from(port, 7, 256);
    item = send_cut(port, open_tlp, beats_of(port, open_tlp) - 1);
    next = send(port, write_from(port, 8, 16));
    env.wait_sent(next, 2000);
    check_placement(port, item, next, {what, ", eop beat"});

    item   = send_cut(port, write_from(port, 9, 256), 1);
    middle = send_cut(port, write_from(port, 10, 256), 1);
    next   = send(port, write_from(port, 11, 16));
    env.wait_sent(next, 2000);
    check_placement(port, item, middle, {what, ", first of three"});
    check_placement(port, middle, next, {what, ", second of three"});
    traffic(5 + port);

    expect_malformed(port, count_before, 4, what);
  endtask

  // Case 2: MALFORMED_EN set, with reads waiting toward the drive at the trigger
  task contained_cut();
    qps_tlp open_tlp = write_from(faulty, 12, 128);
    qps_tlp cutting = write_from(faulty, 13, 16);
    qps_rx_item item;
    qps_rx_item next;
    qps_rx_item last;
    longint trigger;
    int malformed_before;
    int contained_before;
    int contained_count;
    note($sformatf("contained: port %0d cuts a write after 2 beats with MALFORMED_EN set", faulty));
    write_bridge(faulty, REG_CTN_CTL, 32'h0000_021f);
    record_count(faulty, REASON_MALFORMED, malformed_before);
    record_count(faulty, REASON_CONTAINED, contained_before);

    // Two reads reach the drive and four wait in the switch
    env.endpoint[faulty].auto_complete = 1'b0;
    env.dll[faulty].tx.hold_class[CLASS_NP] = 1'b1;
    send_reads(faulty, 6, 'h40, 64, last);
    env.wait_sent(last);
    env.wait_cycles(60);

    watched_address = cutting.address;
    item = send_cut(faulty, open_tlp, 2, 2);
    next = send(faulty, cutting);
    void'(send(faulty, write_from(faulty, 14, 16)));
    void'(send(other, new_mem_write(qps_address_map::host_address(90), 256, device(other))));
    void'(send(0, new_mem_write(address_in(other, 1'b0, 'h9000), 256, root())));
    wait_contained(faulty, trigger);
    check_placement(faulty, item, next, "contained");
    note($sformatf("contained: trigger at %0d, the cutting sop at %0d", trigger, next.start_cycle));
    wait_answers('h40, 6);
    env.wait_cycles(300);
    report_figures("sop in an open TLP", faulty, trigger, 'h40, 6);
    read_expect(faulty, REG_CTN_STS, 32'h3f, 32'h11, "QPS_CTN_STS");

    // Release, then ordinary traffic on the new link
    env.dll[faulty].tx.hold_class[CLASS_NP] = 1'b0;
    env.endpoint[faulty].auto_complete = 1'b1;
    settle();
    if (watched_delivery >= 0)
      note($sformatf("contained: the TLP of the cutting sop was delivered at %0d", watched_delivery
           ));
    else note("contained: the TLP of the cutting sop was not delivered");
    release_port(faulty);
    exercise(faulty, 'h50);

    expect_malformed(faulty, malformed_before, 1, "contained");
    record_count(faulty, REASON_CONTAINED, contained_count);
    check(contained_count - contained_before == ((watched_delivery >= 0) ? 1 : 2), $sformatf(
          "contained: %0d CONTAINED records with the cutting TLP %s",
          contained_count - contained_before,
          (watched_delivery >= 0) ? "delivered" : "not delivered"
          ));
  endtask

  virtual task body();
    configure();
    start_watch();
    note($sformatf("faulty drive on port %0d, case %s", faulty, selected_case));
    if (wanted("drive")) drive_cut();
    if (wanted("upstream")) upstream_cut();
    if (wanted("cut_through")) begin
      cut_through(0, other, 1'b1);
      write_bridge(faulty, REG_CTN_CTL, 32'h0000_0217);
      cut_through(faulty, 0, DOWN_LANES == 8);
    end
    if (wanted("placements")) begin
      write_bridge(faulty, REG_CTN_CTL, 32'h0000_0217);
      placements(faulty);
      placements(0);
    end
    if (wanted("contained")) contained_cut();
    note($sformatf("%0d TLPs cut by a sop", cuts));
    check_buffer(1'b1, "after the cut TLPs");
  endtask
endclass

class qps_framing_registry;
  static function qps_test create(string name);
    case (name)
      "sop_in_open_tlp": begin
        qps_test_sop_in_open_tlp selected = new();
        return selected;
      end
      default: return null;
    endcase
  endfunction
endclass
