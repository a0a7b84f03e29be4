// Stale TLPs and reopen tests

// Outcome of one stream TLP as the scoreboard met it
typedef enum int {
  STREAM_FORWARDED,
  STREAM_ANSWERED_UR,
  STREAM_ANSWERED_CA,
  STREAM_DROPPED,
  STREAM_LOST
} stream_fate_e;

// Stream of single-beat requests toward one drive, and the checks on its outcomes
virtual class qps_reopen_test extends qps_contain_test;
  // Sop to the end of the queue window, with the model's margin
  localparam int QUEUE_WINDOW_END = qps_model::QUEUE_LATEST + qps_model::QUEUE_MARGIN;

  int port;
  int peer;
  bit streaming;
  bit stream_reads_only;
  int serial;
  int stream_limit;
  qps_rx_item stream_items[$];
  int stream_sources[$];

  // Cycles of the events the outcomes are judged by
  longint release_sent;
  longint release_done;
  longint opened;
  longint closed_from;
  int reopens_before;

  function new(string name);
    super.new(name);
    port = 1;
    peer = PEER_TO_PEER ? 2 : -1;
    release_sent = -1;
    release_done = -1;
    opened = -1;
    closed_from = -1;
    stream_limit = -1;
  endfunction

  // Keep two TLPs waiting at each source, so the stream runs as fast as credits allow. Each TLP
  // is one beat on every port: a 4-dword header with 16 bytes of data, or a read.
  function void top_up(int source, bit [15:0] requester);
    while (env.dll[source].rx.pending.size() < 2 && (stream_limit < 0 || serial < stream_limit)) begin
      qps_tlp tlp;
      bit [63:0] address = address_in(port, 1'b1, 'h10_0000 + 64 * (serial % 4096));
      if (!stream_reads_only && serial % 2 == 0) tlp = new_mem_write(address, 16, requester);
      else tlp = new_mem_read(address, 64, requester, 8'(8'h80 + (serial / 2) % 128));
      serial++;
      stream_items.push_back(send(source, tlp));
      stream_sources.push_back(source);
    end
  endfunction

  task stream_loop();
    while (streaming) begin
      if (env.dll[0].link_up) top_up(0, root());
      if (peer > 0 && env.dll[peer].link_up) top_up(peer, device(peer));
      env.wait_cycles(1);
    end
  endtask

  function void start_stream();
    if (streaming) return;
    streaming = 1'b1;
    fork
      stream_loop();
    join_none
    note($sformatf("stream toward port %0d from port 0%s", port,
                   (peer > 0) ? $sformatf(" and port %0d", peer) : ""));
  endfunction

  task stop_stream();
    streaming = 1'b0;
    env.wait_cycles(1);
    foreach (stream_items[i]) if (!stream_items[i].sent) env.wait_sent(stream_items[i], 20000);
  endtask

  // Stop the stream where credits hold it, and forget what was not sent
  task abandon_stream();
    qps_rx_item kept[$];
    int sources[$];
    streaming = 1'b0;
    env.wait_cycles(1);
    env.dll[0].rx.pending.delete();
    if (peer > 0) env.dll[peer].rx.pending.delete();
    foreach (stream_items[i])
    if (stream_items[i].sent) begin
      kept.push_back(stream_items[i]);
      sources.push_back(stream_sources[i]);
    end
    note($sformatf("stream stopped, %0d of %0d TLPs sent", kept.size(), stream_items.size()));
    stream_items = kept;
    stream_sources = sources;
  endtask

  // Contain the drive with a malformed TLP of its own. The port closes 6 cycles after the switch
  // sees the eop, so every stream TLP whose sop is 8 or more cycles after the eop meets it closed.
  task contain(output longint trigger);
    void'(send_malformed(port));
    wait_contained(port, trigger);
    closed_from = trigger + 8;
    note($sformatf("port %0d contained at cycle %0d", port, trigger));
  endtask

  // Wait for the outcomes, and name the ones still missing
  task settle_stream();
    settle(8000);
    foreach (env.sb.pending[i])
    if (!env.sb.pending[i].can_vanish()) note($sformatf("still expected: %s", env.sb.pending[i].sprint()));
  endtask

  // Release, then wait for the new link. A port that the stream holds closed shows here.
  task release_and_reopen(int limit = 3000);
    int waited = 0;
    reopens_before = env.model.reopen_count[port];
    release_sent = qps_report::cycle;
    env.dll[port].enable_link = 1'b1;
    write_bridge(port, REG_CTN_STS, 32'h1);
    release_done = qps_report::cycle;

    // The drive may still hold its old link up
    while (link_fall[port] < closed_from - 8 && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    while (!env.dll[port].link_up && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    check(env.dll[port].link_up, $sformatf(
          "port %0d still down %0d cycles after its release, with %0d stale TLPs queued toward it",
          port, limit, pending_toward(port)));
    if (!env.dll[port].link_up) begin
      note("stream stopped to let the port reopen");
      streaming = 1'b0;
      wait_link(port, 1'b1, 20000);
    end
    opened = link_up_cycle[port];
    note($sformatf("release sent at %0d, done at %0d, link_disable fell at %0d, link up at %0d",
                   release_sent, release_done, disable_fall[port], opened));
  endtask

  // Requests the scoreboard still expects with an outcome at this port
  function int pending_toward(int target);
    int count = 0;
    foreach (env.sb.pending[i])
    foreach (env.sb.pending[i].alts[a])
    if (env.sb.pending[i].alts[a].port == target || env.sb.pending[i].alts[a].stale) begin
      count++;
      break;
    end
    return count;
  endfunction

  // Print the reopen figure the model measured for the port
  function void report_reopen(string label);
    longint delay = env.model.last_reopen_delay[port];
    if (env.model.reopen_count[port] == reopens_before)
      check(1'b0, $sformatf("%s: the model saw no reopen of port %0d", label, port));
    else if (delay >= 0)
      $display("MEASURED %s, port %0d: dn_fc_valid rose %0d cycles after the last event the reopen waits for (target at most %0d)",
               label, port, delay, qps_model::REOPEN_BOUND);
    else if (delay == qps_model::REOPEN_BEFORE_RELEASE)
      $display("MEASURED %s, port %0d: dn_fc_valid rose before the completion of the release write left, not judged",
               label, port);
    else
      $display("MEASURED %s, port %0d: dn_fc_valid rose before the model had seen every event the reopen waits for",
               label, port);
  endfunction

  // What became of one stream TLP
  function stream_fate_e fate(qps_expect item);
    qps_outcome outcome;
    if (item == null) return STREAM_LOST;

    // An item that only a drop can still settle is dropped, and the drain settles it
    if (!item.met && !item.resolved) return item.can_vanish() ? STREAM_DROPPED : STREAM_LOST;
    outcome = item.alts[item.met_alt];
    case (outcome.kind)
      OUT_FORWARD: return STREAM_FORWARDED;
      OUT_ANSWER: return (outcome.tlp.status == CPL_CA) ? STREAM_ANSWERED_CA : STREAM_ANSWERED_UR;
      OUT_DROP: return STREAM_DROPPED;
      default: return STREAM_LOST;
    endcase
  endfunction

  // Find the scoreboard item of every stream TLP, by source port and sop cycle
  function void stream_expects(ref qps_expect found[$]);
    qps_expect by_start[longint];
    foreach (env.sb.done[i]) begin
      qps_expect item = env.sb.done[i];
      if (item.rx == null || item.source < 0) continue;
      by_start[8 * item.rx.start_cycle + item.source] = item;
    end
    foreach (env.sb.pending[i]) begin
      qps_expect item = env.sb.pending[i];
      if (item.rx == null || item.source < 0) continue;
      by_start[8 * item.rx.start_cycle + item.source] = item;
    end
    foreach (stream_items[i]) begin
      longint key = 8 * stream_items[i].start_cycle + stream_sources[i];
      found.push_back(by_start.exists(key) ? by_start[key] : null);
    end
  endfunction

  // Judge the stream against the stated window: a TLP whose sop follows the close and comes at
  // least 33 cycles before the port opens is stale, and one whose sop follows the link-up is
  // fresh. Earlier TLPs only need one outcome. Reads are counted by the answer they got.
  function void judge_stream(string label, bit contained_with_ca, bit stale_expected = 1'b1,
                            bit fresh_expected = 1'b1);
    qps_expect found[$];
    int counts[2][5];
    int stale_reads = 0;
    int fresh_reads = 0;
    int fresh_writes = 0;
    stream_expects(found);
    foreach (stream_items[i]) begin
      qps_rx_item rx = stream_items[i];
      bit read = rx.tlp.is_mem_read();
      stream_fate_e outcome = fate(found[i]);
      bit stale = rx.start_cycle >= closed_from &&
          (opened < 0 || rx.start_cycle + QUEUE_WINDOW_END < opened);
      bit fresh = (opened >= 0) && (rx.start_cycle > opened);
      counts[read][outcome]++;
      if (outcome == STREAM_LOST) begin
        check(1'b0, $sformatf("%s: no outcome seen for %s from port %0d at %0d", label,
                              rx.tlp.sprint(), stream_sources[i], rx.start_cycle));
        continue;
      end
      if (read)
        check(outcome != STREAM_DROPPED, $sformatf("%s: read tag %02h at %0d got no answer", label,
                                                   rx.tlp.tag, rx.start_cycle));

      // TLPs of the old link and of earlier rounds get only the checks above
      if (rx.start_cycle < closed_from) continue;
      if (stale) begin
        check(outcome != STREAM_FORWARDED, $sformatf(
              "%s: stale %s from port %0d at %0d reached the new link", label, rx.tlp.sprint(),
              stream_sources[i], rx.start_cycle));
        if (read) begin
          stream_fate_e wanted = STREAM_ANSWERED_UR;
          stale_reads++;
          if (contained_with_ca && release_sent >= 0 &&
              rx.start_cycle + QUEUE_WINDOW_END < release_sent)
            wanted = STREAM_ANSWERED_CA;
          if (release_done >= 0 && rx.start_cycle > release_done) wanted = STREAM_ANSWERED_UR;
          if (contained_with_ca && release_sent >= 0 && rx.start_cycle + QUEUE_WINDOW_END >= release_sent &&
              rx.start_cycle <= release_done)
            check(outcome inside {STREAM_ANSWERED_UR, STREAM_ANSWERED_CA}, $sformatf(
                  "%s: stale read tag %02h at %0d got no answer", label, rx.tlp.tag,
                  rx.start_cycle));
          else
            check(outcome == wanted, $sformatf(
                  "%s: stale read tag %02h from port %0d at %0d ended as %s, expected %s", label,
                  rx.tlp.tag, stream_sources[i], rx.start_cycle, outcome.name(), wanted.name()));
        end
      end
      if (fresh) begin
        check(outcome == STREAM_FORWARDED, $sformatf(
              "%s: fresh %s from port %0d at %0d ended as %s", label, rx.tlp.sprint(),
              stream_sources[i], rx.start_cycle, outcome.name()));
        if (read) fresh_reads++;
        else fresh_writes++;
      end
    end
    $display("MEASURED %s: %0d writes (%0d forwarded, %0d dropped), %0d reads (%0d forwarded, %0d UR, %0d CA)",
             label, counts[0].sum(), counts[0][STREAM_FORWARDED], counts[0][STREAM_DROPPED],
             counts[1].sum(), counts[1][STREAM_FORWARDED], counts[1][STREAM_ANSWERED_UR],
             counts[1][STREAM_ANSWERED_CA]);
    $display("MEASURED %s: %0d stale reads answered once, %0d fresh reads and %0d fresh writes after the link-up",
             label, stale_reads, fresh_reads, fresh_writes);
    if (stale_expected)
      check(stale_reads > 0, $sformatf("%s: no stale read was queued toward the closed port", label));
    if (fresh_expected)
      check(fresh_reads > 0, $sformatf("%s: no read followed the link-up", label));
  endfunction
endclass

// A stream toward a contained drive through its release and link-up
class qps_test_stale_stream extends qps_reopen_test;
  function new();
    super.new("stale_stream");
  endfunction

  // The drive keeps its link up 200 cycles after link_disable, so the release comes first and
  // the reopen bound counts from the link-down, which the model sees in its cycle
  virtual function void prepare();
    env.dll[port].down_delay = 200;
  endfunction

  virtual task body();
    longint trigger;
    configure();
    start_watch();
    write_bridge(port, REG_CTN_CTL, 32'h0000_001f);
    start_stream();
    env.wait_cycles(100);
    contain(trigger);
    env.wait_cycles(40);
    release_and_reopen();
    report_reopen("stale_stream");
    env.wait_cycles(400);
    stop_stream();
    settle_stream();
    judge_stream("stale_stream", 1'b0);
    exercise(port, 8'h40);
    check_buffer(1'b1, "after the stream");
  endtask
endclass

// Containment with CPL_CA set: CA until the release, UR while the new link trains
class qps_test_stale_ca extends qps_reopen_test;
  function new();
    super.new("stale_ca");
  endfunction

  virtual task body();
    longint trigger;
    configure();
    start_watch();
    stream_reads_only = 1'b1;
    start_stream();
    env.wait_cycles(60);
    contain(trigger);
    env.wait_cycles(200);

    // Train the new link slowly, so that reads queue between the release and the link-up
    env.dll[port].train_min = 200;
    env.dll[port].train_max = 200;
    release_and_reopen();
    env.dll[port].train_min = 4;
    env.dll[port].train_max = 24;
    report_reopen("stale_ca");
    env.wait_cycles(300);
    stop_stream();
    settle_stream();
    judge_stream("stale_ca", 1'b1);
    begin
      qps_expect found[$];
      int ur_after_release = 0;
      stream_expects(found);
      foreach (stream_items[i])
      if (stream_items[i].start_cycle > release_done && fate(found[i]) == STREAM_ANSWERED_UR)
        ur_after_release++;
      note($sformatf("%0d reads queued after the release were answered UR", ur_after_release));
      check(ur_after_release > 0, "no read was answered UR between the release and the link-up");
    end
    exercise(port, 8'h40);
  endtask
endclass

// Three containments, releases and reopens back to back under the stream
class qps_test_reopen_thrice extends qps_reopen_test;
  function new();
    super.new("reopen_thrice");
  endfunction

  // The drive keeps its link up a while after link_disable, so each reopen counts from the
  // link-down
  virtual function void prepare();
    env.dll[port].down_delay = 60;
  endfunction

  virtual task body();
    longint trigger;
    configure();
    start_watch();
    start_stream();
    env.wait_cycles(50);
    for (int round = 1; round <= 3; round++) begin
      int count_before = env.model.reopen_count[port];
      note($sformatf("round %0d", round));
      contain(trigger);
      release_and_reopen();
      report_reopen($sformatf("reopen_thrice round %0d", round));
      check(env.model.reopen_count[port] == count_before + 1, $sformatf(
            "round %0d: the model saw %0d reopens of port %0d", round,
            env.model.reopen_count[port] - count_before, port));
      env.wait_cycles(20);
    end
    env.wait_cycles(200);
    stop_stream();
    settle_stream();
    judge_stream("reopen_thrice", 1'b1, 1'b0);
    exercise(port, 8'h40);
  endtask
endclass

// A second trigger in the first cycles of the new link
class qps_test_trigger_after_reopen extends qps_reopen_test;
  int offsets[4] = '{0, 1, 3, 8};

  function new();
    super.new("trigger_after_reopen");
  endfunction

  virtual task body();
    longint trigger;
    configure();
    start_watch();
    start_stream();
    env.wait_cycles(50);
    contain(trigger);
    foreach (offsets[i]) begin
      longint second;
      longint up;
      longint seen;
      note($sformatf("malformed TLP %0d cycles after the link-up", offsets[i]));
      env.dll[port].train_min = 20;
      env.dll[port].train_max = 20;

      // A TLP queued while the link is down goes out in the first cycle of the new link
      wait_link(port, 1'b0);
      if (offsets[i] == 0) void'(send_malformed(port));
      release_and_reopen();
      up = opened;
      if (offsets[i] > 0) begin
        while (qps_report::cycle < up + offsets[i]) env.wait_cycles(1);
        void'(send_malformed(port));
      end
      wait_contained(port, second);
      closed_from = second + 8;
      env.wait_cycles(24);

      // The switch sees the eop one cycle after the port model drives it
      seen = second + 1;
      $display("MEASURED trigger_after_reopen: eop seen %0d cycles after the link-up, link_disable rose %0d cycles after that (target at most 16)",
               seen - up, disable_rise[port] - seen);
      check(disable_rise[port] >= seen && disable_rise[port] - seen <= 16, $sformatf(
            "link_disable rose %0d cycles after the malformed eop", disable_rise[port] - seen));
    end
    env.dll[port].train_min = 4;
    env.dll[port].train_max = 24;
    release_and_reopen();
    env.wait_cycles(200);
    stop_stream();
    settle_stream();
    judge_stream("trigger_after_reopen", 1'b1, 1'b0);
    exercise(port, 8'h40);
  endtask
endclass

// rst_n and a hot reset while stale tokens drain, each with an access in its first cycle
class qps_test_reset_stale_drain extends qps_reopen_test;
  function new();
    super.new("reset_stale_drain");
  endfunction

  // Build a stale backlog: port 0 accepts no transmit beat, so stale reads wait for their
  // answers, and the release goes out without waiting for its own completion
  task stale_backlog();
    longint trigger;
    qps_tlp release_write;
    stream_reads_only = 1'b1;
    stream_limit = serial + 10;
    contain(trigger);
    env.dll[0].tx.stall = 1'b1;
    start_stream();
    env.wait_cycles(150);
    abandon_stream();
    env.dll[port].enable_link = 1'b1;
    release_write = local_cfg(1'b1, 1'b1, downstream_bridge(port), REG_CTN_STS, 4'h1, 32'h1);
    void'(send(0, release_write));
    release_sent = qps_report::cycle;
    wait_link(port, 1'b1, 3000);
    note($sformatf("port %0d link %s with %0d TLPs owed toward it", port,
                   env.dll[port].link_up ? "up" : "still down", pending_toward(port)));
  endtask

  // Queue a configuration read that goes out in the first cycle of the new upstream link
  task first_access(output qps_rx_item item);
    item = send(0, new_cfg(1'b0, 1'b0, make_id(0, 0, 0), 0, 4'hf, 0, local_requester, 8'hc0));
  endtask

  virtual task body();
    qps_rx_item first;
    configure();
    start_watch();

    note("rst_n while stale tokens drain");
    stale_backlog();

    // Let the backlog drain a few cycles, then reset
    env.dll[0].tx.stall = 1'b0;
    env.wait_cycles(6);
    fork
      env.reset();
    join_none
    env.wait_cycles(2);
    env.cfg.primary_bus = 0;
    for (int p = 0; p < NUM_PORTS; p++) link_up_cycle[p] = -1;
    first_access(first);
    env.wait_links_up();
    check(first.start_cycle == link_up_cycle[0], $sformatf(
          "access after rst_n started in cycle %0d, link up in cycle %0d", first.start_cycle,
          link_up_cycle[0]));
    settle();
    configure();
    exercise(port, 8'h40);

    note("hot reset while stale tokens drain");
    stream_items.delete();
    stream_sources.delete();
    stale_backlog();
    env.dll[0].tx.stall = 1'b0;
    env.wait_cycles(6);
    env.dll[0].enable_link = 1'b0;
    while (env.dll[0].link_up) env.wait_cycles(1);
    env.flush_traffic();
    env.wait_cycles(60);
    env.flush_traffic();
    for (int p = 0; p < NUM_PORTS; p++) link_up_cycle[p] = -1;
    first_access(first);
    env.dll[0].enable_link = 1'b1;
    env.wait_links_up();
    check(first.start_cycle == link_up_cycle[0], $sformatf(
          "access after the hot reset started in cycle %0d, link up in cycle %0d",
          first.start_cycle, link_up_cycle[0]));
    settle();
    env.cfg.primary_bus  = 0;
    env.cfg.internal_bus = 0;
    configure();
    exercise(port, 8'h48);
    check_buffer(1'b1, "after the resets");
  endtask
endclass

// A reopen with a stale backlog and a stall timeout of one cycle. Only stale TLPs may be queued
// toward the port after the reopen, because a fresh one would start the timer.
class qps_test_stall_stale_backlog extends qps_reopen_test;
  function new();
    super.new("stall_stale_backlog");
  endfunction

  virtual task body();
    longint trigger;
    int owed;
    int waited = 0;
    bit [31:0] status;
    configure();
    start_watch();
    write_bridge(port, REG_STALL_TIMEOUT, 32'h1);
    contain(trigger);
    start_stream();
    env.wait_cycles(300);

    // Stop the stream when dn_fc_valid rises, 40 cycles before the link-up
    env.dll[port].train_min = 40;
    env.dll[port].train_max = 40;
    reopens_before = env.model.reopen_count[port];
    release_sent = qps_report::cycle;
    fork
      begin
        write_bridge(port, REG_CTN_STS, 32'h1);
        release_done = qps_report::cycle;
      end
    join_none
    while (valid_rise[port] < release_sent && waited < 3000) begin
      env.wait_cycles(1);
      waited++;
    end
    abandon_stream();
    check(valid_rise[port] >= release_sent, $sformatf(
          "port %0d: dn_fc_valid still low %0d cycles after the release", port, waited));
    wait_link(port, 1'b1, 3000);
    opened = link_up_cycle[port];
    owed = pending_toward(port);
    $display("MEASURED stall_stale_backlog: %0d stale TLPs still owed an outcome when the link came up",
             owed);
    report_reopen("stall_stale_backlog");
    env.dll[port].train_min = 4;
    env.dll[port].train_max = 24;
    settle_stream();
    env.wait_cycles(200);
    check(env.dll[port].link_up && link_fall[port] < opened, $sformatf(
          "port %0d went down at %0d after its reopen at %0d", port, link_fall[port], opened));
    read_bridge(port, REG_CTN_STS, status);
    note($sformatf("QPS_CTN_STS %08h after the stale backlog drained", status));
    check(status[5:0] == 6'h0, $sformatf(
          "port %0d contained again (QPS_CTN_STS %08h) while only stale TLPs drained", port, status));
    foreach (stream_items[i])
    if (stream_items[i].sent && stream_items[i].start_cycle > opened)
      check(1'b0, $sformatf("stream TLP sent at %0d after the link-up", stream_items[i].start_cycle));
    judge_stream("stall_stale_backlog", 1'b1, 1'b1, 1'b0);
    write_bridge(port, REG_STALL_TIMEOUT, 32'h0001_0000);
    exercise(port, 8'h40);
  endtask
endclass

// An Assert_INTx behind stalled writes of a drive that is then removed
class qps_test_intx_lost_link extends qps_reopen_test;
  int asserts;
  int deasserts;

  function new();
    super.new("intx_lost_link");
  endfunction

  // The host gives four posted header credits, so later writes wait for their return
  virtual function void prepare();
    env.dll[0].tx.init_h[CLASS_P] = 4;
    env.dll[0].tx.init_d[CLASS_P] = 32;
  endfunction

  virtual function void on_delivered(int at, qps_tlp tlp);
    super.on_delivered(at, tlp);
    if (at != 0 || !tlp.is_msg() || tlp.msg_routing() != MSG_LOCAL) return;
    if (tlp.msg_code >= MSG_ASSERT_INTA && tlp.msg_code < MSG_DEASSERT_INTA) asserts++;
    if (tlp.msg_code >= MSG_DEASSERT_INTA && tlp.msg_code < MSG_DEASSERT_INTA + 4) deasserts++;
  endfunction

  virtual task body();
    longint trigger;
    qps_rx_item message;
    int writes = initial_header_credits(port, CLASS_P) / 2;
    configure();
    start_watch();

    // The host returns no posted credits, so the drive's writes and its message wait
    note($sformatf("port %0d sends %0d writes and Assert_INTA to a host that holds its credits",
                   port, writes));
    env.dll[0].tx.hold_class[CLASS_P] = 1'b1;
    for (int i = 0; i < writes; i++)
      void'(send(port, new_mem_write(qps_address_map::host_address(32) + 64'(128 * i), 128,
                                     device(port))));
    message = send(port, new_message(MSG_LOCAL, 8'(MSG_ASSERT_INTA), device(port)));
    env.wait_sent(message, 2000);
    env.wait_cycles(200);
    check(env.model.intx_queue.size() == 1, $sformatf(
          "%0d INTx messages wait in the model, expected the one behind the writes",
          env.model.intx_queue.size()));

    // Surprise removal of the drive, then the host takes the writes
    env.dll[port].enable_link = 1'b0;
    wait_contained(port, trigger);
    env.dll[0].tx.hold_class[CLASS_P] = 1'b0;
    settle();
    note($sformatf("%0d Assert_INTx and %0d Deassert_INTx upstream after the removal", asserts,
                   deasserts));
    check(asserts == 0 && deasserts == 0, $sformatf(
          "%0d Assert_INTx and %0d Deassert_INTx for a message of the removed drive", asserts,
          deasserts));

    // The message also stays ignored after the port has opened again
    release_and_reopen();
    settle();
    check(asserts == 0, $sformatf("%0d Assert_INTx after the reopen", asserts));

    // A message on the new link sets and clears the wire
    void'(send(port, new_message(MSG_LOCAL, 8'(MSG_ASSERT_INTA), device(port))));
    settle();
    void'(send(port, new_message(MSG_LOCAL, 8'(MSG_DEASSERT_INTA), device(port))));
    settle();
    $display("MEASURED intx_lost_link: %0d Assert_INTx and %0d Deassert_INTx upstream, expected 1 and 1 from the new link",
             asserts, deasserts);
    check(asserts == 1 && deasserts == 1, $sformatf(
          "%0d Assert_INTx and %0d Deassert_INTx from the new link, expected 1 and 1", asserts,
          deasserts));
  endtask
endclass

class qps_reopen_registry;
  static function qps_test create(string name);
    case (name)
      "stale_stream": begin
        qps_test_stale_stream selected = new();
        return selected;
      end
      "stale_ca": begin
        qps_test_stale_ca selected = new();
        return selected;
      end
      "reopen_thrice": begin
        qps_test_reopen_thrice selected = new();
        return selected;
      end
      "trigger_after_reopen": begin
        qps_test_trigger_after_reopen selected = new();
        return selected;
      end
      "reset_stale_drain": begin
        qps_test_reset_stale_drain selected = new();
        return selected;
      end
      "stall_stale_backlog": begin
        qps_test_stall_stale_backlog selected = new();
        return selected;
      end
      "intx_lost_link": begin
        qps_test_intx_lost_link selected = new();
        return selected;
      end
      default: return null;
    endcase
  endfunction
endclass
