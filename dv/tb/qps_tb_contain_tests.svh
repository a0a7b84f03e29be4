// Containment, reset and corner-case tests

// Port watch and answer bookkeeping of the containment tests
virtual class qps_contain_test extends qps_directed_test;
  // What each port showed, in testbench cycles
  longint last_accept[NUM_PORTS];
  longint last_nullify[NUM_PORTS];
  longint disable_rise[NUM_PORTS];
  longint disable_fall[NUM_PORTS];
  longint valid_rise[NUM_PORTS];
  longint valid_fall[NUM_PORTS];
  longint link_fall[NUM_PORTS];
  int starts_while_down[NUM_PORTS];
  longint accept_cycles[NUM_PORTS][$];
  bit log_accepts;
  int reads_forwarded[NUM_PORTS];
  bit link_seen[NUM_PORTS];
  bit watching;

  // Reads of the root complex by tag: delivery at a drive, and the answer at port 0
  longint forwarded_cycle[int];
  longint answer_cycle[int];
  bit [2:0] answer_status[int];
  int answer_count[int];
  qps_rx_item first_read;

  function new(string name);
    super.new(name);
    for (int p = 0; p < NUM_PORTS; p++) begin
      last_accept[p]  = -1;
      last_nullify[p] = -1;
      disable_rise[p] = -1;
      disable_fall[p] = -1;
      valid_rise[p]   = -1;
      valid_fall[p]   = -1;
      link_fall[p]    = -1;
    end
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (port != 0 && (tlp.is_mem_read() || tlp.is_atomic()) && tlp.requester_id == root() &&
        tlp.tag >= 8'h40) begin
      forwarded_cycle[int'(tlp.tag)] = qps_report::cycle;
      reads_forwarded[port]++;
    end
    if (port == 0 && tlp.is_cpl() && tlp.requester_id == root() && tlp.tag >= 8'h40) begin
      int tag = int'(tlp.tag);
      if (!answer_count.exists(tag)) answer_count[tag] = 0;
      answer_count[tag]++;
      answer_cycle[tag]  = qps_report::cycle;
      answer_status[tag] = tlp.status;
    end
  endfunction

  virtual function void on_link(int port, bit up);
    super.on_link(port, up);
    if (!up) link_fall[port] = qps_report::cycle;
  endfunction

  // Sample at the falling edge, after every port model has taken the rising one
  task watch_ports();
    bit disable_was[NUM_PORTS];
    bit valid_was[NUM_PORTS];
    forever begin
      @(negedge ctrl.clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit disable_now = (p != 0) && vifs[p].cb.link_disable === 1'b1;
        bit valid_now = vifs[p].cb.fc_valid === 1'b1;
        if (env.dll[p].tx.accepted_now) begin
          last_accept[p] = qps_report::cycle;
          if (log_accepts) accept_cycles[p].push_back(qps_report::cycle);
          if (vifs[p].cb.tx_sop === 1'b1 && !link_seen[p]) starts_while_down[p]++;
          if (vifs[p].cb.tx_eop === 1'b1 && vifs[p].cb.tx_nullify === 1'b1)
            last_nullify[p] = qps_report::cycle;
        end
        if (disable_now && !disable_was[p]) disable_rise[p] = qps_report::cycle;
        if (!disable_now && disable_was[p]) disable_fall[p] = qps_report::cycle;
        if (valid_now && !valid_was[p]) valid_rise[p] = qps_report::cycle;
        if (!valid_now && valid_was[p]) valid_fall[p] = qps_report::cycle;
        disable_was[p] = disable_now;
        valid_was[p] = valid_now;

        // The switch sees at the next edge what the port model drove at this one
        link_seen[p] = env.dll[p].link_up;
      end
    end
  endtask

  task start_watch();
    if (watching) return;
    watching = 1'b1;
    fork
      watch_ports();
    join_none
  endtask

  // Reads of the root complex toward a port, one tag each.
  // Each read is aligned to its own size, so none crosses a 4 KB boundary and is malformed.
  task send_reads(int port, int count, int first_tag, int bytes = 64,
                  output qps_rx_item last);
    int stride = 64 * ((bytes + 63) / 64);
    for (int i = 0; i < count; i++) begin
      last = send(0, new_mem_read(address_in(port, 1'b1, stride * (first_tag + i)), bytes, root(),
                                  8'(first_tag + i)));
      if (i == 0) first_read = last;
    end
  endtask

  // Writes of the root complex toward a port
  function void send_writes(int port, int count, int bytes, int offset);
    for (int i = 0; i < count; i++)
      void'(send(0, new_mem_write(address_in(port, 1'b0, offset + 512 * i), bytes, root())));
  endfunction

  // Malformed write from a drive: one dword more than its Length
  function qps_rx_item send_malformed(int port);
    qps_tlp tlp = new_mem_write(qps_address_map::host_address(port), 64, device(port));
    tlp.frame_extra = 1;
    return send(port, tlp);
  endfunction

  // Wait for the model to see the containment of a port, and return its trigger cycle
  task wait_contained(int port, output longint trigger, input int limit = 2000);
    int waited = 0;
    while (!env.model.contained[port] && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    trigger = env.model.trigger_cycle[port];
    check(env.model.contained[port], $sformatf("port %0d was not contained", port));
  endtask

  // Wait for the answers of a range of tags, those not delivered to a drive
  task wait_answers(int first_tag, int count, int limit = 3000);
    int waited = 0;
    bit done = 1'b0;
    while (!done && waited < limit) begin
      done = 1'b1;
      for (int t = first_tag; t < first_tag + count; t++)
      if (!forwarded_cycle.exists(t) && !answer_cycle.exists(t)) done = 1'b0;
      if (!done) env.wait_cycles(1);
      waited++;
    end
  endtask

  // Answers owed for a range of tags: count, and the cycle of the last one
  function void owed_answers(int first_tag, int count, output int owed, output int answered,
                             output longint last);
    owed = 0;
    answered = 0;
    last = -1;
    for (int t = first_tag; t < first_tag + count; t++) begin
      if (forwarded_cycle.exists(t)) continue;
      owed++;
      if (!answer_cycle.exists(t)) continue;
      answered++;
      if (answer_cycle[t] > last) last = answer_cycle[t];
    end
  endfunction

  // Release a contained port and wait for its new link
  task release_port(int port);
    env.dll[port].enable_link = 1'b1;
    write_bridge(port, REG_CTN_STS, 32'h1);
    wait_link(port, 1'b1);
  endtask

  // Ordinary traffic through a port in both directions
  task exercise(int port, int first_tag);
    send_writes(port, 2, 256, 'h8000);
    for (int i = 0; i < 2; i++)
      void'(send(0, new_mem_read(address_in(port, 1'b0, 'h8000 + 64 * i), 64, root(),
                                 8'(first_tag + i))));
    void'(send(port, new_mem_write(qps_address_map::host_address(200 + port), 128, device(port))));
    void'(send(port, new_mem_read(qps_address_map::host_address(200 + port), 64, device(port),
                                  8'(first_tag))));
    settle();
  endtask

  // Beat and answer figures of one containment, relative to the cycle the switch sees the trigger
  function void report_figures(string label, int port, longint trigger, int first_tag, int count,
                               longint busy_from = -1);
    longint seen = trigger + 1;
    longint beat_delay = (last_accept[port] >= seen) ? last_accept[port] - seen : 0;
    int owed;
    int answered;
    longint last;
    owed_answers(first_tag, count, owed, answered, last);
    $display("MEASURED containment %s, port %0d: last transmit beat %0d cycles after the trigger%s (target at most 16)",
             label, port, beat_delay, (busy_from >= 0) ? ", port busy at the trigger" : "");
    check(beat_delay <= 16, $sformatf(
          "%s: port %0d accepted a transmit beat %0d cycles after the trigger", label, port,
          beat_delay));
    if (busy_from >= 0)
      check(last_accept[port] >= seen, $sformatf(
            "%s: port %0d sent nothing from the trigger on, so its 16-cycle bound was not exercised",
            label, port));
    check(disable_rise[port] >= seen - 1 && disable_rise[port] <= seen + 16, $sformatf(
          "%s: link_disable of port %0d rose %0d cycles after the trigger", label, port,
          disable_rise[port] - seen));
    if (count == 0) return;
    $display("MEASURED containment %s, port %0d: %0d queued requests answered, last %0d cycles after the trigger (target at most 256)",
             label, port, answered, (last >= 0) ? last - seen : 0);
    check(answered == owed, $sformatf(
          "%s: %0d of %0d requests queued toward port %0d were answered", label, answered, owed,
          port));
    check(last < 0 || last - seen <= 256, $sformatf(
          "%s: the last answer left %0d cycles after the trigger", label, last - seen));
    for (int t = first_tag; t < first_tag + count; t++)
    if (answer_count.exists(t))
      check(answer_count[t] == 1, $sformatf(
            "%s: request tag %02h got %0d completions", label, t, answer_count[t]));
  endfunction
endclass

// The 16-cycle and 256-cycle figures for every trigger, with every NP header credit toward the port in use
class qps_test_containment_figures extends qps_contain_test;
  string labels[5] = '{"surprise link-down", "poisoned write", "receiver overflow",
                       "malformed TLP", "egress stall"};

  function new();
    super.new("containment_figures");
  endfunction

  // Drives take posted writes without limit and stop returning NP credits on request
  virtual function void prepare();
    for (int p = 1; p < NUM_PORTS; p++) begin
      env.dll[p].tx.init_h[CLASS_P]  = 0;
      env.dll[p].tx.init_d[CLASS_P]  = 0;
      env.dll[p].tx.init_h[CLASS_NP] = 2;
      env.dll[p].tx.init_d[CLASS_NP] = 2;
      env.endpoint[p].auto_complete  = 1'b0;
    end
  endfunction

  task wait_port_busy(int port, int limit = 2000);
    int waited = 0;
    while (last_accept[port] < qps_report::cycle - 1 && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
  endtask

  task round(int kind, int port, int first_tag);
    int reads = initial_header_credits(0, CLASS_NP) + 2;
    int timeout = 1024;
    qps_rx_item last;
    qps_rx_item item;
    longint trigger;
    longint busy = -1;
    longint earliest;
    longint latest;
    int forwarded_before = reads_forwarded[port];
    note($sformatf("%s on port %0d", labels[kind], port));
    if (kind == TRIGGER_POISON) write_bridge(port, REG_CTN_CTL, 32'h0000_031f);
    if (kind == TRIGGER_STALL) write_bridge(port, REG_STALL_TIMEOUT, timeout);

    // Two reads reach the drive, and the rest hold every upstream NP header credit
    env.dll[port].tx.hold_class[CLASS_NP] = 1'b1;
    env.dll[port].tx.backpressure_percent = 30;
    send_reads(port, reads, first_tag, 64, last);
    env.wait_sent(last);
    env.wait_cycles(40);
    note($sformatf("%0d reads reached port %0d, %0d wait in the switch",
                   reads_forwarded[port] - forwarded_before, port,
                   reads - (reads_forwarded[port] - forwarded_before)));

    // Posted writes cross the port at the trigger, except for the stall, which they would reset.
    // Every write is received before the trigger, so each is unwound or delivered by the egress.
    if (kind != TRIGGER_STALL) begin
      qps_rx_item write;
      for (int i = 0; i < 6; i++)
        write = send(0, new_mem_write(address_in(port, 1'b0, 'h1_0000 + 4096 * kind + 512 * i),
                                      512, root()));
      env.wait_sent(write);
      wait_port_busy(port);
      busy = qps_report::cycle;
    end

    case (kind)
      TRIGGER_SURPRISE: env.dll[port].enable_link = 1'b0;
      TRIGGER_POISON: begin
        qps_tlp tlp = new_mem_write(qps_address_map::host_address(port), 64, device(port));
        tlp.ep = 1'b1;
        void'(send(port, tlp));
      end
      TRIGGER_OVERFLOW: begin
        // The host leaves the drive's reads unanswered, so no completion heads for the closed port
        env.endpoint[0].auto_complete = 1'b0;
        env.dll[0].tx.stall = 1'b1;
        for (int i = 0; i <= initial_header_credits(port, CLASS_NP); i++) begin
          item = new(new_mem_read(qps_address_map::host_address(i), 4, device(port), 8'(i)));
          item.overflow = (i == initial_header_credits(port, CLASS_NP));
          env.send_item(port, item);
        end
        env.wait_sent(item, 20000);
        env.dll[0].tx.stall = 1'b0;
      end
      TRIGGER_MALFORMED: void'(send_malformed(port));
      default: begin
        // The timer runs from the later of the last accepted beat and the sop of the first read
        longint start = (last_accept[port] > first_read.start_cycle + 1) ? last_accept[port] :
            first_read.start_cycle + 1;
        earliest = start + timeout;
        latest = earliest + 32;
        note($sformatf("stall trigger due between cycles %0d and %0d", earliest, latest));
        env.model.set_error(port, KIND_STALL);
        env.model.trigger(port, TRIGGER_STALL, latest);

        // Return the held NP credits once the stall has closed the port, so that the waiting
        // reads could cross it if the port did not close
        while (qps_report::cycle <= latest) env.wait_cycles(1);
        env.dll[port].tx.hold_class[CLASS_NP] = 1'b0;
        while (qps_report::cycle < latest + 20) env.wait_cycles(1);
      end
    endcase
    wait_contained(port, trigger, 25000);
    wait_answers(first_tag, reads);
    env.wait_cycles(300);

    if (kind != TRIGGER_STALL) begin
      report_figures(labels[kind], port, trigger, first_tag, reads, busy);
    end else begin
      // The stall trigger cycle is known only within its window, so its figures are ranges
      int owed;
      int answered;
      longint last_answer;
      owed_answers(first_tag, reads, owed, answered, last_answer);
      $display("MEASURED containment egress stall, port %0d: last transmit beat %0d cycles before the earliest trigger cycle (target at most 16 after)",
               port, earliest - last_accept[port]);
      $display("MEASURED containment egress stall, port %0d: %0d queued requests answered, last between %0d and %0d cycles after the trigger (target at most 256)",
               port, answered, last_answer - latest, last_answer - earliest);
      check(answered == owed, $sformatf("egress stall: %0d of %0d waiting reads answered",
                                        answered, owed));
      check(last_answer - latest <= 256, $sformatf(
            "egress stall: the last answer left %0d cycles after the latest trigger cycle",
            last_answer - latest));
      check(last_accept[port] <= latest + 16, $sformatf(
            "egress stall: a beat crossed the port in cycle %0d, after the latest trigger cycle %0d plus 16",
            last_accept[port], latest));
    end
    read_expect(port, REG_CTN_STS, 32'h0000_003f, 32'h1 | (32'h2 << kind), "QPS_CTN_STS");

    // Release, then ordinary traffic on the new link
    env.dll[port].tx.hold_class[CLASS_NP] = 1'b0;
    env.dll[port].tx.backpressure_percent = 0;
    settle();
    env.endpoint[0].auto_complete = 1'b1;
    release_port(port);
    if (kind == TRIGGER_POISON) write_bridge(port, REG_CTN_CTL, 32'h0000_021f);
    if (kind == TRIGGER_STALL) write_bridge(port, REG_STALL_TIMEOUT, 32'h0001_0000);
    exercise(port, first_tag + 32);
  endtask

  virtual task body();
    configure();
    start_watch();
    for (int kind = 0; kind < 5; kind++) round(kind, 1 + kind % NUM_DOWN, 'h40 + 36 * kind);
    check_buffer(1'b1, "after the five triggers");
  endtask
endclass

// Two ports contained in the same cycle, then a trigger on one port while the other drains
class qps_test_containment_two_ports extends qps_contain_test;
  function new();
    super.new("containment_two_ports");
  endfunction

  virtual function void prepare();
    for (int p = 1; p < NUM_PORTS; p++) begin
      env.dll[p].tx.init_h[CLASS_NP] = 1;
      env.dll[p].tx.init_d[CLASS_NP] = 1;
      env.endpoint[p].auto_complete  = 1'b0;
    end
  endfunction

  task fill(int port, int count, int first_tag);
    qps_rx_item last;
    env.dll[port].tx.hold_class[CLASS_NP] = 1'b1;
    send_reads(port, count, first_tag, 64, last);
    env.wait_sent(last);
  endtask

  task unhold();
    for (int p = 1; p < NUM_PORTS; p++) env.dll[p].tx.hold_class[CLASS_NP] = 1'b0;
  endtask

  // Posted writes toward both ports, still crossing them when the triggers come. They alternate
  // between the ports, so that an x8 port does not finish its share before the other starts.
  task stream(int offset);
    int waited = 0;
    for (int i = 0; i < 8; i++)
      for (int p = 1; p <= 2; p++)
        void'(send(0, new_mem_write(address_in(p, 1'b0, offset + 512 * i), 512, root())));
    while ((last_accept[1] < qps_report::cycle - 1 || last_accept[2] < qps_report::cycle - 1) &&
           waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(waited < 2000, "the writes toward ports 1 and 2 did not start");
  endtask

  virtual task body();
    longint trigger_a;
    longint trigger_b;
    qps_tlp poisoned;
    qps_tlp bad;
    configure();
    start_watch();

    // Malformed TLP on port 1 and poisoned write on port 2, with eop beats in the same cycle
    note("malformed TLP on port 1 and poisoned write on port 2 in the same cycle");
    write_bridge(2, REG_CTN_CTL, 32'h0000_031f);
    fill(1, 8, 8'h40);
    fill(2, 8, 8'h50);
    env.wait_cycles(40);
    stream('h1_0000);
    bad = new_mem_write(qps_address_map::host_address(1), 64, device(1));
    bad.frame_extra = 1;
    poisoned = new_mem_write(qps_address_map::host_address(2), 68, device(2));
    poisoned.ep = 1'b1;
    void'(send(1, bad));
    void'(send(2, poisoned));
    wait_contained(1, trigger_a);
    wait_contained(2, trigger_b);
    check(trigger_a == trigger_b, $sformatf(
          "the two triggers fell in cycles %0d and %0d, not in one cycle", trigger_a, trigger_b));
    wait_answers(8'h40, 24);
    env.wait_cycles(300);
    report_figures("same-cycle malformed TLP", 1, trigger_a, 8'h40, 8, 1);
    report_figures("same-cycle poisoned write", 2, trigger_b, 8'h50, 8, 1);
    read_expect(1, REG_CTN_STS, 32'h3f, 32'h11, "QPS_CTN_STS of port 1");
    read_expect(2, REG_CTN_STS, 32'h3f, 32'h05, "QPS_CTN_STS of port 2");
    unhold();
    settle();
    release_port(1);
    release_port(2);
    write_bridge(2, REG_CTN_CTL, 32'h0000_021f);
    exercise(1, 8'h90);
    exercise(2, 8'h98);

    // A surprise link-down of port 2 while port 1 drains its answers
    note("surprise link-down of port 2 while port 1 drains");
    fill(1, 10, 8'h60);
    fill(2, 6, 8'h70);
    env.wait_cycles(40);
    stream('h2_0000);
    void'(send_malformed(1));
    wait_contained(1, trigger_a);
    while (qps_report::cycle < trigger_a + 12) env.wait_cycles(1);

    // Take the link down just after a write starts at port 2, since the writes reach it with gaps
    for (int waited = 0; waited < 400; waited++) begin
      if (env.dll[2].tx.in_frame && qps_report::cycle - env.dll[2].tx.frame_sop_cycle < 3) break;
      env.wait_cycles(1);
    end
    env.dll[2].enable_link = 1'b0;
    wait_contained(2, trigger_b);
    wait_answers(8'h60, 24);
    env.wait_cycles(300);
    report_figures("malformed TLP with a later trigger", 1, trigger_a, 8'h60, 10, 1);
    report_figures("surprise link-down during a drain", 2, trigger_b, 8'h70, 6, 1);
    unhold();
    settle();
    release_port(1);
    release_port(2);
    exercise(1, 8'ha0);
    exercise(2, 8'ha8);
    check_buffer(1'b1, "after the two-port containments");
  endtask
endclass

// Release while posted writes of the old link wait for host credits, then the new link
class qps_test_release_holding extends qps_contain_test;
  int port;
  int old_sent;
  int old_delivered;
  longint old_last;

  function new();
    super.new("release_holding");
    port = 1;
  endfunction

  virtual function void on_delivered(int at, qps_tlp tlp);
    super.on_delivered(at, tlp);
    if (at == 0 && tlp.is_mem_write() && tlp.requester_id == device(port) &&
        tlp.address >= qps_address_map::host_address(64) &&
        tlp.address < qps_address_map::host_address(64) + 64'(256 * old_sent)) begin
      old_delivered++;
      old_last = qps_report::cycle;
    end
  endfunction

  virtual task body();
    qps_tlp bad;
    longint trigger;
    int waited = 0;
    configure();
    start_watch();

    // The host stops returning posted credits, so the drive's writes back up in the switch
    note($sformatf("port %0d writes to a host that returns no posted credits", port));
    env.dll[0].tx.hold_class[CLASS_P] = 1'b1;
    old_sent = 24;
    for (int i = 0; i < old_sent; i++)
      void'(send(port, new_mem_write(qps_address_map::host_address(64) + 64'(256 * i), 256,
                                     device(port))));
    env.wait_cycles(800);
    note($sformatf("%0d of %0d writes reached the host", old_delivered, old_sent));
    check(old_delivered < old_sent, "no write of the drive was held in the switch");

    // Contain the port with a malformed read, since its posted credits are used up
    bad = new_mem_read(qps_address_map::host_address(1), 4, device(port), 8'h30);
    bad.last_be = 4'hf;

    // Writes the drive could not send yet would hold the read back, so they are not sent
    old_sent -= env.dll[port].rx.pending.size();
    env.dll[port].rx.pending.delete();
    void'(send(port, bad));
    wait_contained(port, trigger);
    env.wait_cycles(100);
    read_expect(port, REG_CTN_STS, 32'h0000_0201, 32'h0000_0201, "QPS_CTN_STS while contained");

    // Release: the port holds old writes, so the link stays off
    note("release with old writes still held");
    write_bridge(port, REG_CTN_STS, 32'h1);
    env.wait_cycles(600);
    read_expect(port, REG_CTN_STS, 32'h0000_0201, 32'h0000_0200, "QPS_CTN_STS after the release");
    check(!env.dll[port].link_up, $sformatf("port %0d came up while it held old writes", port));
    check(vifs[port].cb.link_disable === 1'b1 || vifs[port].cb.fc_valid !== 1'b1, $sformatf(
          "port %0d: link_disable low and fc_valid high while it holds old writes", port));

    // The host returns its credits, the old writes leave, and then the port reopens
    env.dll[0].tx.hold_class[CLASS_P] = 1'b0;
    while (old_delivered < old_sent && waited < 5000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(old_delivered == old_sent, $sformatf("%0d of %0d old writes reached the host",
                                               old_delivered, old_sent));
    wait_link(port, 1'b1);
    note($sformatf("last old write left in cycle %0d, link_disable fell in %0d, fc_valid rose in %0d",
                   old_last, disable_fall[port], valid_rise[port]));
    check(disable_fall[port] > old_last, $sformatf(
          "port %0d: link_disable fell in cycle %0d, before the last old write left in %0d", port,
          disable_fall[port], old_last));
    check(valid_rise[port] >= disable_fall[port], "fc_valid rose before link_disable fell");

    // A full window of the new link's credits in both directions
    for (int i = 0; i < initial_header_credits(port, CLASS_P); i++)
      void'(send(port, new_mem_write(qps_address_map::host_address(96) + 64'(64 * i), 64,
                                     device(port))));
    for (int i = 0; i < initial_header_credits(port, CLASS_NP); i++)
      void'(send(port, new_mem_read(qps_address_map::host_address(96), 64, device(port), 8'(i))));
    send_writes(port, 8, 512, 'h2_0000);
    settle();
    read_expect(port, REG_CTN_STS, 32'h0000_0201, 32'h0, "QPS_CTN_STS on the new link");
    check_buffer(1'b1, "after the new link");
  endtask
endclass

// Upstream link-down in mid-traffic is a hot reset, then TLPs in the first cycle of each link
class qps_test_hot_reset_mid_traffic extends qps_contain_test;
  qps_rx_item first_items[NUM_PORTS];

  function new();
    super.new("hot_reset_mid_traffic");
  endfunction

  task traffic(int count);
    for (int i = 0; i < count; i++)
      for (int p = 1; p < NUM_PORTS; p++) begin
        void'(send(0, new_mem_write(address_in(p, 1'b0, 512 * i), 512, root()), 10));
        void'(send(0, new_mem_read(address_in(p, 1'b1, 256 * i), 256, root(), 8'(16 * p + i))));
        void'(send(p, new_mem_write(qps_address_map::host_address(i), 256, device(p)), 10));
        void'(send(p, new_mem_read(qps_address_map::host_address(i), 128, device(p), 8'(i))));
      end
  endtask

  virtual task body();
    qps_tlp bad;
    bit [31:0] value;
    longint down;
    longint up;
    int fall_at[NUM_PORTS];
    int rise_at[NUM_PORTS];
    int reset_gaps[NUM_PORTS];
    int reset_late[NUM_PORTS];
    configure();
    start_watch();

    // A malformed TLP at port 0 leaves sticky status and a log record
    bad = new_mem_write(address_in(1, 1'b0, 256), 64, root());
    bad.frame_extra = 1;
    void'(send(0, bad));
    settle();
    read_expect(0, REG_ERR_STS, 32'h1, 32'h1, "MALFORMED status before the hot reset");

    // Take the upstream link down in mid-traffic
    traffic(3);
    env.wait_cycles($urandom_range(150, 60));
    note($sformatf("upstream link-down with %0d TLPs expected", env.sb.outstanding()));
    env.dll[0].enable_link = 1'b0;
    while (env.dll[0].link_up) env.wait_cycles(1);
    down = qps_report::cycle;
    env.flush_traffic();
    for (int p = 0; p < NUM_PORTS; p++) begin
      fall_at[p] = -1;
      rise_at[p] = -1;
      reset_gaps[p] = 0;
      reset_late[p] = -1;
    end

    // Watch fc_valid and hot_reset while the upstream link stays down. The port models and the
    // clocking blocks add up to two cycles, so the first four cycles are allowed for the change.
    for (int waited = 1; waited <= 300; waited++) begin
      @(negedge ctrl.clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit valid_now = vifs[p].cb.fc_valid === 1'b1;
        if (fall_at[p] < 0 && !valid_now) fall_at[p] = waited;
        if (fall_at[p] >= 0 && rise_at[p] < 0 && valid_now) rise_at[p] = waited;
        if (p != 0) begin
          if (vifs[p].cb.hot_reset !== 1'b1 && waited > 4) reset_gaps[p]++;
          if (vifs[p].cb.hot_reset === 1'b1 && reset_late[p] < 0) reset_late[p] = waited;
        end
      end
    end
    env.flush_traffic();
    for (int p = 0; p < NUM_PORTS; p++) begin
      note($sformatf("port %0d: fc_valid fell %0d and rose %0d cycles after the link-down", p,
                     fall_at[p], rise_at[p]));
      check(fall_at[p] >= 0 && fall_at[p] <= 4, $sformatf(
            "port %0d: fc_valid fell %0d cycles after the upstream link-down", p, fall_at[p]));
      check(rise_at[p] >= 0 && rise_at[p] <= 128, $sformatf(
            "port %0d: fc_valid rose %0d cycles after the upstream link-down, at most 128", p,
            rise_at[p]));
      if (p != 0) begin
        check(reset_late[p] >= 0 && reset_late[p] <= 4, $sformatf(
              "port %0d: hot_reset rose %0d cycles after the upstream link-down", p,
              reset_late[p]));
        check(reset_gaps[p] == 0, $sformatf(
              "port %0d: hot_reset low in %0d cycles while the upstream link was down", p,
              reset_gaps[p]));
        check(!env.dll[p].link_up, $sformatf("port %0d link up during the hot reset", p));
      end
    end

    // Queue the first TLPs so each goes out in the cycle its link comes up
    for (int p = 0; p < NUM_PORTS; p++) link_up_cycle[p] = -1;
    first_items[0] =
        send(0, new_cfg(1'b0, 1'b0, make_id(0, 0, 0), 0, 4'hf, 0, local_requester, 8'h80));
    for (int p = 1; p < NUM_PORTS; p++)
      first_items[p] = send(p, new_mem_read(qps_address_map::host_address(p), 16, device(p), 8'h81));
    env.dll[0].enable_link = 1'b1;
    env.wait_links_up();
    up = link_up_cycle[0];
    for (int p = 0; p < NUM_PORTS; p++)
      check(first_items[p].start_cycle == link_up_cycle[p], $sformatf(
            "port %0d: first TLP started in cycle %0d, link came up in cycle %0d", p,
            first_items[p].start_cycle, link_up_cycle[p]));
    settle();

    // Sticky status and log survive, and the bridges take traffic again
    env.cfg.primary_bus  = 0;
    env.cfg.internal_bus = 0;
    read_expect(0, REG_ERR_STS, 32'h1, 32'h1, "sticky MALFORMED status after the hot reset");
    read_bridge(0, REG_REASON_COUNT0 + 4 * REASON_MALFORMED, value);
    check(value >= 1, $sformatf("MALFORMED record count %0d after the hot reset", value));
    configure();
    traffic(2);
    settle();
    check_buffer(1'b1, "after the hot reset");
  endtask
endclass

// Secondary Bus Reset and Link Disable take the link down without containment
class qps_test_link_controls_no_surprise extends qps_contain_test;
  function new();
    super.new("link_controls_no_surprise");
  endfunction

  virtual function void prepare();
    for (int p = 1; p < NUM_PORTS; p++) begin
      env.dll[p].tx.init_h[CLASS_NP] = 1;
      env.dll[p].tx.init_d[CLASS_NP] = 1;
    end
  endfunction

  // Reads toward the port, answered with UR once the control takes the link down
  task control_round(string what, int bridge, int port, int offset, bit [31:0] value,
                     bit [3:0] be, int first_tag);
    qps_rx_item last;
    int owed;
    int answered;
    longint last_answer;
    note($sformatf("%s in bridge %0d with SURPRISE_EN set", what, bridge));
    env.dll[port].tx.hold_class[CLASS_NP] = 1'b1;
    send_reads(port, 6, first_tag, 64, last);
    env.wait_sent(last);
    env.wait_cycles(20);
    write_bridge(bridge, offset, value, be);
    wait_link(port, 1'b0);
    env.wait_cycles(300);
    for (int p = 1; p < NUM_PORTS; p++) begin
      read_expect(p, REG_CTN_STS, 32'h0000_003f, 32'h0, {"QPS_CTN_STS after ", what});
      read_expect(p, REG_ERR_STS, 32'h0000_0040, 32'h0, {"SURPRISE_DOWN status after ", what});
    end
    owed_answers(first_tag, 6, owed, answered, last_answer);
    check(answered == owed, $sformatf("%s: %0d of %0d waiting reads answered", what, answered,
                                      owed));
    for (int t = first_tag; t < first_tag + 6; t++)
    if (!forwarded_cycle.exists(t) && answer_status.exists(t))
      check(answer_status[t] == CPL_UR, $sformatf("%s: read tag %02h answered with status %0d",
                                                  what, t, answer_status[t]));
    env.dll[port].tx.hold_class[CLASS_NP] = 1'b0;
    write_bridge(bridge, offset, 32'h0, be);
    for (int p = 1; p < NUM_PORTS; p++) wait_link(p, 1'b1);
    exercise(port, first_tag + 16);
  endtask

  virtual task body();
    longint trigger;
    configure();
    start_watch();
    control_round("Link Disable", 1, 1, REG_LINK_CONTROL, 32'h0000_0010, 4'h1, 8'h40);
    check(disable_rise[1] >= 0, "Link Disable did not assert link_disable");
    control_round("Secondary Bus Reset", NUM_DOWN, NUM_DOWN, REG_BRIDGE_CONTROL, 32'h0040_0000,
                  4'h4, 8'h60);
    control_round("Secondary Bus Reset of the upstream bridge", 0, 1, REG_BRIDGE_CONTROL,
                  32'h0040_0000, 4'h4, 8'h80);

    // The link has been up since, so a real link failure still contains the port
    note($sformatf("surprise link-down of port %0d after the controls", NUM_DOWN));
    env.dll[NUM_DOWN].enable_link = 1'b0;
    wait_contained(NUM_DOWN, trigger);
    env.wait_cycles(100);
    read_expect(NUM_DOWN, REG_CTN_STS, 32'h3f, 32'h03, "QPS_CTN_STS after a surprise link-down");
    release_port(NUM_DOWN);
    exercise(NUM_DOWN, 8'ha0);
  endtask
endclass

// Nullified and malformed tails toward a closed port, and toward one that closes mid-TLP
class qps_test_closed_port_bad_tails extends qps_contain_test;
  int port;

  function new();
    super.new("closed_port_bad_tails");
    port = 1;
  endfunction

  task counts(output int closed, output int malformed);
    bit [31:0] value;
    read_bridge(port, REG_REASON_COUNT0 + 4 * REASON_PORT_CLOSED, value);
    closed = int'(value);
    read_bridge(0, REG_REASON_COUNT0 + 4 * REASON_MALFORMED, value);
    malformed = int'(value);
  endtask

  // A 512-byte write toward the port whose tail is nullified or one dword long
  function qps_rx_item tail_write(bit nullify, int offset, int stall);
    qps_tlp tlp = new_mem_write(address_in(port, 1'b1, offset), 512, root());
    qps_rx_item item;
    if (!nullify) tlp.frame_extra = 1;
    item = new(tlp);
    item.nullify = nullify;
    item.stall_before_last = stall;
    env.send_item(0, item);
    return item;
  endfunction

  task expect_counts(int closed_before, int malformed_before, int closed_more, int malformed_more,
                     string when);
    int closed;
    int malformed;
    counts(closed, malformed);
    note($sformatf("%s: PORT_CLOSED records of port %0d %0d, MALFORMED records of port 0 %0d",
                   when, port, closed - closed_before, malformed - malformed_before));
    check(closed - closed_before == closed_more, $sformatf(
          "%s: %0d PORT_CLOSED records, expected %0d", when, closed - closed_before, closed_more));
    check(malformed - malformed_before == malformed_more, $sformatf(
          "%s: %0d MALFORMED records, expected %0d", when, malformed - malformed_before,
          malformed_more));
  endtask

  virtual task body();
    int closed;
    int malformed;
    qps_rx_item item;
    longint trigger;
    configure();
    start_watch();

    // Toward a port closed by Link Disable
    note($sformatf("bad tails toward port %0d closed by Link Disable", port));
    write_bridge(port, REG_LINK_CONTROL, 32'h0000_0010, 4'h1);
    wait_link(port, 1'b0);
    env.wait_cycles(50);
    counts(closed, malformed);
    item = tail_write(1'b1, 0, 20);
    item = tail_write(1'b0, 4096, 20);
    item = tail_write(1'b1, 8192, 0);
    item = tail_write(1'b0, 12288, 0);
    env.wait_sent(item);
    settle();
    expect_counts(closed, malformed, 0, 2, "closed port");
    write_bridge(port, REG_LINK_CONTROL, 32'h0, 4'h1);
    wait_link(port, 1'b1);

    // The port is contained while each write is cut through, and its tail then turns out bad
    for (int nullify = 1; nullify >= 0; nullify--) begin
      int waited = 0;
      note($sformatf("surprise link-down of port %0d while a write with a %s tail is cut through",
                     port, nullify ? "nullified" : "malformed"));
      counts(closed, malformed);
      item = tail_write(nullify, 20480 + 4096 * nullify, 50);
      while ((item.start_cycle == 0 || last_accept[port] < item.start_cycle) && waited < 2000) begin
        env.wait_cycles(1);
        waited++;
      end
      check(waited < 2000, "the write was not started toward the port before its tail");
      env.dll[port].enable_link = 1'b0;
      wait_contained(port, trigger);
      env.wait_sent(item);
      settle();
      expect_counts(closed, malformed, 0, nullify ? 0 : 1,
                    nullify ? "nullified tail at a closing port" : "malformed tail at a closing port");
      release_port(port);
    end
    exercise(port, 8'h40);
    check_buffer(1'b1, "after the bad tails");
  endtask
endclass

// Posted TLPs and completions toward a closed port are logged by the closed port
class qps_test_closed_port_record extends qps_contain_test;
  int port;

  function new();
    super.new("closed_port_record");
    port = 1;
  endfunction

  task closed_counts(output int at_port, output int at_upstream);
    bit [31:0] value;
    read_bridge(port, REG_REASON_COUNT0 + 4 * REASON_PORT_CLOSED, value);
    at_port = int'(value);
    read_bridge(0, REG_REASON_COUNT0 + 4 * REASON_PORT_CLOSED, value);
    at_upstream = int'(value);
  endtask

  virtual task body();
    int at_port;
    int at_upstream;
    int now_port;
    int now_upstream;
    int waited = 0;
    configure();
    start_watch();

    // The host answers the drive's read 400 cycles after it arrives
    env.endpoint[0].min_delay = 400;
    env.endpoint[0].max_delay = 400;
    void'(send(port, new_mem_read(qps_address_map::host_address(port), 64, device(port), 8'h21)));
    while (env.endpoint[0].requests_seen == 0 && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end

    // Close the port with Link Disable, then send a write toward it
    note($sformatf("a write and a completion toward port %0d closed by Link Disable", port));
    write_bridge(port, REG_LINK_CONTROL, 32'h0000_0010, 4'h1);
    wait_link(port, 1'b0);
    closed_counts(at_port, at_upstream);
    void'(send(0, new_mem_write(address_in(port, 1'b0, 'h100), 256, root())));
    env.wait_cycles(600);
    closed_counts(now_port, now_upstream);
    note($sformatf("PORT_CLOSED records: %0d at port %0d, %0d at port 0", now_port - at_port, port,
                   now_upstream - at_upstream));
    check(now_port - at_port == 2, $sformatf(
          "port %0d logged %0d PORT_CLOSED records, expected 2", port, now_port - at_port));
    check(now_upstream == at_upstream, $sformatf(
          "port 0 logged %0d PORT_CLOSED records, expected none", now_upstream - at_upstream));
    env.endpoint[0].min_delay = 4;
    env.endpoint[0].max_delay = 40;
    write_bridge(port, REG_LINK_CONTROL, 32'h0, 4'h1);
    wait_link(port, 1'b1);
    exercise(port, 8'h40);
  endtask
endclass

// Link-down during a stream of reads and during a two-beat AtomicOp
class qps_test_link_down_reads extends qps_contain_test;
  int port;
  bit armed;
  longint atomic_cut;

  function new();
    super.new("link_down_reads");
    port = 1;
    atomic_cut = -1;
  endfunction

  // Drop the link after the sop of a CAS is taken and while ready holds its next beat back
  task cut_atomic();
    forever begin
      @(negedge ctrl.clk);
      if (!armed) continue;
      if (env.dll[port].tx.accepted_now && vifs[port].cb.tx_sop === 1'b1 &&
          vifs[port].cb.tx_eop !== 1'b1 && vifs[port].cb.tx_data[7:0] == {FMT_4DW_DATA, TYPE_CAS} &&
          !env.dll[port].tx.ready_now) begin
        env.dll[port].tx.stall = 1'b1;
        env.dll[port].enable_link = 1'b0;
        atomic_cut = qps_report::cycle;
        armed = 1'b0;
      end
    end
  endtask

  task reopen_window(int first_tag);
    int waited = 0;
    int answered = 0;
    qps_rx_item last;
    note($sformatf("a full NP credit window of reads toward port %0d after it reopened", port));
    send_reads(port, initial_header_credits(0, CLASS_NP), first_tag, 128, last);
    env.wait_sent(last);
    settle();
    for (int t = first_tag; t < first_tag + initial_header_credits(0, CLASS_NP); t++)
    if (answer_status.exists(t) && answer_status[t] == CPL_SC) answered++;
    check(answered == initial_header_credits(0, CLASS_NP), $sformatf(
          "%0d of %0d reads completed by the drive after the reopen", answered,
          initial_header_credits(0, CLASS_NP)));
  endtask

  virtual task body();
    longint trigger;
    int owed;
    int answered;
    longint last_answer;
    int waited = 0;
    int atomics = 0;
    configure();
    start_watch();
    fork
      cut_atomic();
    join_none

    // Surprise link-down in the middle of a stream of reads
    note($sformatf("stream of 40 reads toward port %0d, link-down after the tenth", port));
    env.dll[port].tx.backpressure_percent = 50;
    for (int i = 0; i < 40; i++) begin
      void'(send(0, new_mem_read(address_in(port, 1'b1, 64 * i), 64, root(), 8'(8'h40 + i))));
      if (i == 10) begin
        while (reads_forwarded[port] < 10 && waited < 2000) begin
          env.wait_cycles(1);
          waited++;
        end
        env.dll[port].enable_link = 1'b0;
      end
    end
    wait_contained(port, trigger);
    wait_answers(8'h40, 40);
    env.wait_cycles(300);
    owed_answers(8'h40, 40, owed, answered, last_answer);
    note($sformatf("%0d reads reached the drive, %0d were answered by the switch",
                   40 - owed, answered));
    check(owed > 0 && answered == owed, $sformatf("%0d of %0d reads not delivered were answered",
                                                  answered, owed));
    for (int t = 8'h40; t < 8'h68; t++)
    if (answer_count.exists(t))
      check(answer_count[t] == 1, $sformatf("read tag %02h got %0d completions", t,
                                            answer_count[t]));
    // The drive's answers to delivered reads died with its link
    env.dll[port].tx.backpressure_percent = 0;
    env.dll[port].rx.pending.delete();
    env.endpoint[port].queue.delete();
    settle();
    release_port(port);
    reopen_window(8'h70);

    // Link-down between the two beats of a compare-and-swap
    note($sformatf("link-down between the beats of a CAS toward port %0d", port));
    env.dll[port].tx.backpressure_percent = 70;
    armed = 1'b1;
    for (int i = 0; i < 24 && armed; i++) begin
      void'(send(0, atomic(TYPE_CAS, address_in(port, 1'b1, 'h10000 + 32 * i), 32, root(),
                           8'(8'hc0 + i))));
      atomics++;
      env.wait_cycles(12);
    end
    if (armed) begin
      armed = 1'b0;
      note(DOWN_BYTES == 64 ? "a CAS is one beat on this build, so no CAS was cut" :
           "no CAS met a held ready");
      check(DOWN_BYTES == 64, "no CAS was cut between its beats");
      env.dll[port].enable_link = 1'b0;
    end else note($sformatf("link taken down after a CAS sop in cycle %0d", atomic_cut));
    wait_contained(port, trigger);
    env.wait_cycles(400);
    owed_answers(8'hc0, atomics, owed, answered, last_answer);
    note($sformatf("%0d atomics sent, %0d delivered, %0d answered by the switch", atomics,
                   atomics - owed, answered));
    check(answered == owed, $sformatf("%0d of %0d atomics not delivered were answered", answered,
                                      owed));
    env.dll[port].tx.stall = 1'b0;
    env.dll[port].tx.backpressure_percent = 0;
    settle();
    release_port(port);
    reopen_window(8'h20 + 8'h60);
    check_buffer(1'b1, "after the link-downs");
  endtask
endclass

// Link-down during a 512-byte cut-through write, in both directions and from a slow drive
class qps_test_link_down_cut_through extends qps_contain_test;
  int slow;
  int host_writes;

  function new();
    super.new("link_down_cut_through");
    slow = NUM_DOWN;
  endfunction

  // The slow drive trains at Gen1
  virtual function void prepare();
    env.dll[slow].speed = 1;
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (port == 0 && tlp.is_mem_write() && tlp.address[15:12] == 4'h7) host_writes++;
  endfunction

  // A drive's link fails after port 0 has started sending its write to the host. A drive slower
  // than port 0 may not be started before its tail, so for it the link also fails in the held tail.
  task drive_to_host(int port, int gap, bit must_start);
    qps_rx_item item;
    int nullified_before = env.dll[0].tx.nullified_count;
    int writes_before = host_writes;
    int waited = 0;
    int beats_in;
    int nullified;
    bit started = 1'b0;
    bit holding = 1'b0;
    longint trigger;
    longint seen;
    bit [31:0] value;
    item = new(new_mem_write(qps_address_map::host_address(7) + 64'(512 * port), 512,
                             device(port)));
    item.gap_percent = gap;

    // Hold the last beat below the RX gap limit, because a drive sending at its own rate finishes
    // before port 0 starts the write
    item.stall_before_last = 48;
    env.send_item(port, item);

    // Wait for the sop on port 0 while the drive is still sending the write
    while (!started && !holding && !item.sent && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
      started = item.start_cycle > 0 && env.dll[0].tx.in_frame &&
          env.dll[0].tx.frame_sop_cycle >= item.start_cycle && env.dll[port].rx.current == item;
      holding = !must_start && env.dll[port].rx.current == item &&
          env.dll[port].rx.beat_index == env.dll[port].rx.beats.size() - 1 &&
          env.dll[port].rx.stall_left <= 24;
    end
    beats_in = env.dll[port].rx.beat_index;
    if (must_start)
      check(started, $sformatf(
            "port %0d: port 0 had not started the write when its tail was sent", port));
    else check(started || holding, $sformatf("port %0d: the tail was sent", port));
    if (started)
      note($sformatf("port %0d to port 0: link-down after %0d beats, port 0 started at cycle %0d",
                     port, beats_in, env.dll[0].tx.frame_sop_cycle));
    else
      note($sformatf("port %0d to port 0: link-down after %0d beats, port 0 not started", port,
                     beats_in));
    env.dll[port].enable_link = 1'b0;
    wait_contained(port, trigger);
    seen = trigger + 1;

    // Check the ending on port 0 and the containment state before the release
    settle();
    nullified = env.dll[0].tx.nullified_count - nullified_before;
    if (started)
      note($sformatf("port %0d to port 0: %0d nullified beats at port 0, last %0d cycles after the trigger",
                     port, nullified, last_nullify[0] - seen));
    else note($sformatf("port %0d to port 0: %0d nullified beats at port 0", port, nullified));
    check(host_writes == writes_before, $sformatf(
          "port %0d: a write cut off by its link-down reached the host", port));
    check(nullified == int'(started), $sformatf(
          "port %0d: %0d nullified endings at port 0, expected %0d", port, nullified, started));
    if (started)
      check(last_nullify[0] >= seen && last_nullify[0] - seen <= 16, $sformatf(
            "port %0d: the nullified eop at port 0 came %0d cycles after the trigger", port,
            last_nullify[0] - seen));
    read_bridge(port, REG_CTN_STS, value);
    check(value[0] && value[5:1] == 5'b00001, $sformatf(
          "port %0d: containment status %03h, expected CONTAINED by surprise link-down", port,
          value[9:0]));
    read_bridge(port, REG_ERR_STS, value);
    check(value[KIND_SURPRISE_DOWN], $sformatf("port %0d: SURPRISE_DOWN is clear", port));
    release_port(port);
  endtask

  virtual task body();
    qps_rx_item item;
    longint trigger;
    int waited = 0;
    int beats = (16 + 512 + DOWN_BYTES - 1) / DOWN_BYTES;
    configure();
    start_watch();

    // Host to drive: the link fails once the write has started on the drive port
    note("port 0 to port 1: link-down after the write started at the egress");
    env.dll[1].tx.backpressure_percent = 30;
    item = send(0, new_mem_write(address_in(1, 1'b1, 0), 512, root()));
    while ((item.start_cycle == 0 || last_accept[1] <= item.start_cycle) && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    env.dll[1].enable_link = 1'b0;
    wait_contained(1, trigger);
    settle();
    report_figures("surprise link-down mid-write", 1, trigger, 0, 0, 1);
    env.dll[1].tx.backpressure_percent = 0;
    release_port(1);
    exercise(1, 8'h40);

    // Drive to host, at full rate and from a drive trained at Gen1
    note($sformatf("port 1 to port 0: link-down mid-write, %0d beats", beats));
    drive_to_host(1, 30, 1'b1);
    exercise(1, 8'h48);
    note($sformatf("port %0d at Gen1 to port 0: link-down mid-write, %0d beats", slow, beats));
    drive_to_host(slow, 80, 1'b0);
    exercise(slow, 8'h50);
    check_buffer(1'b1, "after the cut-through link-downs");
  endtask
endclass

// Repeated nullified writes toward stalled egresses, then a full credit window
class qps_test_nullify_stalled_window extends qps_contain_test;
  int window_seen;

  function new();
    super.new("nullify_stalled_window");
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (tlp.is_mem_write() && tlp.address[19:16] == 4'h9) window_seen++;
  endfunction

  virtual task body();
    int window = 0;
    configure();
    start_watch();
    for (int round = 0; round < 3; round++) begin
      note($sformatf("round %0d: nullified writes toward stalled egresses", round));
      for (int p = 0; p < NUM_PORTS; p++) env.dll[p].tx.stall = 1'b1;
      for (int i = 0; i < 4; i++)
        for (int p = 1; p < NUM_PORTS; p++) begin
          qps_rx_item item = new(new_mem_write(address_in(p, 1'b1, 512 * i), 512, root()));
          item.nullify = 1'b1;
          item.stall_before_last = 8;
          env.send_item(0, item);
          item = new(new_mem_write(qps_address_map::host_address(p), 256, device(p)));
          item.nullify = 1'b1;
          item.stall_before_last = 8;
          env.send_item(p, item);
        end
      env.wait_cycles(400);
      for (int p = 0; p < NUM_PORTS; p++) env.dll[p].tx.stall = 1'b0;
      settle();
    end

    // Full header and data windows of posted credits into every port
    note("full posted credit windows from every port");
    for (int i = 0; i < initial_header_credits(0, CLASS_P); i++) begin
      void'(send(0, new_mem_write(address_in(1 + i % NUM_DOWN, 1'b0, 'h9_0000 + 64 * i), 4,
                                  root())));
      window++;
    end
    for (int i = 0; i < initial_data_credits(0, CLASS_P) / 32; i++) begin
      void'(send(0, new_mem_write(address_in(1 + i % NUM_DOWN, 1'b0, 'h9_8000 + 512 * i), 512,
                                  root())));
      window++;
    end
    for (int p = 1; p < NUM_PORTS; p++) begin
      for (int i = 0; i < initial_header_credits(p, CLASS_P); i++) begin
        void'(send(p, new_mem_write(64'h1_0009_0000 + 64'(4096 * p + 64 * i), 4, device(p))));
        window++;
      end
      for (int i = 0; i < initial_data_credits(p, CLASS_P) / 32; i++) begin
        void'(send(p, new_mem_write(64'h1_0009_8000 + 64'(4096 * p + 512 * i), 512, device(p))));
        window++;
      end
    end
    settle();
    check(window_seen == window, $sformatf("%0d of %0d writes of the credit windows delivered",
                                           window_seen, window));
    check_buffer(1'b1, "after the nullified writes and the credit windows");
  endtask
endclass

// Posted writes pass reads stalled on zero NP credits, in both directions
class qps_test_posted_pass_np_stall extends qps_contain_test;
  int port;
  int writes_down;
  int writes_up;
  int reads_up;

  function new();
    super.new("posted_pass_np_stall");
    port = 1;
  endfunction

  virtual function void prepare();
    env.dll[port].tx.init_h[CLASS_NP] = 1;
    env.dll[port].tx.init_d[CLASS_NP] = 1;
    env.dll[0].tx.init_h[CLASS_NP] = 1;
    env.dll[0].tx.init_d[CLASS_NP] = 1;
  endfunction

  virtual function void on_delivered(int at, qps_tlp tlp);
    super.on_delivered(at, tlp);
    if (at == port && tlp.is_mem_write() && tlp.requester_id == root()) writes_down++;
    if (at == 0 && tlp.is_mem_write() && tlp.requester_id == device(port)) writes_up++;
    if (at == 0 && tlp.is_mem_read() && tlp.requester_id == device(port)) reads_up++;
  endfunction

  virtual task body();
    qps_rx_item last;
    int waited = 0;
    configure();
    start_watch();

    // Toward the drive: one read takes its only NP credit, later reads wait, writes pass them
    note($sformatf("reads toward port %0d stall on NP credits, then 8 writes", port));
    env.dll[port].tx.hold_class[CLASS_NP] = 1'b1;
    send_reads(port, 6, 8'h40, 64, last);
    env.wait_sent(last);
    env.wait_cycles(40);
    send_writes(port, 8, 256, 'h3_0000);
    while (writes_down < 8 && waited < 3000) begin
      env.wait_cycles(1);
      waited++;
    end
    note($sformatf("%0d writes and %0d reads delivered", writes_down, reads_forwarded[port]));
    check(writes_down == 8, $sformatf("%0d of 8 writes passed the stalled reads", writes_down));
    check(reads_forwarded[port] == 1, $sformatf(
          "%0d reads delivered with one NP credit", reads_forwarded[port]));
    env.dll[port].tx.hold_class[CLASS_NP] = 1'b0;
    settle();
    check(reads_forwarded[port] == 6, $sformatf("%0d of 6 reads delivered after the credits returned",
                                                reads_forwarded[port]));

    // Toward the host: the drive's reads stall on the host's NP credits, its writes pass
    note($sformatf("reads from port %0d stall on host NP credits, then 8 writes", port));
    env.dll[0].tx.hold_class[CLASS_NP] = 1'b1;
    for (int i = 0; i < 6; i++)
      last = send(port, new_mem_read(qps_address_map::host_address(i), 64, device(port), 8'(i)));
    env.wait_sent(last);
    env.wait_cycles(40);
    for (int i = 0; i < 8; i++)
      void'(send(port, new_mem_write(qps_address_map::host_address(16 + i), 256, device(port))));
    waited = 0;
    while (writes_up < 8 && waited < 3000) begin
      env.wait_cycles(1);
      waited++;
    end
    note($sformatf("%0d writes and %0d reads delivered", writes_up, reads_up));
    check(writes_up == 8, $sformatf("%0d of 8 writes passed the stalled reads", writes_up));
    check(reads_up <= 1, $sformatf("%0d reads delivered with one NP credit", reads_up));
    env.dll[0].tx.hold_class[CLASS_NP] = 1'b0;
    settle();
    check(reads_up == 6, $sformatf("%0d of 6 reads delivered after the credits returned", reads_up));
  endtask
endclass

// A configuration write completion passes the switch's own error messages held by posted credits
class qps_test_config_write_passes_posted extends qps_contain_test;
  int messages_up;
  int messages_at_completion;
  int host_writes;
  bit [7:0] write_tag;
  longint completion_cycle;

  function new();
    super.new("config_write_passes_posted");
    completion_cycle = -1;
  endfunction

  // The host advertises one posted header credit
  virtual function void prepare();
    env.dll[0].tx.init_h[CLASS_P] = 1;
    env.dll[0].tx.init_d[CLASS_P] = 64;
  endfunction

  virtual function void on_delivered(int at, qps_tlp tlp);
    super.on_delivered(at, tlp);
    if (at != 0) return;
    if (tlp.is_msg() && tlp.msg_code inside {MSG_ERR_COR, MSG_ERR_NONFATAL, MSG_ERR_FATAL})
      messages_up++;
    if (tlp.is_mem_write() && tlp.requester_id == device(1)) host_writes++;
    if (tlp.is_cpl() && tlp.requester_id == local_requester && tlp.tag == write_tag &&
        completion_cycle < 0) begin
      completion_cycle = qps_report::cycle;
      messages_at_completion = messages_up;
    end
  endfunction

  virtual task body();
    qps_tlp write;
    int waited = 0;
    configure();

    // Enable every error message of the downstream bridges
    for (int p = 1; p < NUM_PORTS; p++) begin
      bit [31:0] control;
      read_bridge(p, pcie_cap[p] + 8, control);
      control[3:0] = 4'hf;
      write_bridge(p, pcie_cap[p] + 8, control, 4'b0011);
    end

    // A drive's write takes the host's only posted header credit, which the host keeps
    note("a write from port 1 takes the host's only posted header credit");
    env.dll[0].tx.hold_class[CLASS_P] = 1'b1;
    void'(send(1, new_mem_write(qps_address_map::host_address(1), 64, device(1))));
    while (host_writes == 0 && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(host_writes == 1, "the write from port 1 did not reach the host");

    // Writes of each drive into its own window are unsupported, so every bridge builds ERR_NONFATAL
    note($sformatf("%0d unsupported writes, one per drive, give error messages that wait for credits",
                   NUM_DOWN));
    for (int p = 1; p < NUM_PORTS; p++)
      void'(send(p, new_mem_write(address_in(p, 1'b0, 'h100), 64, device(p))));
    env.wait_cycles(300);
    check(messages_up == 0, $sformatf("%0d error messages left without posted credits",
                                      messages_up));

    // The write's completion leaves while the messages still wait
    note("configuration write to bridge 1 while the messages wait");
    write_tag = local_tag;
    write = local_cfg(1'b1, 1'b1, downstream_bridge(1), 12'h03c, 4'b0001, 32'h0000_005a);
    void'(send(0, write));
    waited = 0;
    while (completion_cycle < 0 && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    note($sformatf("completion %s, %0d error messages delivered before it",
                   (completion_cycle >= 0) ? $sformatf("left in cycle %0d", completion_cycle) :
                   "did not leave", messages_at_completion));
    check(completion_cycle >= 0, "the configuration write completion did not pass the waiting messages");
    check(completion_cycle < 0 || messages_at_completion == 0, $sformatf(
          "%0d error messages left before the completion", messages_at_completion));
    check(env.sb.pass_count[PASS_CONFIG_WRITE_CPL] > 0,
          "cover point of a configuration write completion passing posted TLPs not hit");

    // Return the posted credits, and the messages follow
    env.dll[0].tx.hold_class[CLASS_P] = 1'b0;
    settle();
    check(messages_up == NUM_DOWN, $sformatf("%0d of %0d error messages delivered", messages_up,
                                             NUM_DOWN));
    read_expect(1, 12'h03c, 32'h0000_00ff, 32'h0000_005a, "Interrupt Line");
  endtask

  virtual task end_checks();
    env.sb.report_passes(name);
  endtask
endclass

// A peer completion returns toward a requester port contained meanwhile
class qps_test_peer_completion_contained extends qps_contain_test;
  int cpl_at_requester;

  function new();
    super.new("peer_completion_contained");
  endfunction

  virtual function void on_delivered(int at, qps_tlp tlp);
    super.on_delivered(at, tlp);
    if (at == 1 && tlp.is_cpl() && tlp.requester_id == device(1)) cpl_at_requester++;
  endfunction

  virtual task body();
    qps_rx_item read;
    longint trigger;
    int closed_before;
    bit [31:0] value;
    int waited = 0;
    configure();
    start_watch();

    // Port 2 answers 400 cycles after it receives the read
    env.endpoint[2].min_delay = 400;
    env.endpoint[2].max_delay = 400;
    read_bridge(1, REG_REASON_COUNT0 + 4 * REASON_PORT_CLOSED, value);
    closed_before = int'(value);
    note("port 1 reads from port 2, then is contained before the completion returns");
    read = send(1, new_mem_read(address_in(2, 1'b0, 'h100), 64, device(1), 8'h61));
    while (env.endpoint[2].requests_seen == 0 && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(env.endpoint[2].requests_seen == 1, "the peer read did not reach port 2");
    void'(send_malformed(1));
    wait_contained(1, trigger);
    env.wait_cycles(600);
    check(cpl_at_requester == 0, "a completion reached the contained port");
    read_bridge(1, REG_REASON_COUNT0 + 4 * REASON_PORT_CLOSED, value);
    check(int'(value) == closed_before + 1, $sformatf(
          "port 1 logged %0d PORT_CLOSED records for the peer completion, expected 1",
          int'(value) - closed_before));
    env.endpoint[2].min_delay = 4;
    env.endpoint[2].max_delay = 40;
    release_port(1);
    void'(send(1, new_mem_read(address_in(2, 1'b0, 'h200), 64, device(1), 8'h62)));
    exercise(1, 8'h40);
    check(cpl_at_requester == 2, $sformatf("%0d completions reached port 1 after the reopen, expected 2",
                                           cpl_at_requester));
  endtask
endclass

// Path model: a taken-back token is the newest of its FIFO
class qps_test_takeback_newest_token extends qps_contain_test;
  int port;
  int writes_seen;

  function new();
    super.new("takeback_newest_token");
    port = 1;
  endfunction

  virtual function void prepare();
    env.dll[port].tx.init_h[CLASS_P] = 1;
    env.dll[port].tx.init_d[CLASS_P] = 4;
  endfunction

  virtual function void on_delivered(int at, qps_tlp tlp);
    super.on_delivered(at, tlp);
    if (at == port && tlp.is_mem_write()) writes_seen++;
  endfunction

  virtual task body();
    int total;
    int waited = 0;
    configure();
    start_watch();
    env.dll[port].tx.hold_class[CLASS_P] = 1'b1;

    // One write takes the egress's only posted credit, the next waits at the head
    note($sformatf("port %0d has one posted credit and returns none", port));
    void'(send(0, new_mem_write(address_in(port, 1'b0, 0), 16, root())));
    void'(send(0, new_mem_write(address_in(port, 1'b0, 64), 16, root())));
    env.wait_cycles(60);

    // Writes with nullified tails behind the waiting head, then writes up to the credit limit
    for (int i = 0; i < 6; i++) begin
      qps_rx_item item = new(new_mem_write(address_in(port, 1'b0, 4096 + 512 * i), 512, root()));
      item.nullify = 1'b1;
      item.stall_before_last = 6;
      env.send_item(0, item);
    end
    total = 2;
    for (int i = 0; i < initial_header_credits(0, CLASS_P); i++) begin
      void'(send(0, new_mem_write(address_in(port, 1'b0, 'h1_0000 + 64 * i), 16, root())));
      total++;
    end
    env.wait_cycles(1000);
    note($sformatf("%0d of %0d writes delivered while the credit is held", writes_seen, total));
    check(writes_seen == 1, $sformatf("%0d writes delivered on one posted credit", writes_seen));

    // Return the credits: every good write leaves once, in order
    env.dll[port].tx.hold_class[CLASS_P] = 1'b0;
    while (writes_seen < total && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    settle();
    check(writes_seen == total, $sformatf("%0d of %0d writes delivered", writes_seen, total));
    check_buffer(1'b1, "after the take-backs");
  endtask
endclass

// Path model: close and reopen are levels, so a trigger right after a reopen still closes the port
class qps_test_close_reopen_pulse extends qps_contain_test;
  int port;

  function new();
    super.new("close_reopen_pulse");
    port = 1;
  endfunction

  virtual function void prepare();
    env.dll[port].tx.init_h[CLASS_NP] = 1;
    env.dll[port].tx.init_d[CLASS_NP] = 1;
    env.endpoint[port].auto_complete = 1'b0;
  endfunction

  virtual task body();
    qps_rx_item last;
    longint trigger;
    int owed;
    int answered;
    longint last_answer;
    configure();
    start_watch();

    // Link Disable set and cleared back to back with reads waiting toward the port
    note($sformatf("Link Disable pulse on port %0d with reads waiting", port));
    env.dll[port].tx.hold_class[CLASS_NP] = 1'b1;
    send_reads(port, 8, 8'h40, 64, last);
    env.wait_sent(last);
    env.wait_cycles(20);
    write_bridge(port, REG_LINK_CONTROL, 32'h0000_0010, 4'h1);
    write_bridge(port, REG_LINK_CONTROL, 32'h0, 4'h1);
    env.dll[port].tx.hold_class[CLASS_NP] = 1'b0;

    // A malformed TLP in the first cycle of the new link closes the port again
    void'(send_malformed(port));
    send_reads(port, 4, 8'h48, 64, last);
    wait_contained(port, trigger, 20000);
    wait_answers(8'h40, 12);
    env.wait_cycles(300);
    owed_answers(8'h40, 12, owed, answered, last_answer);
    note($sformatf("%0d of 12 reads reached the drive, %0d answered by the switch", 12 - owed,
                   answered));
    check(answered == owed, $sformatf("%0d of %0d reads not delivered were answered", answered,
                                      owed));
    for (int t = 8'h40; t < 8'h4c; t++)
    if (answer_count.exists(t))
      check(answer_count[t] == 1, $sformatf("read tag %02h got %0d completions", t,
                                            answer_count[t]));
    settle();
    release_port(port);
    env.endpoint[port].auto_complete = 1'b1;
    exercise(port, 8'h60);
  endtask
endclass

// Path model: a port reopens only after its link has been seen down, so old credits never count
class qps_test_reopen_old_credits extends qps_contain_test;
  int port;

  function new();
    super.new("reopen_old_credits");
    port = 1;
  endfunction

  // The drive returns credits for a while after the switch closes its link
  virtual function void prepare();
    env.dll[port].down_delay = 120;
    env.dll[port].tx.init_h[CLASS_P] = 8;
    env.dll[port].tx.init_d[CLASS_P] = 64;
  endfunction

  virtual task body();
    longint trigger;
    longint release_done;
    int limit_before;
    configure();
    start_watch();

    // Writes the drive will return credits for around the trigger
    note($sformatf("8 writes to port %0d, then a malformed TLP from it", port));
    send_writes(port, 8, 128, 'h4_0000);
    env.wait_cycles(150);
    limit_before = env.dll[port].tx.limit_h[CLASS_P];
    void'(send_malformed(port));
    wait_contained(port, trigger);

    // Release at once, while the drive still has its link up and returns credits
    write_bridge(port, REG_CTN_STS, 32'h1);
    release_done = qps_report::cycle;
    send_writes(port, 16, 128, 'h5_0000);
    note($sformatf("released in cycle %0d, drive link %s, %0d header credits returned since the trigger",
                   release_done, env.dll[port].link_up ? "up" : "down",
                   (env.dll[port].tx.limit_h[CLASS_P] - limit_before) & 8'hff));
    wait_link(port, 1'b0);
    wait_link(port, 1'b1);
    note($sformatf("link fell in cycle %0d, link_disable fell in cycle %0d", link_fall[port],
                   disable_fall[port]));
    check(disable_fall[port] > link_fall[port], $sformatf(
          "port %0d reopened in cycle %0d before its link was seen down in cycle %0d", port,
          disable_fall[port], link_fall[port]));
    check(starts_while_down[port] == 0, $sformatf("%0d TLPs started while port %0d was down",
                                                  starts_while_down[port], port));
    settle();
    exercise(port, 8'h40);
  endtask
endclass

// Path model: after a reopen the egress starts nothing before link-up
class qps_test_reopen_before_link_up extends qps_contain_test;
  int port;

  function new();
    super.new("reopen_before_link_up");
    port = 1;
  endfunction

  virtual task body();
    longint trigger;
    qps_rx_item last;
    int forwarded_before;
    configure();
    start_watch();
    note($sformatf("contain port %0d, release it, and train the link 100 cycles late", port));
    void'(send_malformed(port));
    wait_contained(port, trigger);
    env.wait_cycles(100);
    env.dll[port].train_min = 100;
    env.dll[port].train_max = 100;
    starts_while_down[port] = 0;
    write_bridge(port, REG_CTN_STS, 32'h1);

    // Requests toward the port while its new link trains
    send_reads(port, 4, 8'h40, 64, last);
    send_writes(port, 4, 256, 'h6_0000);
    wait_link(port, 1'b1);
    check(starts_while_down[port] == 0, $sformatf(
          "%0d TLPs started toward port %0d before its link came up", starts_while_down[port], port));
    env.dll[port].train_min = 4;
    env.dll[port].train_max = 24;

    // Requests after link-up are forwarded once
    forwarded_before = reads_forwarded[port];
    send_reads(port, 8, 8'h50, 64, last);
    send_writes(port, 4, 256, 'h7_0000);
    settle();
    check(reads_forwarded[port] - forwarded_before == 8, $sformatf(
          "%0d of 8 reads after link-up reached the drive", reads_forwarded[port] - forwarded_before));
  endtask
endclass

// A write from the drive is open at a stall trigger. Its tail is first cut by the link-down of
// the containment, then, with the drive's link held up longer, arrives malformed mid-drain.
class qps_test_trigger_mid_drain extends qps_contain_test;
  int port;
  int host_writes;

  function new();
    super.new("trigger_mid_drain");
    port = 1;
  endfunction

  // The drive stops returning NP credits on request and leaves its reads unanswered
  virtual function void prepare();
    env.dll[port].tx.init_h[CLASS_NP] = 2;
    env.dll[port].tx.init_d[CLASS_NP] = 2;
    env.endpoint[port].auto_complete  = 1'b0;
  endfunction

  virtual function void on_delivered(int at, qps_tlp tlp);
    super.on_delivered(at, tlp);
    if (at == 0 && tlp.is_mem_write() && tlp.address == qps_address_map::host_address(3))
      host_writes++;
  endfunction

  task reason_count(int reason, output int count);
    bit [31:0] value;
    read_bridge(port, REG_REASON_COUNT0 + 4 * reason, value);
    count = int'(value);
  endtask

  task round(bit hold_link, int first_tag);
    int reads = initial_header_credits(0, CLASS_NP) + 2;
    int timeout = 600;
    int owed;
    int answered;
    int nullified_before;
    longint nullify_before;
    int contained_before;
    int malformed_before;
    int contained_after;
    int malformed_after;
    string label = hold_link ? "malformed tail mid-drain" : "tail cut by the link-down";
    longint start;
    longint earliest;
    longint latest;
    longint last_answer;
    qps_rx_item last;
    qps_rx_item write;
    qps_tlp bad;
    note($sformatf("%s: %0d reads toward port %0d, two of them within its NP credits", label,
                   reads, port));
    env.dll[port].down_delay = hold_link ? 120 : 0;
    reason_count(REASON_CONTAINED, contained_before);
    reason_count(REASON_MALFORMED, malformed_before);
    write_bridge(port, REG_STALL_TIMEOUT, timeout);

    // Two reads reach the drive and the rest wait in the switch, which runs the stall timer
    env.dll[port].tx.hold_class[CLASS_NP] = 1'b1;
    send_reads(port, reads, first_tag, 64, last);
    env.wait_sent(last);
    env.wait_cycles(40);
    start = (last_accept[port] > first_read.start_cycle + 1) ? last_accept[port] :
        first_read.start_cycle + 1;
    earliest = start + timeout;
    latest = earliest + 32;
    note($sformatf("stall trigger due between cycles %0d and %0d", earliest, latest));
    env.model.set_error(port, KIND_STALL);
    env.model.trigger(port, TRIGGER_STALL, latest);

    // Return the held NP credits once the stall has closed the port, so that the waiting reads
    // could cross it if the port did not close
    fork
      begin
        while (qps_report::cycle <= latest) env.wait_cycles(1);
        env.dll[port].tx.hold_class[CLASS_NP] = 1'b0;
      end
    join_none

    // The drive's write starts before the earliest trigger cycle and would end after the latest
    while (qps_report::cycle < earliest - 14) env.wait_cycles(1);
    nullified_before = env.dll[0].tx.nullified_count;
    nullify_before = last_nullify[0];
    bad = new_mem_write(qps_address_map::host_address(3), 512, device(port));
    bad.frame_extra = 1;
    write = new(bad);
    write.stall_before_last = 60;
    env.send_item(port, write);
    env.wait_sent(write);
    note($sformatf("malformed write from port %0d open from cycle %0d to %0d%s", port,
                   write.start_cycle, write.end_cycle, write.aborted ? ", cut by its link" : ""));
    check(write.start_cycle < earliest, $sformatf(
          "%s: the write started in cycle %0d, after the earliest trigger cycle", label,
          write.start_cycle));
    check(write.aborted != hold_link, $sformatf("%s: the write %s", label,
                                               write.aborted ? "was cut by the link-down" :
                                               "ended before the link-down"));
    if (hold_link)
      check(write.end_cycle > latest, $sformatf(
            "%s: the write ended in cycle %0d, before the latest trigger cycle", label,
            write.end_cycle));

    // The drain answers every waiting read once and in time
    wait_answers(first_tag, reads);
    env.wait_cycles(300);
    owed_answers(first_tag, reads, owed, answered, last_answer);
    $display("MEASURED containment egress stall with a %s, port %0d: %0d queued requests answered, last between %0d and %0d cycles after the trigger (target at most 256)",
             label, port, answered, last_answer - latest, last_answer - earliest);
    check(answered == owed, $sformatf("%s: %0d of %0d waiting reads answered", label, answered,
                                      owed));
    check(last_answer - latest <= 256, $sformatf(
          "%s: the last answer left %0d cycles after the latest trigger cycle", label,
          last_answer - latest));
    check(last_accept[port] <= latest + 16, $sformatf(
          "%s: a beat crossed the port in cycle %0d, after the latest trigger cycle %0d plus 16",
          label, last_accept[port], latest));
    for (int t = first_tag; t < first_tag + reads; t++)
    if (answer_count.exists(t))
      check(answer_count[t] == 1, $sformatf("%s: read tag %02h got %0d completions", label, t,
                                            answer_count[t]));
    check(host_writes == 0, $sformatf("%s: the write reached the host", label));
    check(env.dll[0].tx.nullified_count - nullified_before <= 1, $sformatf(
          "%s: more than one nullified ending at port 0", label));

    // An egress forwarding the write cut-through ends it within 16 cycles of the trigger, also
    // when its tail comes later
    if (last_nullify[0] != nullify_before)
      check(last_nullify[0] <= latest + 16, $sformatf(
            "%s: port 0 ended the write with a nullified beat in cycle %0d, after the latest trigger cycle %0d plus 16",
            label, last_nullify[0], latest));

    // Only the stall latched containment. A cut write is nullified and has no record, and a
    // malformed tail gets a MALFORMED record even though the port was contained when it came.
    // The link-down follows link_disable, so it is no surprise.
    read_expect(port, REG_CTN_STS, 32'h0000_003f, 32'h0000_0021, {"QPS_CTN_STS, ", label});
    read_expect(port, REG_ERR_STS, 32'h0000_00c1, hold_link ? 32'h0000_0081 : 32'h0000_0080,
                {"QPS_ERR_STS, ", label});
    reason_count(REASON_CONTAINED, contained_after);
    reason_count(REASON_MALFORMED, malformed_after);
    note($sformatf("%s: %0d CONTAINED and %0d MALFORMED records at port %0d", label,
                   contained_after - contained_before, malformed_after - malformed_before, port));
    check(contained_after == contained_before, $sformatf(
          "%s: %0d CONTAINED records, expected none", label, contained_after - contained_before));
    check(malformed_after - malformed_before == (hold_link ? 1 : 0), $sformatf(
          "%s: %0d MALFORMED records, expected %0d", label, malformed_after - malformed_before,
          hold_link ? 1 : 0));

    // Release, then ordinary traffic on the new link
    env.dll[port].tx.hold_class[CLASS_NP] = 1'b0;
    env.endpoint[port].auto_complete = 1'b1;
    settle();
    release_port(port);
    write_bridge(port, REG_STALL_TIMEOUT, 32'h0001_0000);
    exercise(port, first_tag + 32);
    env.endpoint[port].auto_complete = 1'b0;
  endtask

  virtual task body();
    configure();
    start_watch();
    round(1'b0, 8'h40);
    round(1'b1, 8'h80);
    env.dll[port].down_delay = 0;
    check_buffer(1'b1, "after the triggers mid-drain");
  endtask
endclass

// A malformed eop, then a surprise link-down, swept cycle by cycle across the stall trigger window
class qps_test_two_triggers_one_cycle extends qps_contain_test;
  localparam int READS = 4;
  localparam int TIMEOUT = 200;
  localparam int MARGIN = 4;
  // A receive trigger takes effect this many cycles after its eop
  localparam int RECEIVE_TAKE = 6;
  // Writes toward the drive, and how far ahead of the trigger their credits come back
  localparam int WRITE_BYTES = 512;
  localparam int FLOW_LEAD = 16;
  int port;
  int host_writes;

  // Per round: the other trigger's cycle relative to the earliest stall cycle, and TRIGGER
  int offsets[$];
  bit [4:0] triggers[$];

  // Rounds of the current sweep with transmit beats accepted after the trigger cycle
  int flowing_rounds;

  function new();
    super.new("two_triggers_one_cycle");
    port = 1;
    cycle_limit = 4_000_000;
  endfunction

  // The drive stops returning NP and posted credits on request and leaves its reads unanswered.
  // Its posted credits cover two writes, and it returns credits after 20 cycles so that a held
  // return is due well before the trigger.
  virtual function void prepare();
    env.dll[port].tx.init_h[CLASS_NP] = 2;
    env.dll[port].tx.init_d[CLASS_NP] = 2;
    env.dll[port].tx.init_h[CLASS_P] = 2;
    env.dll[port].tx.init_d[CLASS_P] = 2 * WRITE_BYTES / 16;
    env.dll[port].tx.round_trip = 20;
    env.endpoint[port].auto_complete = 1'b0;
    env.dll[port].nullify_on_failure_percent = 0;
  endfunction

  virtual function void on_delivered(int at, qps_tlp tlp);
    super.on_delivered(at, tlp);
    if (at == 0 && tlp.is_mem_write() && tlp.requester_id == device(port)) host_writes++;
  endfunction

  task reason_count(int reason, output int count);
    bit [31:0] value;
    read_bridge(port, REG_REASON_COUNT0 + 4 * reason, value);
    count = int'(value);
  endtask

  function string trigger_name(int which);
    return (which == TRIGGER_MALFORMED) ? "malformed eop" : "surprise link-down";
  endfunction

  // One round: the stall timer runs out while the other trigger is placed so that the switch
  // sees it in cycle earliest + offset. Cycles are those of the switch's sampling edge.
  task round(int other, int offset, int first_tag);
    qps_rx_item reads[READS];
    qps_rx_item waiting_write;
    qps_rx_item write;
    qps_tlp bad;
    int forwarded_before = reads_forwarded[port];
    int nullified_before = env.dll[0].tx.nullified_count;
    longint nullify_before = last_nullify[0];
    int writes_before = host_writes;
    int waited = 0;
    longint start;
    longint earliest;
    longint latest;
    longint seen;
    longint taken;
    longint bound;
    longint last_answer;
    longint planned_seen;
    longint planned_taken;
    longint release_posted;
    longint release_np;
    int beats_after = 0;
    int owed;
    int answered;
    int malformed_before;
    int contained_before;
    int malformed_after;
    int contained_after;
    bit [31:0] status;
    bit [31:0] errors;
    bit [4:0] bits;
    bit [4:0] other_only = 5'(1 << other);
    bit [4:0] stall_only = 5'(1 << TRIGGER_STALL);
    string label = $sformatf("%s at offset %0d", trigger_name(other), offset);

    // Forget the answers and beats of the tags this round reuses
    accept_cycles[port].delete();
    for (int t = first_tag; t < first_tag + READS; t++) begin
      forwarded_cycle.delete(t);
      answer_cycle.delete(t);
      answer_status.delete(t);
      answer_count.delete(t);
    end
    reason_count(REASON_MALFORMED, malformed_before);
    reason_count(REASON_CONTAINED, contained_before);
    env.dll[port].down_delay = (other == TRIGGER_MALFORMED) ? 120 : 0;

    // Start the stall timer with two reads at the drive and two waiting in the switch. Two
    // writes take the drive's posted credits first, and two more wait behind the reads.
    env.dll[port].tx.hold_class[CLASS_NP] = 1'b1;
    env.dll[port].tx.hold_class[CLASS_P] = 1'b1;
    send_writes(port, 2, WRITE_BYTES, 0);
    for (int i = 0; i < READS; i++)
      reads[i] = send(0, new_mem_read(address_in(port, 1'b1, 64 * i), 64, root(),
                                      8'(first_tag + i)));
    for (int i = 0; i < 2; i++)
      waiting_write = send(0, new_mem_write(address_in(port, 1'b0, WRITE_BYTES * (2 + i)),
                                            WRITE_BYTES, root()));
    env.wait_sent(waiting_write);
    while (reads_forwarded[port] - forwarded_before < 2 && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(20);
    start = (last_accept[port] > reads[2].start_cycle + 1) ? last_accept[port] :
        reads[2].start_cycle + 1;
    earliest = start + TIMEOUT;
    latest = earliest + 32;

    // Tell the model of the stall ahead of time. Which trigger comes first is judged below.
    env.model.stall_unsure[port] = 1'b1;
    env.model.set_error(port, KIND_STALL);
    env.model.trigger(port, TRIGGER_STALL, latest);

    // Return the held credits so that the waiting TLPs can move at the trigger. Before the
    // stall window the writes start just ahead of the other trigger and are still moving when
    // the switch sees it. From the window on, a beat would restart the stall timer, so the
    // credits come back only in the cycle after the first trigger that can have closed the port.
    planned_seen = earliest + offset;
    planned_taken = planned_seen + ((other == TRIGGER_MALFORMED) ? RECEIVE_TAKE : 0);
    release_np = ((planned_taken < latest) ? planned_taken : latest) + 1;
    release_posted = (planned_taken < earliest) ? planned_seen - FLOW_LEAD : release_np;
    fork
      begin
        while (qps_report::cycle < release_posted) env.wait_cycles(1);
        env.dll[port].tx.hold_class[CLASS_P] = 1'b0;
        while (qps_report::cycle < release_np) env.wait_cycles(1);
        env.dll[port].tx.hold_class[CLASS_NP] = 1'b0;
      end
    join_none

    // Place the other trigger
    if (other == TRIGGER_MALFORMED) begin
      int beats;
      longint sop = earliest + ((offset < -4) ? offset : -4) - 8;
      bad = new_mem_write(qps_address_map::host_address(port), 64, device(port));
      bad.frame_extra = 1;
      beats = bad.to_beats(DOWN_BYTES).size();
      write = new(bad);
      write.stall_before_last = int'(earliest + offset - sop) - beats;
      while (qps_report::cycle < sop - 1) env.wait_cycles(1);
      env.send_item(port, write);
      env.wait_sent(write);
      seen = write.end_cycle + 1;
      check(write.start_cycle + 1 < earliest, $sformatf(
            "%s: the write started in cycle %0d, not before the earliest stall cycle %0d", label,
            write.start_cycle + 1, earliest));
      check(!write.aborted && !write.truncated, $sformatf(
            "%s: the write was cut before its eop", label));
    end else begin
      longint fall_before = link_fall[port];
      int down_wait = 0;
      while (qps_report::cycle < earliest + offset - 1 && link_fall[port] == fall_before)
        env.wait_cycles(1);
      env.dll[port].enable_link = 1'b0;
      while (link_fall[port] == fall_before && down_wait < 4000) begin
        env.wait_cycles(1);
        down_wait++;
      end
      seen = link_fall[port] + 1;
    end
    note($sformatf("%s: last beat accepted in cycle %0d, oldest waiting read seen in cycle %0d, stall trigger due between cycles %0d and %0d, %s seen in cycle %0d (%0d), posted credits back in cycle %0d",
                   label, last_accept[port], reads[2].start_cycle + 1, earliest, latest,
                   trigger_name(other), seen, seen - earliest, release_posted));

    taken = (other == TRIGGER_MALFORMED) ? seen + RECEIVE_TAKE : seen;

    // Let the drain answer the waiting reads
    while (qps_report::cycle < latest + 20) env.wait_cycles(1);
    wait_answers(first_tag, READS);
    env.wait_cycles(300);

    // TRIGGER holds the triggers of the first trigger cycle only
    read_bridge(port, REG_CTN_STS, status);
    read_bridge(port, REG_ERR_STS, errors);
    bits = status[5:1];
    offsets.push_back(int'(taken - earliest));
    triggers.push_back(bits);
    note($sformatf("%s: QPS_CTN_STS %03h, QPS_ERR_STS %02h, link_disable rose in cycle %0d (%0d)",
                   label, status[9:0], errors[7:0], disable_rise[port], disable_rise[port] - earliest));
    check(status[0], $sformatf("%s: CONTAINED is clear", label));
    check(bits == other_only || bits == stall_only || bits == (other_only | stall_only), $sformatf(
          "%s: TRIGGER is %05b", label, bits));
    if (taken < earliest)
      check(bits == other_only, $sformatf(
            "%s: TRIGGER is %05b although the stall timer could not have expired yet", label, bits));
    if (taken > latest)
      check(bits == stall_only, $sformatf(
            "%s: TRIGGER is %05b although the stall trigger was due by cycle %0d", label, bits,
            latest));

    // The stall timer stops when the port closes, so STALL is set only if the stall came first
    // or in the same cycle. The other trigger's own error kind is set in every case it happened.
    check(errors[KIND_STALL] == bits[TRIGGER_STALL], $sformatf(
          "%s: STALL error kind is %0d with TRIGGER %05b", label, errors[KIND_STALL], bits));
    if (other == TRIGGER_MALFORMED)
      check(errors[KIND_MALFORMED], $sformatf("%s: MALFORMED error kind is clear", label));
    else if (bits[TRIGGER_SURPRISE])
      check(errors[KIND_SURPRISE_DOWN], $sformatf("%s: SURPRISE_DOWN error kind is clear", label));

    // Bounds from the trigger cycle, which is the other trigger's if its bit is set
    bound = bits[other] ? seen : ((taken - 1 < latest) ? taken - 1 : latest);
    foreach (accept_cycles[port][i]) if (accept_cycles[port][i] >= seen) beats_after++;
    accept_cycles[port].delete();
    if (beats_after > 0) flowing_rounds++;
    note($sformatf("%s: %0d transmit beats accepted from the trigger cycle on, the last in cycle %0d (%0d after the trigger)",
                   label, beats_after, last_accept[port], last_accept[port] - bound));
    check(last_accept[port] <= bound + 16, $sformatf(
          "%s: port %0d accepted a transmit beat in cycle %0d, trigger by cycle %0d", label, port,
          last_accept[port], bound));
    owed_answers(first_tag, READS, owed, answered, last_answer);
    check(owed == READS - 2 && answered == owed, $sformatf(
          "%s: %0d of %0d waiting reads answered, expected %0d waiting", label, answered, owed,
          READS - 2));
    check(last_answer <= bound + 256, $sformatf(
          "%s: the last answer left in cycle %0d, trigger by cycle %0d", label, last_answer, bound));
    for (int t = first_tag; t < first_tag + READS; t++)
    if (answer_count.exists(t))
      check(answer_count[t] == 1, $sformatf("%s: read tag %02h got %0d completions", label, t,
                                            answer_count[t]));

    // The malformed write is dropped with one MALFORMED record whichever trigger came first,
    // because the malformed check comes before the containment check of an open TLP
    reason_count(REASON_MALFORMED, malformed_after);
    reason_count(REASON_CONTAINED, contained_after);
    check(malformed_after - malformed_before == ((other == TRIGGER_MALFORMED) ? 1 : 0), $sformatf(
          "%s: %0d MALFORMED records", label, malformed_after - malformed_before));
    check(contained_after == contained_before, $sformatf(
          "%s: %0d CONTAINED records, expected none", label, contained_after - contained_before));
    if (other == TRIGGER_MALFORMED) begin
      check(host_writes == writes_before, $sformatf("%s: the write reached the host", label));
      check(env.dll[0].tx.nullified_count - nullified_before <= 1, $sformatf(
            "%s: more than one nullified ending at port 0", label));
      if (last_nullify[0] != nullify_before)
        check(last_nullify[0] <= bound + 16, $sformatf(
              "%s: port 0 ended the write with a nullified beat in cycle %0d, trigger by cycle %0d",
              label, last_nullify[0], bound));
    end

    // Clear the error status, release the port and bring up a new link for the next round
    write_bridge(port, REG_ERR_STS, 32'h0000_00ff);
    write_bridge(port, pcie_cap[port] + 8, 32'h000f_0000, 4'b1100);
    env.dll[port].tx.hold_class[CLASS_P] = 1'b0;
    env.dll[port].tx.hold_class[CLASS_NP] = 1'b0;
    settle();
    release_port(port);
    settle();
    env.model.stall_unsure[port] = 1'b0;
    env.dll[port].down_delay = 0;
  endtask

  // Across the sweep TRIGGER goes from the other trigger alone through both to the stall alone
  function void judge(int other);
    int order[$];
    int phase = 0;
    int both = 0;
    int first_both = 0;
    int last_other = -1000;
    int first_stall = 1000;
    foreach (offsets[i]) begin
      int at = order.size();
      while (at > 0 && offsets[order[at-1]] > offsets[i]) at--;
      order.insert(at, i);
    end
    foreach (order[n]) begin
      int i = order[n];
      int kind = (triggers[i] == 5'(1 << other)) ? 0 :
          (triggers[i] == 5'((1 << other) | (1 << TRIGGER_STALL))) ? 1 :
          (triggers[i] == 5'(1 << TRIGGER_STALL)) ? 2 : 3;
      if (kind == 3) continue;
      check(kind >= phase, $sformatf(
            "%s sweep: TRIGGER %05b at offset %0d follows a later phase", trigger_name(other),
            triggers[i], offsets[i]));
      if (kind > phase) phase = kind;
      if (kind == 0 && offsets[i] > last_other) last_other = offsets[i];
      if (kind == 1 && both++ == 0) first_both = offsets[i];
      if (kind == 2 && offsets[i] < first_stall) first_stall = offsets[i];
    end
    if (both > 0)
      note($sformatf("%s sweep: both bits at %0d offsets from %0d, the other trigger alone up to %0d, the stall alone from %0d",
                     trigger_name(other), both, first_both, last_other, first_stall));
    check(both > 0, $sformatf(
          "%s sweep: no offset set both TRIGGER bits (other alone up to %0d, stall alone from %0d)",
          trigger_name(other), last_other, first_stall));
    note($sformatf("%s sweep: transmit beats accepted after the trigger cycle in %0d rounds",
                   trigger_name(other), flowing_rounds));
    check(flowing_rounds > 0, $sformatf(
          "%s sweep: no round had a transmit beat after the trigger, so the 16-cycle bound was not exercised",
          trigger_name(other)));
    flowing_rounds = 0;
    offsets.delete();
    triggers.delete();
  endfunction

  // The range and the sweeps can be narrowed or widened to reproduce one round
  virtual task body();
    int sweep[$] = '{TRIGGER_MALFORMED, TRIGGER_SURPRISE};
    int first = -MARGIN;
    int last = 32 + MARGIN;
    string only;
    bit stopped = 1'b0;
    void'($value$plusargs("sweep_from=%d", first));
    void'($value$plusargs("sweep_to=%d", last));
    if ($value$plusargs("sweep=%s", only))
      sweep = (only == "surprise") ? '{TRIGGER_SURPRISE} : '{TRIGGER_MALFORMED};
    configure();
    log_accepts = 1'b1;
    start_watch();
    write_bridge(port, REG_STALL_TIMEOUT, TIMEOUT);
    foreach (sweep[s]) begin
      note($sformatf("%s swept from offset %0d to %0d of the stall window", trigger_name(sweep[s]),
                     first, last));
      for (int offset = first; offset <= last && !stopped; offset++) begin
        // Place a malformed eop so that it takes effect at the offset
        int shift = (sweep[s] == TRIGGER_MALFORMED) ? RECEIVE_TAKE : 0;
        round(sweep[s], offset - shift, 8'h40 + 4 * ((offset - first) % 48));

        // A register read that disagreed with the model stays expected, so every later settle
        // would wait for its full limit
        if (env.sb.outstanding() > 0) begin
          note($sformatf("stopping after offset %0d, which left %0d expected TLPs undelivered",
                         offset, env.sb.outstanding()));
          stopped = 1'b1;
        end
      end
      if (!stopped) judge(sweep[s]);
    end
    write_bridge(port, REG_STALL_TIMEOUT, 32'h0001_0000);
    env.endpoint[port].auto_complete = 1'b1;
    exercise(port, 8'hf0);
    check_buffer(1'b1, "after the two sweeps");
  endtask
endclass

class qps_contain_registry;
  static function qps_test create(string name);
    // Peer completions exist only where peer-to-peer traffic is routed
    if (!PEER_TO_PEER && name == "peer_completion_contained") return null;
    case (name)
      "containment_figures": begin
        qps_test_containment_figures selected = new();
        return selected;
      end
      "containment_two_ports": begin
        qps_test_containment_two_ports selected = new();
        return selected;
      end
      "release_holding": begin
        qps_test_release_holding selected = new();
        return selected;
      end
      "hot_reset_mid_traffic": begin
        qps_test_hot_reset_mid_traffic selected = new();
        return selected;
      end
      "link_controls_no_surprise": begin
        qps_test_link_controls_no_surprise selected = new();
        return selected;
      end
      "closed_port_bad_tails": begin
        qps_test_closed_port_bad_tails selected = new();
        return selected;
      end
      "closed_port_record": begin
        qps_test_closed_port_record selected = new();
        return selected;
      end
      "link_down_reads": begin
        qps_test_link_down_reads selected = new();
        return selected;
      end
      "link_down_cut_through": begin
        qps_test_link_down_cut_through selected = new();
        return selected;
      end
      "nullify_stalled_window": begin
        qps_test_nullify_stalled_window selected = new();
        return selected;
      end
      "posted_pass_np_stall": begin
        qps_test_posted_pass_np_stall selected = new();
        return selected;
      end
      "peer_completion_contained": begin
        qps_test_peer_completion_contained selected = new();
        return selected;
      end
      "takeback_newest_token": begin
        qps_test_takeback_newest_token selected = new();
        return selected;
      end
      "close_reopen_pulse": begin
        qps_test_close_reopen_pulse selected = new();
        return selected;
      end
      "reopen_old_credits": begin
        qps_test_reopen_old_credits selected = new();
        return selected;
      end
      "trigger_mid_drain": begin
        qps_test_trigger_mid_drain selected = new();
        return selected;
      end
      "reopen_before_link_up": begin
        qps_test_reopen_before_link_up selected = new();
        return selected;
      end
      "config_write_passes_posted": begin
        qps_test_config_write_passes_posted selected = new();
        return selected;
      end
      "two_triggers_one_cycle": begin
        qps_test_two_triggers_one_cycle selected = new();
        return selected;
      end
      default: return null;
    endcase
  endfunction
endclass
