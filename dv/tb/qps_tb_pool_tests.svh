// Shared pool give-back tests

// Posted classes grow into the shared pool behind held partner credits, then give lines back
virtual class qps_pool_test extends qps_directed_test;
  // Buffer shares and pool marks of the interface specification (Credits and buffer)
  localparam int BUFFER_LINES = 1024;
  localparam int BANK_RESERVE = 129;
  localparam int SPEC_POOL_LINES = (NUM_DOWN == 4) ? 28 : 166;
  localparam int POOL_LOW = 8;
  localparam int POOL_HIGH = 24;
  localparam int STEP = 4;

  // Traffic shape
  localparam int ROUND_TRIP = 400;
  localparam int STUCK_CYCLES = 3 * ROUND_TRIP;
  localparam int GROW_LIMIT = 100000;
  localparam int TRICKLE_BYTES = 64;
  localparam int TRICKLE_ROUNDS = 40;
  localparam int PARTNER_HEADERS = 2;
  localparam int PARTNER_DATA = 64;

  int pool_lines;
  int write_bytes;
  int trickle_gap;
  bit counting;
  int start_consumed[NUM_PORTS];
  int delivered_credits[NUM_PORTS];
  int writes_sent[NUM_PORTS];
  int trickle_sent[NUM_PORTS];

  // Give-backs seen at the ports after the release
  bit watching;
  int return_credits;
  int watched_free;
  int given_back[NUM_PORTS];
  longint last_return[NUM_PORTS];
  bit watch_low;
  int late_lines;
  int low_growth;
  int wide_cuts;
  int shared_cycles;
  int overshoot;
  longint crossing_cycle;

  function new(string name);
    super.new(name);
    write_bytes = 512;
    trickle_gap = 60;
    crossing_cycle = -1;
  endfunction

  // Drives take two posted writes, and every partner sees its credits a long round trip later
  virtual function void prepare();
    for (int p = 0; p < NUM_PORTS; p++) env.dll[p].tx.round_trip = ROUND_TRIP;
    for (int p = 1; p < NUM_PORTS; p++) begin
      env.dll[p].tx.init_h[CLASS_P] = PARTNER_HEADERS;
      env.dll[p].tx.init_d[CLASS_P] = PARTNER_DATA;
    end
  endfunction

  function int nullify_reserve(int port);
    return (port == 0 || DOWN_LANES == 8) ? 31 : 18;
  endfunction

  // Pool lines from the guaranteed lines and reserves, checked against the table and the build
  function void derive_pool();
    int guaranteed = 0;
    int reserve = 0;
    int configured;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < 3; k++)
        guaranteed += initial_header_credits(p, k) + initial_data_credits(p, k) / STEP;
      reserve += nullify_reserve(p);
    end
    pool_lines = BUFFER_LINES - guaranteed - reserve - BANK_RESERVE;
    configured = (NUM_DOWN == 4) ? int'(qps_pkg::qps_pool_lines(qps_pkg::QPS_CFG_STORAGE)) :
        int'(qps_pkg::qps_pool_lines(qps_pkg::QPS_CFG_ACCEL));
    note($sformatf("%0d guaranteed lines, %0d nullify reserve, %0d bank reserve, pool of %0d lines",
                   guaranteed, reserve, BANK_RESERVE, pool_lines));
    check(pool_lines == SPEC_POOL_LINES, $sformatf(
          "shares leave a pool of %0d lines, the buffer table gives %0d", pool_lines,
          SPEC_POOL_LINES));
    check(configured == pool_lines, $sformatf(
          "configuration struct gives a pool of %0d lines, expected %0d", configured, pool_lines));
  endfunction

  function int source_of(bit [15:0] requester);
    if (requester == root()) return 0;
    for (int p = 1; p < NUM_PORTS; p++) if (requester == device(p)) return p;
    return -1;
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    int source;
    super.on_delivered(port, tlp);
    source = source_of(tlp.requester_id);
    if (counting && tlp.is_mem_write() && source >= 0)
      delivered_credits[source] += tlp.data_credits();
  endfunction

  // Posted data credits the switch received from a port and has not delivered
  function int held(int port);
    qps_dll_rx rx = env.dll[port].rx;
    return ((rx.consumed_d[CLASS_P] - start_consumed[port]) & 12'hfff) - delivered_credits[port];
  endfunction

  // Data credits of a class: outstanding at the partner plus those held in the switch
  function int allowance(int port, int kind);
    qps_dll_rx rx = env.dll[port].rx;
    int outstanding = (rx.adv_d[kind] - rx.consumed_d[kind]) & 12'hfff;
    return outstanding + ((kind == CLASS_P) ? held(port) : 0);
  endfunction

  function int outstanding(int port, int kind);
    qps_dll_rx rx = env.dll[port].rx;
    return (rx.adv_d[kind] - rx.consumed_d[kind]) & 12'hfff;
  endfunction

  function int pool_taken(int port, int kind);
    return (allowance(port, kind) - initial_data_credits(port, kind)) / STEP;
  endfunction

  function int pool_free();
    int taken = 0;
    for (int p = 0; p < NUM_PORTS; p++) for (int k = 0; k < 3; k++) taken += pool_taken(p, k);
    return pool_lines - taken;
  endfunction

  function void start_counting();
    for (int p = 0; p < NUM_PORTS; p++) begin
      start_consumed[p] = env.dll[p].rx.consumed_d[CLASS_P];
      delivered_credits[p] = 0;
    end
    counting = 1'b1;
  endfunction

  // Write from a sender: the host writes to the drives in turn, a drive writes to host memory
  function qps_tlp write_from(int sender, int serial, int bytes);
    if (sender == 0) begin
      int target = 1 + serial % NUM_DOWN;
      int offset = (bytes == write_bytes) ? write_bytes * (serial / NUM_DOWN) :
          'h80_0000 + bytes * (serial / NUM_DOWN);
      return new_mem_write(address_in(target, 1'b0, offset), bytes, root());
    end
    return new_mem_write(qps_address_map::host_address(
                         ((bytes == write_bytes) ? 1024 : 2048) + 256 * sender + serial % 256), bytes,
                         device(sender));
  endfunction

  // Feed long writes from the senders while they fit, until none has fit for a while
  task grow(int senders[$]);
    int quiet = 0;
    int waited = 0;
    int lowest_estimate = pool_lines;
    note($sformatf("%0d senders write %0d-byte TLPs while they fit", senders.size(), write_bytes));
    while (quiet < STUCK_CYCLES && waited < GROW_LIMIT) begin
      bit any = 1'b0;
      foreach (senders[i]) begin
        int sender = senders[i];
        qps_dll_rx rx = env.dll[sender].rx;
        qps_tlp write = write_from(sender, writes_sent[sender], write_bytes);
        if (rx.pending.size() == 0 && rx.current == null &&
            rx.fits(rx.usable_h, rx.usable_d, write)) begin
          void'(send(sender, write));
          writes_sent[sender]++;
          any = 1'b1;
        end
      end
      quiet = any ? 0 : quiet + 1;
      env.wait_cycles(1);
      waited++;
      if (pool_free() < lowest_estimate) lowest_estimate = pool_free();
      if (waited % 1000 == 0)
        note($sformatf("cycle %0d of the growth, pool estimate %0d free lines", waited,
                       pool_free()));
    end
    check(quiet >= STUCK_CYCLES, $sformatf("writes still fit after %0d cycles", waited));
    note($sformatf("growth ended after %0d cycles, lowest pool estimate %0d free lines", waited,
                   lowest_estimate));
  endtask

  // Check at the stall that the pool is low. A class that is starved of data credits and below its
  // maximum grows unless the pool is low, so one such class shows it.
  function int report_stall(int senders[$], output int grown);
    int free_lines = pool_free();
    int starved = 0;
    grown = 0;
    foreach (senders[i]) begin
      int port = senders[i];
      int total = allowance(port, CLASS_P);
      int left = outstanding(port, CLASS_P);
      int minimum = initial_data_credits(port, CLASS_P);
      int threshold = (total / 2 < 64) ? total / 2 : 64;
      note($sformatf(
           "port %0d posted: %0d writes sent, %0d data credits (minimum %0d), %0d held, %0d left at the partner",
           port, writes_sent[port], total, minimum, held(port), left));
      if (total > minimum) grown++;
      if (left < threshold && total < maximum_data_credits(port, CLASS_P)) starved++;
    end
    $display("MEASURED %s: pool holds %0d of %0d free lines when the growth stalls", name,
             free_lines, pool_lines);
    check(starved > 0, "no posted class is starved below its maximum, so the pool need not be low");
    check(free_lines < POOL_HIGH, $sformatf(
          "pool holds %0d free lines at the stall, so it is not low", free_lines));
    return free_lines;
  endfunction

  // Follow the posted returns at every port and infer each give-back from them. Every posted TLP of
  // a phase has the same data credits, so a return of n headers with less than n times those
  // credits was cut, and the pool gained a line for each step cut. The pool is low from the stall
  // on, and a cut or a growth counts against the low state at the start of its cycle.
  task watch_returns(int stall_free);
    int last_h[NUM_PORTS];
    int last_d[NUM_PORTS];
    watched_free = stall_free;
    watch_low = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      last_h[p] = env.dll[p].rx.adv_h[CLASS_P];
      last_d[p] = env.dll[p].rx.adv_d[CLASS_P];
      given_back[p] = 0;
    end
    while (watching) begin
      bit low_before = watch_low;
      int free_before = watched_free;
      int cutters = 0;
      env.wait_cycles(1);
      for (int p = 0; p < NUM_PORTS; p++) begin
        int headers = (env.dll[p].rx.adv_h[CLASS_P] - last_h[p]) & 8'hff;
        int data = (env.dll[p].rx.adv_d[CLASS_P] - last_d[p]) & 12'hfff;
        int cut = headers * return_credits - data;
        last_h[p] = env.dll[p].rx.adv_h[CLASS_P];
        last_d[p] = env.dll[p].rx.adv_d[CLASS_P];
        if (headers != 0) last_return[p] = qps_report::cycle;
        if (cut == 0) continue;

        // Count growth, which only a pool that is not low allows
        if (cut < 0) begin
          note($sformatf("port %0d posted grew by %0d credits with %0d free lines%s", p, -cut,
                         free_before, low_before ? " while the pool was low" : ""));
          if (low_before) low_growth += -cut / STEP;
          watched_free -= -cut / STEP;
          continue;
        end

        // Count give-backs, which only a low pool allows
        if (cut > STEP) wide_cuts++;
        if (!low_before) begin
          late_lines += cut / STEP;
          note($sformatf(
               "port %0d cut a return by %0d credits with %0d free lines and the pool not low, %0d cycles after it reached %0d",
               p, cut, free_before, qps_report::cycle - crossing_cycle, POOL_HIGH));
        end
        given_back[p] += cut / STEP;
        watched_free += cut / STEP;
        cutters++;
      end
      if (cutters > 1) begin
        shared_cycles++;
        note($sformatf("%0d ports gave lines back in one cycle, pool from %0d to %0d free",
                       cutters, free_before, watched_free));
      end

      // Follow the low state across its marks
      if (low_before && watched_free >= POOL_HIGH) begin
        watch_low = 1'b0;
        crossing_cycle = qps_report::cycle;
        overshoot = watched_free - POOL_HIGH;
        note($sformatf("pool reached %0d free lines at the ports' returns", watched_free));

        // Check the bound for k ports giving back in the cycle that reaches the mark
        check(watched_free <= POOL_HIGH - 1 + (cutters > 0 ? cutters : 1), $sformatf(
              "pool reached %0d free lines with %0d ports giving back, above %0d + k",
              watched_free, cutters, POOL_HIGH - 1));
      end else if (!low_before && watched_free < POOL_LOW) begin
        watch_low = 1'b1;
        note($sformatf("pool low again at %0d free lines", watched_free));
      end
    end
  endtask

  // Release the held partner credits and let the held writes drain
  task release_partners(int stall_free);
    note("partners return their posted credits");
    return_credits = write_bytes / 16;
    watching = 1'b1;
    fork
      watch_returns(stall_free);
    join_none
    for (int p = 0; p < NUM_PORTS; p++) env.dll[p].tx.hold_class[CLASS_P] = 1'b0;
    settle();
    note($sformatf("held writes drained, pool at %0d free lines", pool_free()));
  endtask

  // Report what the watch saw, checking that no port cut a return by more than one step
  task end_watch();
    int total = 0;
    env.wait_cycles(2);
    watching = 1'b0;
    env.wait_cycles(2);
    for (int p = 0; p < NUM_PORTS; p++) total += given_back[p];
    $display("MEASURED %s: %0d lines given back at the returns, %0d of them while the pool was not low, %0d cycles with several ports giving back",
             name, total, late_lines, shared_cycles);
    check(wide_cuts == 0, $sformatf("%0d returns cut by more than one step", wide_cuts));
    check(watched_free == pool_free(), $sformatf(
          "returns imply a pool of %0d free lines, the idle credits give %0d", watched_free,
          pool_free()));
  endtask

  // One 64-byte write from every sender per round. The first round starts them in one cycle, and
  // each later round delays the faster senders by what the round before showed, so that the
  // returns of all senders come back in one cycle.
  task trickle(int senders[$]);
    int delay[NUM_PORTS];
    int aligned = 0;
    note($sformatf("%0d rounds of %0d-byte writes from %0d senders, %0d cycles apart",
                   TRICKLE_ROUNDS, TRICKLE_BYTES, senders.size(), trickle_gap));
    return_credits = TRICKLE_BYTES / 16;
    for (int p = 0; p < NUM_PORTS; p++) delay[p] = 0;
    for (int round = 0; round < TRICKLE_ROUNDS; round++) begin
      longint start = qps_report::cycle;
      int latency[NUM_PORTS];
      int slowest = 0;
      bit seen = 1'b1;
      for (int offset = 0; offset < trickle_gap; offset++) begin
        foreach (senders[i]) begin
          int sender = senders[i];
          if (delay[sender] != offset) continue;
          void'(send(sender, write_from(sender, trickle_sent[sender], TRICKLE_BYTES)));
          trickle_sent[sender]++;
        end
        env.wait_cycles(1);
      end

      // Align the next round on the slowest return of this one
      foreach (senders[i]) begin
        int sender = senders[i];
        latency[sender] = int'(last_return[sender] - start) - delay[sender];
        if (last_return[sender] <= start + delay[sender]) seen = 1'b0;
        if (latency[sender] > slowest) slowest = latency[sender];
      end
      if (seen && senders.size() > 1) begin
        longint first = last_return[senders[0]];
        bit together = 1'b1;
        foreach (senders[i]) begin
          if (last_return[senders[i]] != first) together = 1'b0;
          delay[senders[i]] = slowest - latency[senders[i]];
        end
        if (together) aligned++;
        if (round < 3)
          foreach (senders[i])
            note($sformatf("round %0d: port %0d returned its write after %0d cycles, next delay %0d",
                           round, senders[i], latency[senders[i]], delay[senders[i]]));
      end
      if (round % 10 == 9)
        note($sformatf("%0d rounds sent, pool estimate %0d free lines", round + 1, pool_free()));
    end
    if (senders.size() > 1)
      note($sformatf("returns of all senders came back in one cycle in %0d rounds", aligned));
    settle();
  endtask

  // Check that nothing is held and no class sits below its minimum at idle
  function void check_idle_classes();
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(held(p) == 0, $sformatf("port %0d: %0d posted data credits still held at idle", p,
                                    held(p)));
      for (int k = 0; k < 3; k++)
        check(allowance(p, k) >= initial_data_credits(p, k), $sformatf(
              "port %0d class %0d: %0d data credits at idle, below the minimum of %0d", p, k,
              allowance(p, k), initial_data_credits(p, k)));
    end
  endfunction
endclass

// One port gives lines back while the pool is low, until the pool holds its high mark
class qps_test_pool_give_back extends qps_pool_test;
  function new(string name = "pool_give_back", int bytes = 512);
    super.new(name);
    write_bytes = bytes;
  endfunction

  virtual task body();
    int senders[$];
    int grown;
    int stall_free;
    int final_free;
    int final_credits;
    int minimum = initial_data_credits(0, CLASS_P);
    int expected_credits;
    configure();
    derive_pool();
    senders.push_back(0);

    // Grow the upstream posted class behind the drives' held credits
    for (int p = 1; p < NUM_PORTS; p++) env.dll[p].tx.hold_class[CLASS_P] = 1'b1;
    start_counting();
    grow(senders);
    stall_free = report_stall(senders, grown);
    for (int p = 1; p < NUM_PORTS; p++)
      for (int k = 0; k < 3; k++)
        check(pool_taken(p, k) == 0, $sformatf(
              "port %0d class %0d holds %0d pool lines, only the upstream posted class should grow",
              p, k, pool_taken(p, k)));

    // Drain and trickle so only port 0 returns posted credits
    release_partners(stall_free);
    trickle(senders);
    end_watch();
    counting = 1'b0;

    // The give-back stops when the pool holds its high mark, with the rest in the class
    final_free = pool_free();
    final_credits = outstanding(0, CLASS_P);
    expected_credits = minimum + STEP * (pool_lines - POOL_HIGH);
    $display("MEASURED %s: pool_free %0d expected %0d, upstream posted data credits %0d expected %0d (minimum %0d, %0d lines given back)",
             name, final_free, POOL_HIGH, final_credits, expected_credits, minimum,
             final_free - stall_free);
    check(final_free == POOL_HIGH, $sformatf(
          "pool holds %0d free lines after the give-back, expected %0d", final_free, POOL_HIGH));
    check(final_credits == expected_credits, $sformatf(
          "upstream posted class ends at %0d data credits, expected %0d (%0d above the minimum)",
          final_credits, expected_credits, expected_credits - minimum));
    check_idle_classes();
    check_buffer(1'b1, "after the give-back");
  endtask
endclass

// Several ports give lines back in the same cycles while the pool is low
class qps_test_pool_give_back_ports extends qps_pool_test;
  // Space the rounds beyond the round trip, because the partners hold only two posted headers and
  // a write that waits for egress credits would spoil the alignment of the returns
  function new();
    super.new("pool_give_back_ports");
    trickle_gap = 480;
  endfunction

  // The host also holds its posted credits, so the writes of port 1 stay in the switch
  virtual function void prepare();
    super.prepare();
    env.dll[0].tx.init_h[CLASS_P] = PARTNER_HEADERS;
    env.dll[0].tx.init_d[CLASS_P] = PARTNER_DATA;
  endfunction

  virtual task body();
    int senders[$];
    int grown;
    int stall_free;
    int final_free;
    configure();
    derive_pool();
    senders.push_back(0);
    senders.push_back(1);

    // Grow the classes of the host and port 1 together behind held credits
    for (int p = 0; p < NUM_PORTS; p++) env.dll[p].tx.hold_class[CLASS_P] = 1'b1;
    start_counting();
    grow(senders);
    stall_free = report_stall(senders, grown);
    note($sformatf("%0d posted classes above their minimum at the stall", grown));

    // Drain in both directions, then trickle from both ports in the same cycles
    release_partners(stall_free);
    trickle(senders);
    end_watch();
    counting = 1'b0;

    // Report what each class kept
    final_free = pool_free();
    for (int p = 0; p < NUM_PORTS; p++)
      note($sformatf("port %0d posted: %0d data credits, %0d pool lines", p,
                     outstanding(p, CLASS_P), pool_taken(p, CLASS_P)));
    $display("MEASURED %s: pool_free %0d at idle, %0d lines past %0d in the cycle it reached the mark, %0d classes grown at the stall",
             name, final_free, overshoot, POOL_HIGH, grown);

    // Check the per-cycle rule at every port. The cycle that reaches the high mark is checked
    // against its own bound in the watch.
    check(late_lines == 0, $sformatf("%0d lines given back while the pool was not low",
                                     late_lines));
    check(low_growth == 0, $sformatf("posted classes grew by %0d lines while the pool was low",
                                     low_growth));
    if (watch_low)
      foreach (senders[i])
        check(pool_taken(senders[i], CLASS_P) == 0, $sformatf(
              "port %0d posted keeps %0d pool lines at idle with the pool low at %0d free lines",
              senders[i], pool_taken(senders[i], CLASS_P), final_free));
    check_idle_classes();
    check_buffer(1'b1, "after the give-back");
  endtask
endclass

class qps_pool_registry;
  static function qps_test create(string name);
    // The accelerator pool cannot run low behind 256-byte writes
    if (BUILD_NAME != "storage" && name == "pool_give_back_burst") return null;
    case (name)
      "pool_give_back": begin
        qps_test_pool_give_back selected = new();
        return selected;
      end
      "pool_give_back_burst": begin
        qps_test_pool_give_back selected = new("pool_give_back_burst", 256);
        return selected;
      end
      "pool_give_back_ports": begin
        qps_test_pool_give_back_ports selected = new();
        return selected;
      end
      default: return null;
    endcase
  endfunction
endclass
