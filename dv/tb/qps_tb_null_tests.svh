// Nullified TLPs beyond the spares

// Runs of long nullified writes while the readers of the same header store are busy, with every
// other posted credit of the source held, so that a slow disposal shows as an OVERFLOW drop
class qps_test_nullify_spares extends qps_directed_test;
  localparam int RUN_LENGTH = 12;

  bit [7:0] tag;
  int rounds;

  function new();
    super.new("nullify_spares");
    tag = 8'h00;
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

  virtual task body();
    int beat_choices[3] = '{6, 7, 9};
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
    check_buffer(1'b1, "after the nullified runs");
  endtask
endclass
