// Nullified TLPs beyond the spares

// Runs of long nullified writes while the readers of the same header store are busy, with every
// other posted credit of the source held, so that a slow disposal shows as an OVERFLOW drop
class qps_test_nullify_spares extends qps_directed_test;
  localparam int RUN_LENGTH = 12;

  // Shared pool lines of the interface specification, section Credits and buffer
  localparam int POOL_LINES = (NUM_DOWN == 4) ? 28 : 166;

  bit [7:0] tag;
  int rounds;

  // Write on the last credit of a worst-case round, and whether it was delivered
  bit [63:0] last_address;
  int last_port;
  bit last_delivered;

  function new();
    super.new("nullify_spares");
    tag = 8'h00;
    last_port = -1;
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (port == last_port && tlp.is_mem_write() && tlp.address == last_address)
      last_delivered = 1'b1;
  endfunction

  function bit [7:0] next_tag();
    tag++;
    if (tag < 8'h20) tag = 8'h20;
    return tag;
  endfunction

  function bit [15:0] requester(int source);
    return (source == 0) ? root() : device(source);
  endfunction

  // Egress that holds the ordinary writes of a round
  function int holding_port(int source);
    return (source == 0) ? 1 : 0;
  endfunction

  // Egresses that read the source's store during the run, the holding port last
  function int run_target(int source, int index);
    int others[$];
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == source || p == holding_port(source)) continue;
      if (source != 0 && p != 0 && !PEER_TO_PEER) continue;
      others.push_back(p);
    end
    if (others.size() == 0) return holding_port(source);
    return others[index%others.size()];
  endfunction

  function bit [63:0] write_address(int source, int target, int offset);
    if (target == 0) return qps_address_map::host_address(16 + source) + 64'(offset % 4096);
    return address_in(target, 1'b1, offset);
  endfunction

  // Payload that fills the given number of beats with a 4-dword header
  function qps_tlp long_write(int source, int target, int beats, int index);
    int width = (source == 0) ? 64 : DOWN_BYTES;
    int bytes = width * beats - 16;
    qps_tlp tlp;
    if (bytes > 512) bytes = 512;
    tlp = new_mem_write(write_address(source, target, 4096 * (index % 64)), bytes,
                        requester(source), 1'b1);
    tlp.td = (bytes == 512);
    tlp.digest = $urandom();
    return tlp;
  endfunction

  function qps_tlp short_write(int source, int target, int index);
    return new_mem_write(write_address(source, target, 64 * (index % 64)), 4, requester(source),
                         1'b1);
  endfunction

  // Read that no window claims, which the generator answers after reading the source's store
  function qps_tlp unclaimed_read(int source);
    bit [63:0] hole = qps_address_map::memory_limit(1) + 64'h1001;
    return new_mem_read(hole, 4, requester(source), next_tag());
  endfunction

  function qps_tlp broadcast();
    qps_tlp tlp = new_message(MSG_BCAST, MSG_VENDOR_1, root(), 64'h0000_5a5a_0000_0000);
    tlp.tag = next_tag();
    return tlp;
  endfunction

  task wait_all_sent(int source, int limit = 20000);
    int waited = 0;
    while (!env.dll[source].rx.idle() && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    check(env.dll[source].rx.idle(), $sformatf(
          "port %0d still sending after %0d cycles", source, limit));
  endtask

  // Filler 0 sends nothing between the nullified writes, 1 a broadcast message from the upstream
  // port (read by every downstream egress and held by the stalled one), 2 an unclaimed read, and
  // 3 nothing, while port 1 keeps the run's egress busy with single-beat peer writes
  task round(int source, int beats, int filler);
    int hold = holding_port(source);
    int credits = initial_header_credits(source, CLASS_P);
    int held_fillers = (filler == 1) ? RUN_LENGTH : 0;
    int delivered_before = env.dll[hold].tx.delivered_count;
    int nullified_before = env.dll[source].rx.nullified_count;
    string names[4] = '{"no filler", "broadcasts", "unclaimed reads", "peer writes"};
    rounds++;
    note($sformatf("round %0d: port %0d, %0d-beat nullified writes, %s", rounds, source, beats,
                   names[filler]));

    // Hold all but one posted credit at the stalled egress
    env.dll[hold].tx.stall = 1'b1;
    for (int i = 0; i < credits - 1 - held_fillers; i++)
      void'(send(source, short_write(source, hold, i)));
    wait_all_sent(source);
    env.wait_cycles(50);

    // Keep the run's egress delivering from another source
    if (filler == 3)
      for (int i = 0; i < 40; i++)
        void'(send(1, short_write(1, run_target(source, i), 64 + i)));

    // Send the run back to back
    for (int i = 0; i < RUN_LENGTH; i++) begin
      qps_rx_item item = new(long_write(source, run_target(source, i), beats, rounds * 16 + i));
      item.nullify = 1'b1;
      env.send_item(source, item);
      case (filler)
        1: void'(send(source, broadcast()));
        2: void'(send(source, unclaimed_read(source)));
        default: ;
      endcase
    end

    // Spend the last credit right behind the run
    void'(send(source, short_write(source, hold, 63)));
    wait_all_sent(source);
    check(env.dll[source].rx.nullified_count - nullified_before == RUN_LENGTH, $sformatf(
          "port %0d sent %0d nullified writes, expected %0d",
          source,
          env.dll[source].rx.nullified_count - nullified_before,
          RUN_LENGTH
          ));
    env.wait_cycles(200);

    env.dll[hold].tx.stall = 1'b0;
    settle();
    check(env.dll[hold].tx.delivered_count - delivered_before >= credits - held_fillers, $sformatf(
          "port %0d delivered %0d writes of the round, expected at least %0d",
          hold,
          env.dll[hold].tx.delivered_count - delivered_before,
          credits - held_fillers
          ));
  endtask

  // Egress that a grower fills while its target is stalled
  function int grower_target(int source, int grower);
    return (grower == 0) ? source : 0;
  endfunction

  task read_overflow_records(int port, output int count);
    bit [31:0] value;
    read_bridge(port, REG_REASON_COUNT0 + 4 * REASON_OVERFLOW, value);
    count = int'(value);
  endtask

  // Grow the posted data credits of every other port into the shared pool until the pool runs
  // low. Each grower sends 512-byte writes into a stalled egress, so its class keeps every credit
  // it is given, and a class stops growing only at its maximum or when the pool is low.
  task fill_pool(int source);
    int growers[$];
    int start_consumed[NUM_PORTS];
    int sent_before[NUM_PORTS];
    longint last_sent[NUM_PORTS];
    int grown_total = 0;
    bit below_maximum = 1'b0;
    bit blocked = 1'b0;
    int waited = 0;
    for (int p = 0; p < NUM_PORTS; p++) if (p != source) growers.push_back(p);

    // Stall the growers' targets and start the writes
    foreach (growers[g]) begin
      int grower = growers[g];
      int target = grower_target(source, grower);
      int count = maximum_data_credits(grower, CLASS_P) / 32 + 2;
      env.dll[target].tx.stall = 1'b1;
      start_consumed[grower] = env.dll[grower].rx.consumed_d[CLASS_P];
      sent_before[grower] = env.dll[grower].rx.sent_count;
      last_sent[grower] = qps_report::cycle;
      for (int i = 0; i < count; i++) begin
        bit [63:0] address = (target == 0) ? qps_address_map::host_address(300 + 16 * grower + i) :
            address_in(target, 1'b1, 'h10_0000 + 4096 * i);
        void'(send(grower, new_mem_write(address, 512, (grower == 0) ? root() : device(grower))));
      end
    end

    // Wait until no grower has sent a write for 600 cycles, three credit round trips
    while (!blocked && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
      blocked = 1'b1;
      foreach (growers[g]) begin
        int grower = growers[g];
        if (env.dll[grower].rx.sent_count != sent_before[grower]) begin
          sent_before[grower] = env.dll[grower].rx.sent_count;
          last_sent[grower] = qps_report::cycle;
        end
        if (qps_report::cycle - last_sent[grower] < 600) blocked = 1'b0;
      end
    end
    check(blocked, $sformatf("the growers still sent writes after %0d cycles", waited));

    // Posted data credits each grower holds beyond its minimum, all backed by pool lines
    foreach (growers[g]) begin
      int grower = growers[g];
      int allowance = (env.dll[grower].rx.adv_d[CLASS_P] - start_consumed[grower]) & 12'hfff;
      int grown = (allowance - initial_data_credits(grower, CLASS_P)) / 4;
      note($sformatf(
           "port %0d: posted data allowance %0d credits, %0d pool lines, %0d writes waiting",
           grower, allowance, grown, env.dll[grower].rx.pending.size()));
      check(env.dll[grower].rx.pending.size() > 0, $sformatf(
            "port %0d sent every write, so its class never stopped growing", grower));
      if (allowance < maximum_data_credits(grower, CLASS_P)) below_maximum = 1'b1;
      grown_total += grown;
    end
    note($sformatf("%0d pool lines held by grown classes, pool of %0d", grown_total, POOL_LINES));
    check(below_maximum, "every grower reached its maximum, so the pool never ran low");
    check(grown_total <= POOL_LINES, $sformatf(
          "grown classes hold %0d lines, more than the shared pool of %0d", grown_total,
          POOL_LINES));
  endtask

  // Nullified writes that egresses start and then end with a nullified beat, with the shared
  // pool taken by other ports and every posted credit of the source held but one
  task worst_round(int source, int beats, int delay);
    int hold = holding_port(source);
    int credits = initial_header_credits(source, CLASS_P);
    int targets[$];
    int nullified_before[NUM_PORTS];
    int nullified_sent = env.dll[source].rx.nullified_count;
    int started = 0;
    int overflow_before;
    int overflow_after;
    qps_rx_item last;
    rounds++;
    note($sformatf(
         "round %0d: port %0d, %0d-beat nullified writes, every third held %0d cycles before its eop, pool used up",
         rounds, source, beats, delay));
    read_overflow_records(source, overflow_before);
    for (int i = 0; i < RUN_LENGTH; i++) begin
      int target = run_target(source, i);
      bit known = 1'b0;
      foreach (targets[t]) if (targets[t] == target) known = 1'b1;
      if (!known) targets.push_back(target);
    end

    // Slow the targets so that a started write is still in flight at its nullified eop
    env.dll[hold].tx.stall = 1'b1;
    foreach (targets[t]) begin
      env.dll[targets[t]].tx.backpressure_percent = 50;
      nullified_before[targets[t]] = env.dll[targets[t]].tx.nullified_count;
    end
    fill_pool(source);

    // Hold all but one posted credit of the source
    for (int i = 0; i < credits - 1; i++) void'(send(source, short_write(source, hold, i)));
    wait_all_sent(source);
    env.wait_cycles(50);

    // Send the run. Every third write holds its last beat so that its egress starts it before
    // the nullified eop, and the two behind it follow back to back.
    for (int i = 0; i < RUN_LENGTH; i++) begin
      qps_rx_item item = new(long_write(source, run_target(source, i), beats, rounds * 16 + i));
      item.nullify = 1'b1;
      item.stall_before_last = (i % 3 == 0) ? delay : 0;
      env.send_item(source, item);
    end

    // Spend the last credit right behind the run
    last_port = hold;
    last_delivered = 1'b0;
    last = send(source, short_write(source, hold, 63));
    last_address = last.tlp.address;
    wait_all_sent(source);
    check(env.dll[source].rx.nullified_count - nullified_sent == RUN_LENGTH, $sformatf(
          "port %0d sent %0d nullified writes, expected %0d", source,
          env.dll[source].rx.nullified_count - nullified_sent, RUN_LENGTH));
    env.wait_cycles(200);
    foreach (targets[t])
      started += env.dll[targets[t]].tx.nullified_count - nullified_before[targets[t]];
    note($sformatf("round %0d: the egresses ended %0d of the %0d writes with a nullified beat",
                   rounds, started, RUN_LENGTH));
    check(started > 0, "no egress started a nullified write, so the round missed its case");

    // Let everything go
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.dll[p].tx.stall = 1'b0;
      env.dll[p].tx.backpressure_percent = 0;
    end
    settle();
    check(last_delivered, $sformatf(
          "the write on the last posted credit of port %0d never reached port %0d", source, hold));
    last_port = -1;
    read_overflow_records(source, overflow_after);
    check(overflow_after == overflow_before, $sformatf(
          "port %0d logged %0d OVERFLOW records in the round", source,
          overflow_after - overflow_before));
  endtask

  virtual task body();
    int beat_choices[3] = '{6, 7, 9};
    int worst_beats[2] = '{6, 7};
    int delays[3] = '{16, 24, 40};
    configure();
    for (int source = 0; source < 2; source++) begin
      foreach (beat_choices[b]) begin
        for (int filler = 0; filler < 4; filler++) begin
          if (filler == 1 && source != 0) continue;
          if (filler == 3 && (source != 0 || !PEER_TO_PEER)) continue;
          round(source, beat_choices[b], filler);
        end
      end
    end

    // Started writes with the pool used up, from the upstream port and from a peer source
    for (int source = 0; source < 2; source++) begin
      if (source != 0 && !PEER_TO_PEER) continue;
      foreach (worst_beats[b]) foreach (delays[d]) worst_round(source, worst_beats[b], delays[d]);
    end
    check_buffer(1'b1, "after the nullified runs");
  endtask
endclass

// Nullified writes while a surprise removal hands back the lines of a source's writes

class qps_test_drain_spares extends qps_directed_test;
  localparam int BIG_WRITES = 31;
  localparam int RUN_LENGTH = 12;
  localparam int RUN_BEATS = 6;

  // Source, removed drive and the stalled egress that holds the source's other credits
  int source;
  int removed;
  int hold;
  int rounds;

  bit [63:0] last_address;
  bit last_delivered;

  function new();
    super.new("drain_spares");
    source  = PEER_TO_PEER ? 1 : 0;
    removed = PEER_TO_PEER ? 2 : 1;
    hold    = PEER_TO_PEER ? 0 : 2;
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (port == hold && tlp.is_mem_write() && tlp.address == last_address) last_delivered = 1'b1;
  endfunction

  function bit [15:0] requester();
    return (source == 0) ? root() : device(source);
  endfunction

  function bit [63:0] address_toward(int target, int offset);
    if (target == 0)
      return qps_address_map::host_address(400 + offset % 64) + 64'(64 * (offset / 64));
    return address_in(target, 1'b1, 'h20_0000 + 4096 * offset);
  endfunction

  // Egresses the nullified writes go to: every port the source reaches except the holding one
  function int run_target(int index);
    int choices[$];
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == source || p == hold) continue;
      if (source != 0 && p != 0 && !PEER_TO_PEER) continue;
      choices.push_back(p);
    end
    return choices[index%choices.size()];
  endfunction

  function qps_tlp big_write(int index);
    qps_tlp tlp = new_mem_write(address_toward(removed, index), 512, requester(), 1'b1);
    tlp.td = 1'b1;
    tlp.digest = $urandom();
    return tlp;
  endfunction

  function qps_rx_item nullified_write(int index);
    qps_tlp tlp = new_mem_write(address_toward(run_target(index), 200 + index), 64 * RUN_BEATS - 16,
                                requester(), 1'b1);
    qps_rx_item item = new(tlp);
    item.nullify = 1'b1;
    return item;
  endfunction

  task wait_sent_all(int port, int limit = 20000);
    int waited = 0;
    while (!env.dll[port].rx.idle() && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    check(env.dll[port].rx.idle(), $sformatf(
          "port %0d still sending after %0d cycles", port, limit));
  endtask

  task read_register(int port, int offset, output int value);
    bit [31:0] word;
    read_bridge(port, offset, word);
    value = int'(word);
  endtask

  // Grow the source's posted class by demand into a stalled egress, then let the writes go. The
  // class keeps what it grew beyond the pool's low mark, and an idle class keeps its allowance.
  task grow_source();
    int sent_before = env.dll[source].rx.sent_count;
    longint last_sent = qps_report::cycle;
    int waited = 0;
    env.dll[hold].tx.stall = 1'b1;
    for (int i = 0; i < initial_header_credits(source, CLASS_P) + 2; i++)
      void'(send(source, new_mem_write(address_toward(hold, 300 + 8 * i), 512, requester(), 1'b1)));
    while (qps_report::cycle - last_sent < 600 && env.dll[source].rx.pending.size() > 0 &&
           waited < 20000) begin
      env.wait_cycles(1);
      waited++;
      if (env.dll[source].rx.sent_count != sent_before) begin
        sent_before = env.dll[source].rx.sent_count;
        last_sent = qps_report::cycle;
      end
    end

    // Withdraw the writes that found no credits
    env.dll[source].rx.pending.delete();
    wait_sent_all(source);
    env.dll[hold].tx.stall = 1'b0;
    settle();
    env.wait_cycles(250);
  endtask

  // One removal, the run starting the given number of cycles after the link falls
  task round(int offset);
    int credits = initial_header_credits(source, CLASS_P);
    int run_credits = (64 * RUN_BEATS - 16) / 16;
    int allowance;
    int queued;
    int nullified_before;
    int overflow_before;
    int overflow_after;
    int closed_before;
    int closed_after;
    int status;
    qps_rx_item last;
    rounds++;
    note($sformatf(
         "round %0d: drive %0d removed with writes of port %0d queued toward it, run %0d cycles after the link-down",
         rounds, removed, source, offset));
    read_register(source, REG_REASON_COUNT0 + 4 * REASON_OVERFLOW, overflow_before);
    read_register(removed, REG_REASON_COUNT0 + 4 * REASON_PORT_CLOSED, closed_before);
    grow_source();

    // Queue as many 512-byte writes as the allowance leaves room for, next to the run, the
    // holding writes and the last write
    allowance = env.dll[source].rx.free_data(CLASS_P);
    queued = 0;
    while (queued < BIG_WRITES &&
           (queued + 1) * 32 + (credits - 2 - queued) + run_credits + 1 <= allowance)
      queued++;
    note($sformatf("round %0d: posted data allowance %0d credits, %0d writes of 512 bytes fit",
                   rounds, allowance, queued));
    check(queued >= 2, "fewer than two writes of 512 bytes fit next to the run");

    // Hold every posted credit but one, the 512-byte writes at the drive and the rest at the
    // other stalled egress
    env.dll[removed].tx.stall = 1'b1;
    env.dll[hold].tx.stall = 1'b1;
    for (int i = 0; i < credits - 1 - queued; i++)
      void'(send(source, new_mem_write(address_toward(hold, 100 + i), 4, requester(), 1'b1)));
    for (int i = 0; i < queued; i++) void'(send(source, big_write(i)));
    wait_sent_all(source);
    env.wait_cycles(50);

    // Remove the drive, then send the run and the write on the last credit
    nullified_before = env.dll[source].rx.nullified_count;
    env.dll[removed].enable_link = 1'b0;
    wait_link(removed, 1'b0);
    env.wait_cycles(offset);
    for (int i = 0; i < RUN_LENGTH; i++) env.send_item(source, nullified_write(i));
    last_delivered = 1'b0;
    last = send(source, new_mem_write(address_toward(hold, 163), 4, requester(), 1'b1));
    last_address = last.tlp.address;

    // Send the rest of the 512-byte writes toward the removed drive behind them
    for (int i = queued; i < BIG_WRITES; i++) void'(send(source, big_write(i)));
    wait_sent_all(source);
    check(env.dll[source].rx.nullified_count - nullified_before == RUN_LENGTH, $sformatf(
          "port %0d sent %0d nullified writes, expected %0d", source,
          env.dll[source].rx.nullified_count - nullified_before, RUN_LENGTH));
    env.wait_cycles(200);

    // Let the held writes go, then check the source and the drive
    env.dll[hold].tx.stall = 1'b0;
    env.dll[removed].tx.stall = 1'b0;
    settle();
    check(last_delivered, $sformatf(
          "the write on the last posted credit of port %0d never reached port %0d", source, hold));
    read_register(source, REG_REASON_COUNT0 + 4 * REASON_OVERFLOW, overflow_after);
    check(overflow_after == overflow_before, $sformatf(
          "port %0d logged %0d OVERFLOW records in the round", source,
          overflow_after - overflow_before));
    read_register(removed, REG_REASON_COUNT0 + 4 * REASON_PORT_CLOSED, closed_after);
    note($sformatf("round %0d: %0d PORT_CLOSED records at port %0d", rounds,
                   closed_after - closed_before, removed));
    if (source != 0) begin
      read_register(source, REG_CTN_STS, status);
      check(status[0] == 1'b0, $sformatf("peer source port %0d was contained (QPS_CTN_STS %03h)",
                                         source, status));
    end
    read_register(removed, REG_CTN_STS, status);
    check(status[0] == 1'b1, $sformatf("removed drive %0d was not contained (QPS_CTN_STS %03h)",
                                       removed, status));

    // Release the drive for the next round
    env.dll[removed].enable_link = 1'b1;
    write_bridge(removed, REG_CTN_STS, 32'h1);
    wait_link(removed, 1'b1);
    settle();
  endtask

  virtual task body();
    int offsets[3] = '{0, 16, 48};
    configure();
    foreach (offsets[i]) round(offsets[i]);
    check_buffer(1'b1, "after the removals");
  endtask
endclass
