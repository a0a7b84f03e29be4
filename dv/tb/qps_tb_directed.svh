// Directed tests and target figures

typedef class qps_directed_test;
typedef class qps_contain_registry;
typedef class qps_regs_registry;

// Port events go to the environment first, then to the test
class qps_directed_listener extends qps_port_listener;
  qps_env env;
  qps_directed_test test;

  function new(qps_env env, qps_directed_test test);
    this.env  = env;
    this.test = test;
  endfunction

  virtual function void rx_started(int port, qps_rx_item item);
    env.rx_started(port, item);
  endfunction

  virtual function void rx_finished(int port, qps_rx_item item);
    env.rx_finished(port, item);
  endfunction

  virtual function void tx_delivered(int port, qps_tlp tlp);
    env.tx_delivered(port, tlp);
    test.on_delivered(port, tlp);
  endfunction

  virtual function void link_changed(int port, bit up);
    env.link_changed(port, up);
    test.on_link(port, up);
  endfunction
endclass

// Common hooks and checks of the directed tests
virtual class qps_directed_test extends qps_test;
  qps_directed_listener listener;
  int delivered[NUM_PORTS];
  longint link_up_cycle[NUM_PORTS];
  bit [15:0] local_requester;
  bit [7:0] local_tag;

  function new(string name);
    super.new(name);
    local_requester = make_id(0, 3, 0);
    local_tag = 8'h00;
  endfunction

  virtual function void setup();
    listener = new(env, this);
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.dll[p].listener = listener;
      link_up_cycle[p] = -1;
    end
    prepare();
  endfunction

  // Port model settings that must be in place before the links train
  virtual function void prepare();
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    delivered[port]++;
  endfunction

  virtual function void on_link(int port, bit up);
    if (up) link_up_cycle[port] = qps_report::cycle;
  endfunction

  function bit [15:0] root();
    return qps_address_map::root_id();
  endfunction

  function bit [15:0] device(int port);
    return qps_address_map::device_id(port);
  endfunction

  function bit [15:0] upstream_bridge();
    return make_id(qps_address_map::primary_bus, 0, 0);
  endfunction

  function bit [15:0] downstream_bridge(int port);
    return make_id(qps_address_map::internal_bus, port - 1, 0);
  endfunction

  function void check(bit condition, string text);
    qps_report::check(condition, {name, ": ", text});
  endfunction

  function void note(string text);
    qps_report::info({name, ": ", text});
  endfunction

  // Wait until the model expects nothing more and every port model is idle
  task settle(int limit = 50000, int idle_cycles = 100);
    int waited = 0;
    while (waited < limit && !(env.quiet() && env.sb.outstanding() == 0)) begin
      env.wait_cycles(1);
      waited++;
    end
    check(waited < limit, $sformatf(
          "traffic still running after %0d cycles, %0d deliveries expected",
          limit,
          env.sb.outstanding()
          ));
    env.wait_cycles(idle_cycles);
  endtask

  task read_expect(int port, int offset, bit [31:0] mask, bit [31:0] expected, string what);
    bit [31:0] value;
    read_bridge(port, offset, value);
    check((value & mask) == (expected & mask), $sformatf(
          "%s of port %0d reads %08h, expected %08h under mask %08h",
          what,
          port,
          value,
          expected & mask,
          mask
          ));
  endtask

  task wait_link(int port, bit up, int limit = 20000);
    int waited = 0;
    while (env.dll[port].link_up != up && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    check(env.dll[port].link_up == up, $sformatf(
          "port %0d link still %s after %0d cycles", port, up ? "down" : "up", limit));
  endtask

  // Free plus allocated lines is 1,024 in every read, and nothing is allocated at idle
  task check_buffer(bit idle, string when);
    bit [31:0] value;
    int free_lines;
    int allocated;
    read_bridge(0, REG_BUF_STATUS, value);
    free_lines = int'(value[10:0]);
    allocated  = int'(value[26:16]);
    note($sformatf("buffer %s: %0d lines free, %0d allocated", when, free_lines, allocated));
    check(free_lines + allocated == 1024, $sformatf(
          "buffer %s: %0d free plus %0d allocated lines is not 1024", when, free_lines, allocated));
    if (idle)
      check(allocated == 0, $sformatf(
            "buffer %s: %0d lines still allocated at idle", when, allocated));
  endtask

  // Configuration request of our own, for several in flight at once
  function qps_tlp local_cfg(bit type1, bit write, bit [15:0] dest, int offset, bit [3:0] be,
                             bit [31:0] data);
    qps_tlp tlp = new_cfg(type1, write, dest, offset, be, data, local_requester, local_tag);
    local_tag++;
    return tlp;
  endfunction

  // Expected deliveries that none of the alternatives places on the given port
  function int pending_elsewhere(int port);
    int count = 0;
    foreach (env.sb.pending[i]) begin
      qps_expect item = env.sb.pending[i];
      bit touches = 1'b0;
      if (item.can_vanish()) continue;
      foreach (item.alts[a]) if (item.alts[a].port == port) touches = 1'b1;
      if (!touches) count++;
    end
    return count;
  endfunction

  function qps_tlp atomic(bit [4:0] kind, bit [63:0] address, int bytes, bit [15:0] requester,
                          bit [7:0] tag);
    qps_tlp tlp = new_mem_write(address, bytes, requester);
    tlp.ftype = kind;
    tlp.tag   = tag;
    return tlp;
  endfunction
endclass

// Upstream egress throughput with four drives answering 4 KB reads
class qps_test_throughput extends qps_directed_test;
  localparam int WINDOW = 20000;
  localparam int READS_PER_DRIVE = 8;
  localparam int READ_BYTES = 4096;
  localparam int COMPLETION_BYTES = 512;

  int slow_port;
  bit [15:0] reader;
  bit running;
  int remaining[int];
  int next_page[NUM_PORTS];
  longint first_sop;
  longint window_start;
  longint window_end;
  longint window_bytes;
  int window_tlps;
  int gap_tlps;
  int gap_cycles;
  int reads_done;

  function new(string name, int slow_port = 0);
    super.new(name);
    this.slow_port = slow_port;
    reader = make_id(0, 0, 1);
    first_sop = -1;
    window_start = -1;
    window_end = -1;
  endfunction

  virtual function void prepare();
    // A root port without peer-to-peer traffic advertises infinite completion credits
    env.dll[0].tx.init_h[CLASS_CPL] = 0;
    env.dll[0].tx.init_d[CLASS_CPL] = 0;
    if (slow_port != 0) env.dll[slow_port].speed = 1;
  endfunction

  function void issue_read(int port, int slot);
    bit [ 7:0] tag = 8'(32 * (port - 1) + slot);
    bit [63:0] address = address_in(port, 1'b1, READ_BYTES * (next_page[port] % 4096));
    next_page[port]++;
    remaining[tag] = READ_BYTES;
    void'(env.send(0, new_mem_read(address, READ_BYTES, reader, tag)));
  endfunction

  // A drive answers a read at once with 512-byte completions
  function void answer_read(int port, qps_tlp read);
    int total = read.request_byte_count();
    bit [15:0] completer = device(port);
    // The Gen1 drive sends faster than its negotiated rate but well below line rate
    int gap = (port == slow_port) ? 80 : 0;
    for (int offset = 0; offset < total; offset += COMPLETION_BYTES) begin
      bit [6:0] lower = 7'(read.address + 64'(offset));
      int dwords = COMPLETION_BYTES / 4;
      qps_tlp cpl = new_completion(read, completer, CPL_SC, total - offset, lower, dwords);
      cpl.fill_payload(dwords);
      void'(env.send(port, cpl, gap));
    end
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (port != 0 && tlp.is_mem_read() && tlp.requester_id == reader) answer_read(port, tlp);
    if (port != 0) return;
    if (window_start >= 0 && qps_report::cycle >= window_start && qps_report::cycle < window_end)
    begin
      window_bytes += tlp.raw.size();
      window_tlps++;
    end
    if (tlp.is_cpl() && tlp.requester_id == reader && remaining.exists(int'(tlp.tag))) begin
      int tag = int'(tlp.tag);
      remaining[tag] -= tlp.payload.size();
      if (remaining[tag] <= 0) begin
        remaining.delete(tag);
        reads_done++;
        if (running) issue_read(1 + tag / 32, tag % 32);
      end
    end
  endfunction

  // Watch the upstream egress for the first completion and for gaps inside TLPs
  task watch_upstream();
    bit inside_tlp = 1'b0;
    bit gapped = 1'b0;
    int tlp_beats = 0;
    longint tlp_start = 0;
    bit [15:0] tlp_source = 16'h0;
    forever begin
      bit valid;
      bit sop;
      bit eop;
      bit ready;
      bit [7:0] fmt_type;
      @(ctrl.cb);
      valid = (vifs[0].cb.tx_valid === 1'b1);
      sop = (vifs[0].cb.tx_sop === 1'b1);
      eop = (vifs[0].cb.tx_eop === 1'b1);
      ready = (vifs[0].tx_ready === 1'b1);
      fmt_type = vifs[0].cb.tx_data[7:0];
      if (inside_tlp && !valid && running) begin
        gap_cycles++;
        if (!gapped) begin
          gap_tlps++;
          if (gap_tlps <= 3)
            note($sformatf(
                 "transmit valid low at cycle %0d after %0d beats of a TLP started at cycle %0d by completer %04h",
                 qps_report::cycle,
                 tlp_beats,
                 tlp_start,
                 tlp_source
                 ));
        end
        gapped = 1'b1;
      end
      if (valid && ready) begin
        tlp_beats++;
        if (sop) begin
          inside_tlp = !eop;
          gapped = 1'b0;
          tlp_beats = 1;
          tlp_start = qps_report::cycle;
          tlp_source = {vifs[0].cb.tx_data[39:32], vifs[0].cb.tx_data[47:40]};
          if (first_sop < 0 && fmt_type[4:0] == TYPE_CPL) first_sop = qps_report::cycle;
        end else if (eop) inside_tlp = 1'b0;
      end
    end
  endtask

  // Work done before the reads start, and how the figure is labelled
  virtual task before_reads();
  endtask

  virtual function string condition();
    return (slow_port != 0) ? $sformatf(" with port %0d at Gen1", slow_port) : "";
  endfunction

  virtual task body();
    real rate;
    int waited = 0;
    configure();
    for (int p = 1; p < NUM_PORTS; p++) env.endpoint[p].auto_complete = 1'b0;
    before_reads();

    // Start the reads and wait for the first completion at the upstream port
    fork
      watch_upstream();
    join_none
    running = 1'b1;
    note($sformatf("%0d reads of %0d bytes outstanding per drive", READS_PER_DRIVE, READ_BYTES));
    for (int p = 1; p < NUM_PORTS; p++)
      for (int slot = 0; slot < READS_PER_DRIVE; slot++) issue_read(p, slot);
    while (first_sop < 0 && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(first_sop >= 0, "no completion reached the upstream port");
    if (first_sop < 0) begin
      running = 1'b0;
      return;
    end

    // Count TLP bytes over the window
    window_start = first_sop + 1000;
    window_end   = window_start + WINDOW;
    note($sformatf(
         "first completion sop at cycle %0d, window %0d to %0d", first_sop, window_start, window_end
         ));
    while (qps_report::cycle < window_end) begin
      env.wait_cycles(2000);
      note($sformatf("%0d reads done, %0d bytes in the window so far", reads_done, window_bytes));
    end
    running = 1'b0;

    rate = real'(window_bytes) / real'(WINDOW);
    $display("MEASURED throughput%s %.1f bytes/cycle over %0d cycles (target at least 48)",
             condition(), rate, WINDOW);
    check(rate >= 48.0, $sformatf(
          "upstream egress carried %.1f bytes/cycle, target at least 48", rate));
    note($sformatf(
         "%0d TLPs in the window, %0d TLPs with transmit valid low between sop and eop (%0d cycles)",
         window_tlps,
         gap_tlps,
         gap_cycles
         ));
    check(gap_tlps == 0, $sformatf(
          "%0d TLPs from drives at least at their negotiated rate left the upstream port with gaps",
          gap_tlps
          ));
  endtask
endclass

// Upstream posted credits take the shared pool, give part of it back, then the reads run
class qps_test_throughput_pool_drained extends qps_test_throughput;
  // Credit rules of the storage build, from the interface specification (Credits and buffer)
  localparam int POOL_LINES = 28;
  localparam int POOL_LOW = 8;
  localparam int POOL_HIGH = 24;
  localparam int STEP = 4;
  localparam int WRITE_BYTES = 256;
  localparam int DRIVE_POSTED_CREDITS = 64;
  localparam int STUCK_CYCLES = 600;

  bit counting;
  int delivered_credits;
  int peak_allowance;
  int idle_allowance;
  int peak_allocated;

  function new();
    super.new("throughput_pool_drained");
  endfunction

  // Drives take only a few posted writes before they hold their credits
  virtual function void prepare();
    super.prepare();
    for (int p = 1; p < NUM_PORTS; p++) env.dll[p].tx.init_d[CLASS_P] = DRIVE_POSTED_CREDITS;
  endfunction

  virtual function string condition();
    return " with the pool drained";
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (counting && port != 0 && tlp.is_mem_write() && tlp.requester_id == root())
      delivered_credits += tlp.data_credits();
  endfunction

  // Data credits of the class: outstanding at the partner plus those held in the switch
  function int allowance(int start_consumed);
    qps_dll_rx rx = env.dll[0].rx;
    int outstanding = (rx.adv_d[CLASS_P] - rx.consumed_d[CLASS_P]) & 12'hfff;
    int received = (rx.consumed_d[CLASS_P] - start_consumed) & 12'hfff;
    return outstanding + received - delivered_credits;
  endfunction

  function int lines_allocated(bit [31:0] value);
    return int'(value[26:16]);
  endfunction

  // Feed writes while they fit, until none has fit for a while
  task grow();
    qps_dll_rx rx = env.dll[0].rx;
    int minimum = initial_data_credits(0, CLASS_P);
    int start_consumed = rx.consumed_d[CLASS_P];
    int quiet = 0;
    int sent = 0;
    int write_credits = WRITE_BYTES / 16;
    int held_writes;
    bit [31:0] value;
    note($sformatf("drives hold their credits, port 0 sends %0d-byte writes while they fit",
                   WRITE_BYTES));
    for (int p = 1; p < NUM_PORTS; p++) env.dll[p].tx.hold_returns = 1'b1;
    counting = 1'b1;
    delivered_credits = 0;
    peak_allowance = 0;
    while (quiet < STUCK_CYCLES) begin
      bit [63:0] address = address_in(1 + sent % NUM_DOWN, 1'b0, WRITE_BYTES * (sent / NUM_DOWN));
      qps_tlp write = new_mem_write(address, WRITE_BYTES, root());
      if (rx.pending.size() == 0 && rx.current == null && rx.fits(rx.usable_h, rx.usable_d, write))
      begin
        void'(send(0, write));
        sent++;
        quiet = 0;
      end else begin
        quiet++;
      end
      env.wait_cycles(1);
      if (allowance(start_consumed) > peak_allowance) peak_allowance = allowance(start_consumed);
      if (sent % 16 == 0 && quiet == 1)
        note($sformatf("%0d writes sent, posted data credits of the class %0d",
                       sent, allowance(start_consumed)));
    end
    note($sformatf("%0d writes sent, %0d data credits delivered to the drives, none fits now",
                   sent, delivered_credits));

    // The class grew into the pool, within the pool
    read_bridge(0, REG_BUF_STATUS, value);
    peak_allocated = lines_allocated(value);
    $display("MEASURED upstream posted data credits grew to %0d (minimum %0d, pool of %0d lines), %0d lines allocated",
             peak_allowance, minimum, POOL_LINES, peak_allocated);
    check(peak_allowance > minimum, $sformatf(
          "upstream posted data credits reached %0d, never above the minimum of %0d",
          peak_allowance, minimum));

    // Check that the class grew until the pool ran low
    check(peak_allowance >= minimum + STEP * (POOL_LINES - POOL_LOW + 1), $sformatf(
          "upstream posted data credits reached %0d, short of the %0d at which the pool runs low",
          peak_allowance, minimum + STEP * (POOL_LINES - POOL_LOW + 1)));
    check(peak_allowance <= minimum + STEP * POOL_LINES, $sformatf(
          "upstream posted data credits reached %0d, beyond the minimum plus the pool (%0d)",
          peak_allowance, minimum + STEP * POOL_LINES));
    check(peak_allowance <= maximum_data_credits(0, CLASS_P), $sformatf(
          "upstream posted data credits reached %0d, beyond the maximum of %0d",
          peak_allowance, maximum_data_credits(0, CLASS_P)));

    // Check that the held writes exceed the minimum and fill their lines
    held_writes = sent - delivered_credits / write_credits;
    note($sformatf("%0d writes held in the switch, %0d lines allocated", held_writes, peak_allocated));
    check(held_writes * write_credits > minimum, $sformatf(
          "%0d writes of %0d data credits held, not above the minimum of %0d",
          held_writes, write_credits, minimum));
    check(peak_allocated >= held_writes * write_credits / STEP &&
          peak_allocated <= held_writes * (write_credits / STEP + 1), $sformatf(
          "%0d lines allocated for %0d held writes, expected %0d to %0d",
          peak_allocated, held_writes, held_writes * write_credits / STEP,
          held_writes * (write_credits / STEP + 1)));

    // Release the drives; the returns shrink the class while the pool is low
    note("drives return their credits");
    for (int p = 1; p < NUM_PORTS; p++) env.dll[p].tx.hold_returns = 1'b0;
    settle();
    counting = 1'b0;
    idle_allowance = (rx.adv_d[CLASS_P] - rx.consumed_d[CLASS_P]) & 12'hfff;
    $display("MEASURED upstream posted data credits shrank from %0d to %0d at idle (minimum %0d)",
             peak_allowance, idle_allowance, minimum);
    check(idle_allowance >= minimum, $sformatf(
          "upstream posted data credits at idle %0d, below the minimum of %0d",
          idle_allowance, minimum));

    // Check that lines went back until the pool held its high mark, and no further
    check(idle_allowance <= peak_allowance - STEP * (POOL_HIGH - POOL_LOW + 1), $sformatf(
          "upstream posted data credits at idle %0d, not %0d below the peak of %0d",
          idle_allowance, STEP * (POOL_HIGH - POOL_LOW + 1), peak_allowance));
    check(idle_allowance >= minimum + STEP * (POOL_LINES - POOL_HIGH), $sformatf(
          "upstream posted data credits at idle %0d, below the %0d kept once the pool holds %0d lines",
          idle_allowance, minimum + STEP * (POOL_LINES - POOL_HIGH), POOL_HIGH));
    check_buffer(1'b1, "after the posted writes");
  endtask

  virtual task before_reads();
    grow();
  endtask
endclass

// Idle cut-through latency on every port pair
class qps_test_latency extends qps_directed_test;
  int worst[NUM_PORTS][NUM_PORTS];
  int worst_long_write;
  bit watch_done;
  int watch_latency;
  int watch_source;
  int watch_target;

  function new();
    super.new("latency");
    worst_long_write = -1;
  endfunction

  // Edges from the sop beat the switch samples to the first sampled transmit sop
  task watch();
    int edges = 0;
    int sop_edge = -1;
    watch_latency = -1;
    while (!watch_done && edges < 3000) begin
      @(ctrl.cb);
      edges++;
      if (sop_edge < 0 && vifs[watch_source].rx_valid === 1'b1 &&
          vifs[watch_source].rx_sop === 1'b1)
        sop_edge = edges;
      if (sop_edge >= 0 && vifs[watch_target].cb.tx_valid === 1'b1 &&
          vifs[watch_target].cb.tx_sop === 1'b1) begin
        watch_latency = edges - sop_edge;
        watch_done = 1'b1;
      end
    end
    watch_done = 1'b1;
  endtask

  function qps_tlp shape(int source, int target, int which);
    bit [15:0] requester = (source == 0) ? root() : device(source);
    bit [15:0] completion_target = (target == 0) ? root() : device(target);
    bit [63:0] wide;
    bit [63:0] narrow;
    qps_tlp tlp;
    if (target == 0) begin
      wide   = qps_address_map::host_address(8);
      narrow = 64'h0000_0000_1000_0000;
    end else begin
      wide   = address_in(target, 1'b1, 8192);
      narrow = address_in(target, 1'b0, 8192);
    end
    case (which)
      0: begin
        tlp = new_mem_write(wide, 512, requester, 1'b1);
        tlp.td = 1'b1;
        tlp.digest = $urandom();
      end
      1: tlp = new_mem_write(narrow, 4, requester);
      2: begin
        tlp = new_mem_read(wide, 64, requester, 8'h21, 1'b1);
        tlp.td = 1'b1;
        tlp.digest = $urandom();
      end
      3: tlp = new_mem_write(narrow, 256, requester);
      default: begin
        qps_tlp request = new_mem_read(narrow, 512, completion_target, 8'h22);
        tlp = new_completion(request, requester, CPL_SC, 512, 7'h0, 128);
        tlp.fill_payload(128);
        tlp.td = 1'b1;
        tlp.digest = $urandom();
      end
    endcase
    return tlp;
  endfunction

  task measure(int source, int target, int which);
    qps_tlp tlp = shape(source, target, which);
    watch_source = source;
    watch_target = target;
    watch_done   = 1'b0;
    fork
      watch();
    join_none
    void'(send(source, tlp));
    while (!watch_done) env.wait_cycles(1);
    check(watch_latency >= 0, $sformatf(
          "port %0d to port %0d: %s never left", source, target, tlp.sprint()));
    check(watch_latency <= 32, $sformatf(
          "port %0d to port %0d: %s took %0d cycles, target at most 32",
          source,
          target,
          tlp.sprint(),
          watch_latency
          ));
    if (watch_latency > worst[source][target]) worst[source][target] = watch_latency;
    if (which == 0 && source != 0 && target == 0 && watch_latency > worst_long_write)
      worst_long_write = watch_latency;
    settle(20000, 64);
  endtask

  virtual task body();
    int overall = 0;
    configure();
    for (int s = 0; s < NUM_PORTS; s++) for (int t = 0; t < NUM_PORTS; t++) worst[s][t] = -1;

    for (int source = 0; source < NUM_PORTS; source++)
      for (int target = 0; target < NUM_PORTS; target++) begin
        if (source == target || (source != 0 && target != 0 && !PEER_TO_PEER)) continue;
        note($sformatf("port %0d to port %0d", source, target));
        for (int which = 0; which < 5; which++) repeat (2) measure(source, target, which);
        $display("MEASURED latency port %0d to port %0d worst %0d cycles (target at most 32)",
                 source, target, worst[source][target]);
        if (worst[source][target] > overall) overall = worst[source][target];
      end
    $display(
        "MEASURED latency x%0d to x8, 512-byte write with 4-dword header and digest, worst %0d cycles (target at most 32)",
        DOWN_LANES, worst_long_write);
    $display("MEASURED latency all pairs worst %0d cycles (target at most 32)", overall);
  endtask
endclass

// Single-beat TLPs back to back, with partner credits for only a few at a time
class qps_test_back_to_back extends qps_directed_test;
  int tight_port;
  int open_port;
  bit [7:0] tag;
  int egress_sops;
  longint first_egress_sop;
  longint last_egress_sop;
  bit counting;

  function new();
    super.new("back_to_back");
    tag = 8'h00;
    first_egress_sop = -1;
  endfunction

  virtual function void prepare();
    tight_port = 1;
    open_port = NUM_DOWN;
    env.dll[tight_port].tx.init_h[CLASS_P] = 2;
    env.dll[tight_port].tx.init_d[CLASS_P] = 4;
    env.dll[tight_port].tx.init_h[CLASS_NP] = 2;
    env.dll[tight_port].tx.init_d[CLASS_NP] = 2;
    env.dll[0].tx.init_h[CLASS_P] = 4;
    env.dll[0].tx.init_d[CLASS_P] = 8;
  endfunction

  // A TLP of one beat on both sides: at most 32 bytes with header
  function qps_tlp single(int source, int target, int index);
    bit [15:0] requester = (source == 0) ? root() : device(source);
    bit [63:0] target_id = {8'(qps_address_map::secondary_bus(target)), 56'h0};
    bit [63:0] narrow;
    bit [63:0] wide;
    qps_tlp tlp;
    if (target == 0) begin
      narrow = 64'h0000_0000_1000_0000 + 64'(64 * index);
      wide   = qps_address_map::host_address(index % 64);
    end else begin
      narrow = address_in(target, 1'b0, 64 * index);
      wide   = address_in(target, 1'b1, 64 * index);
    end
    tag++;
    case (index % 4)
      0: tlp = new_mem_write(narrow, 4 * $urandom_range(5, 1), requester);
      1: tlp = new_mem_write(wide, 4 * $urandom_range(4, 1), requester, 1'b1);
      2: tlp = new_mem_read(narrow, 4 * $urandom_range(4, 1), requester, tag);
      default: begin
        if (source == 0) tlp = new_message(MSG_BY_ID, MSG_VENDOR_1, requester, target_id);
        else tlp = new_message(MSG_TO_RC, MSG_PM_PME, requester);
      end
    endcase
    return tlp;
  endfunction

  task count_egress(int port);
    forever begin
      @(ctrl.cb);
      if (counting && vifs[port].cb.tx_valid === 1'b1 && vifs[port].tx_ready === 1'b1 &&
          vifs[port].cb.tx_sop === 1'b1) begin
        if (first_egress_sop < 0) first_egress_sop = qps_report::cycle;
        last_egress_sop = qps_report::cycle;
        egress_sops++;
      end
    end
  endtask

  virtual task body();
    configure();

    // Root complex to the port with two posted and two non-posted credits
    note($sformatf("120 single-beat TLPs to port %0d with tight partner credits", tight_port));
    for (int i = 0; i < 120; i++) void'(send(0, single(0, tight_port, i)));
    settle();

    // Root complex to a port with ordinary credits, counting the egress rate
    note($sformatf("96 single-beat writes to port %0d", open_port));
    fork
      count_egress(open_port);
    join_none
    counting = 1'b1;
    for (int i = 0; i < 96; i++) void'(send(0, single(0, open_port, 4 * i)));
    settle();
    counting = 1'b0;
    note($sformatf(
         "%0d TLPs left port %0d between cycles %0d and %0d",
         egress_sops,
         open_port,
         first_egress_sop,
         last_egress_sop
         ));
    check(egress_sops == 96, $sformatf("%0d of 96 writes left port %0d", egress_sops, open_port));

    // Every drive to the root complex, whose posted credits cover four TLPs
    note("single-beat TLPs from every drive to port 0");
    for (int i = 0; i < 40; i++)
      for (int p = 1; p < NUM_PORTS; p++) void'(send(p, single(p, 0, i)));
    settle();

    // Everything at once
    note("single-beat TLPs on every path at once");
    for (int i = 0; i < 40; i++) begin
      for (int p = 1; p < NUM_PORTS; p++) begin
        void'(send(p, single(p, 0, i + 1)));
        void'(send(0, single(0, p, i)));
      end
    end
    settle();
  endtask
endclass

// Broadcasts with one downstream slot empty
class qps_test_broadcast_slot_empty extends qps_directed_test;
  int empty_port;
  int broadcasts[NUM_PORTS];
  bit [7:0] next_tag;

  function new();
    super.new("broadcast_slot_empty");
  endfunction

  virtual function void prepare();
    empty_port = NUM_DOWN;
    env.dll[empty_port].enable_link = 1'b0;
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (tlp.is_msg() && tlp.msg_routing() == MSG_BCAST) broadcasts[port]++;
  endfunction

  // Every broadcast differs in its tag, so the scoreboard cannot pair it with another
  function qps_tlp broadcast(int index);
    qps_tlp tlp;
    case (index % 3)
      0: tlp = new_message(MSG_BCAST, MSG_PME_TURN_OFF, root());
      1: tlp = new_message(MSG_BCAST, MSG_VENDOR_1, root(), 64'h0000_1234_0000_0000);
      default: tlp = new_message(MSG_BCAST, MSG_VENDOR_1, root(), 64'h0000_1234_0000_0000, 2);
    endcase
    tlp.tag = next_tag;
    next_tag++;
    return tlp;
  endfunction

  // No record, error or drop count at a port
  task expect_no_record(int port, string when);
    bit [31:0] info;
    bit [31:0] header[2];
    read_bridge(port, REG_LOG_INFO, info);
    if (info[0]) begin
      read_bridge(port, REG_LOG_HDR0, header[0]);
      read_bridge(port, REG_LOG_HDR0 + 4, header[1]);
      note($sformatf(
           "port %0d log head %s: reason %0d, source port %0d, header %08h %08h",
           port,
           when,
           info[7:4],
           info[10:8],
           header[0],
           header[1]
           ));
    end
    read_expect(port, REG_REASON_COUNT0 + 4 * REASON_PORT_CLOSED, 32'hffff_ffff, 0, {
                "PORT_CLOSED count ", when});
    read_expect(port, REG_LOG_CTL, 32'h7, 0, {"log record count ", when});
    read_expect(port, REG_LOG_FULL_DROPS, 32'hffff_ffff, 0, {"log full drops ", when});
    read_expect(port, REG_ERR_STS, 32'hff, 0, {"error status ", when});
  endtask

  virtual task body();
    int sent = 0;
    int earlier  [NUM_PORTS];
    configure();

    // Broadcasts skip the empty slot
    note($sformatf("24 broadcasts with port %0d empty", empty_port));
    for (int i = 0; i < 24; i++) begin
      void'(send(0, broadcast(i)));
      sent++;
    end
    settle();
    for (int p = 1; p < NUM_PORTS; p++)
      check(broadcasts[p] == ((p == empty_port) ? 0 : sent), $sformatf(
            "port %0d received %0d of %0d broadcasts", p, broadcasts[p], sent));
    expect_no_record(empty_port, "after broadcasts to the empty slot");

    // A broadcast queued at a port that closes is discarded without a record
    note("broadcast queued at port 1 while its link is disabled");
    earlier = broadcasts;
    env.dll[1].tx.stall = 1'b1;
    void'(send(0, broadcast(0)));
    sent++;
    env.wait_cycles(200);
    write_bridge(1, REG_LINK_CONTROL, 32'h0000_0010, 4'h1);
    wait_link(1, 1'b0);
    env.dll[1].tx.stall = 1'b0;
    env.wait_cycles(200);
    write_bridge(1, REG_LINK_CONTROL, 32'h0, 4'h1);
    wait_link(1, 1'b1);
    settle();
    check(broadcasts[1] == earlier[1], $sformatf("port 1 received a broadcast it had discarded"));
    for (int p = 2; p < NUM_PORTS; p++)
      check(broadcasts[p] == ((p == empty_port) ? 0 : earlier[p] + 1), $sformatf(
            "port %0d received %0d broadcasts, expected %0d", p, broadcasts[p], earlier[p] + 1));
    expect_no_record(1, "after a broadcast discarded at close");

    // Broadcasts reach the reopened port again
    earlier = broadcasts;
    for (int i = 0; i < 6; i++) void'(send(0, broadcast(i)));
    settle();
    check(broadcasts[1] == earlier[1] + 6, $sformatf(
          "port 1 received %0d of 6 broadcasts after reopening", broadcasts[1] - earlier[1]));
    expect_no_record(empty_port, "at the end");
  endtask
endclass

// Header-only TLPs with a digest on every path
class qps_test_digest_header_only extends qps_directed_test;
  function new();
    super.new("digest_header_only");
  endfunction

  function qps_tlp with_digest(qps_tlp tlp);
    tlp.td = 1'b1;
    tlp.digest = $urandom();
    return tlp;
  endfunction

  virtual task body();
    bit [15:0] scanner = make_id(0, 2, 0);
    configure();
    for (int port = 1; port < NUM_PORTS; port++) begin
      bit [63:0] drive_id = {8'(qps_address_map::secondary_bus(port)), 56'h0};
      bit [15:0] drive_zero = make_id(qps_address_map::secondary_bus(port), 0, 0);
      bit [63:0] host = qps_address_map::host_address(port);
      bit [63:0] hole = qps_address_map::memory_limit(port) + 64'h1001;
      bit [63:0] own = address_in(port, 1'b0, 64);
      qps_tlp request;
      note($sformatf("header-only TLPs with a digest between port 0 and port %0d", port));

      // Root complex to the drive
      void'(send(0, with_digest(new_mem_read(address_in(port, 1'b0, 256), 16, root(), 8'h01))));
      void'(send(0, with_digest(new_mem_read(address_in(port, 1'b1, 512), 64, root(), 8'h02))));
      request = new_mem_read(address_in(port, 1'b0, 0), 4, device(port), 8'h03);
      void'(send(0, with_digest(new_completion(request, root(), CPL_UR, 4, 7'h0, 0))));
      void'(send(0, with_digest(new_message(MSG_BY_ID, MSG_VENDOR_1, root(), drive_id))));
      void'(send(0, with_digest(new_cfg(1'b1, 1'b0, drive_zero, 0, 4'hf, 0, scanner, 8'(port)))));

      // Drive to the root complex
      void'(send(port, with_digest(new_mem_read(host, 32, device(port), 8'h04))));
      void'(send(port, with_digest(new_message(MSG_TO_RC, MSG_PM_PME, device(port)))));
      void'(send(port, with_digest(new_message(MSG_BY_ID, MSG_VENDOR_1, device(port), 64'h0))));
      request = new_mem_read(host, 4, root(), 8'h05);
      void'(send(port, with_digest(new_completion(request, device(port), CPL_CA, 4, 7'h0, 0))));

      // Requests the switch answers
      void'(send(0, with_digest(new_mem_read(hole, 8, root(), 8'h06))));
      void'(send(port, with_digest(new_mem_read(own, 8, device(port), 8'h07))));
      settle();
    end

    // Peer header-only TLPs
    if (PEER_TO_PEER) begin
      note("header-only TLPs with a digest between the downstream ports");
      for (int port = 1; port < NUM_PORTS; port++) begin
        int peer = (port % NUM_DOWN) + 1;
        bit [63:0] peer_id = {8'(qps_address_map::secondary_bus(peer)), 56'h0};
        bit [63:0] peer_memory = address_in(peer, 1'b1, 128);
        void'(send(port, with_digest(new_mem_read(peer_memory, 16, device(port), 8'h08))));
        void'(send(port, with_digest(new_message(MSG_BY_ID, MSG_VENDOR_1, device(port), peer_id))));
      end
      settle();
    end
  endtask
endclass

// Completions of configuration reads and MSI writes, which carry inline data
class qps_test_config_read_data extends qps_directed_test;
  bit [7:0] order[$];
  int msi_writes;

  function new();
    super.new("config_read_data");
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (port != 0) return;
    if (tlp.is_cpl() && tlp.requester_id == local_requester) order.push_back(tlp.tag);
    if (tlp.is_mem_write() && tlp.address == 64'hfee0_1000 && tlp.payload.size() == 4 &&
        tlp.payload[0] == 8'h21 && tlp.payload[1] == 8'h43)
      msi_writes++;
  endfunction

  // Identification registers whose values the specification fixes
  task read_identity(int port);
    bit down = (port != 0);
    read_expect(port, 12'h000, 32'hffff_ffff, down ? 32'h5101_0000 : 32'h5100_0000, "IDs");
    read_expect(port, 12'h008, 32'hffff_ffff, 32'h0604_0000, "class code");
    read_expect(port, 12'h00c, 32'h00ff_0000, 32'h0001_0000, "header type");
    read_expect(port, 12'h034, 32'hffff_ffff, 32'h0000_0040, "capabilities pointer");
    read_expect(port, 12'h100, 32'hffff_ffff, 32'h0001_000b, "QPS_VSEC_CAP");
    read_expect(port, 12'h104, 32'hffff_ffff, 32'h0881_0051, "QPS_VSEC_HDR");
    read_expect(port, 12'h14c, 32'h0000_ffff, 32'd64, "QPS_RX_GAP_LIMIT");
    read_expect(port, 12'h150, 32'h0000_0177, {
                23'h0, PEER_TO_PEER, 1'b0, 3'(NUM_DOWN), 1'b0, 3'(port)}, "QPS_PORT_INFO");
    if (down)
      read_expect(port, REG_BUS, 32'h00ff_ffff, {
                  8'h0,
                  8'(qps_address_map::subordinate_bus(port)),
                  8'(qps_address_map::secondary_bus(port)),
                  8'(qps_address_map::internal_bus)
                  }, "bus numbers");
    else
      read_expect(port, REG_BUS, 32'h00ff_ffff, {
                  8'h0,
                  8'(qps_address_map::last_bus()),
                  8'(qps_address_map::internal_bus),
                  8'(qps_address_map::primary_bus)
                  }, "bus numbers");
  endtask

  // Each bridge logged UNSUPPORTED with its Device Status bits, then clear them
  task check_unsupported(string when);
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [31:0] errors;
      bit [31:0] control;
      string summary;
      read_bridge(p, REG_ERR_STS, errors);
      read_bridge(p, REG_DEVICE_CONTROL, control);
      summary = $sformatf("port %0d after %s: QPS_ERR_STS %08h, Device Status %04h", p, when,
                          errors, control[31:16]);
      note(summary);
      check(errors[KIND_UNSUPPORTED] && control[19] && control[17], summary);
      write_bridge(p, REG_ERR_STS, 32'h0000_00ff);
      write_bridge(p, REG_DEVICE_CONTROL, 32'h000f_0000, 4'b1100);
    end
  endtask

  task link_cycle(int port);
    write_bridge(port, REG_LINK_CONTROL, 32'h0000_0010, 4'h1);
    wait_link(port, 1'b0);
    env.wait_cycles(100);
    write_bridge(port, REG_LINK_CONTROL, 32'h0, 4'h1);
    wait_link(port, 1'b1);
    settle();
  endtask

  virtual task body();
    int offsets[8] = '{12'h000, 12'h008, 12'h018, 12'h040, 12'h04c, 12'h100, 12'h14c, 12'h150};
    bit [63:0] hole = qps_address_map::memory_limit(1) + 64'h1001;
    bit [7:0] sent[$];
    configure();

    // One read at a time through the agent
    for (int port = 0; port < NUM_PORTS; port++) begin
      note($sformatf("identification registers of port %0d", port));
      read_identity(port);
    end

    // Many reads in flight: completions leave in arrival order
    note("32 configuration reads in flight together");
    for (int i = 0; i < 32; i++) begin
      int port = i % NUM_PORTS;
      qps_tlp tlp;
      if (port == 0) tlp = local_cfg(1'b0, 1'b0, upstream_bridge(), offsets[i%8], 4'hf, 0);
      else tlp = local_cfg(1'b1, 1'b0, downstream_bridge(port), offsets[i%8], 4'hf, 0);
      sent.push_back(tlp.tag);
      void'(send(0, tlp));
    end
    settle();
    check(order.size() == sent.size(), $sformatf(
          "%0d of %0d read completions arrived", order.size(), sent.size()));
    foreach (sent[i])
      if (i < order.size())
        check(order[i] == sent[i], $sformatf(
              "completion %0d has tag %02h, expected %02h", i, order[i], sent[i]));

    // Errors on the drives, first alone, then while configuration reads are in flight
    note("reads answered with UR on every port with no configuration request in flight");
    void'(send(0, new_mem_read(hole, 8, local_requester, 8'h30)));
    for (int p = 1; p < NUM_PORTS; p++)
      void'(send(p, new_mem_read(address_in(p, 1'b0, 64), 8, device(p), 8'h30)));
    settle();
    check_unsupported("UR answers alone");
    note("reads answered with UR on every port while configuration reads are in flight");
    for (int i = 0; i < 16; i++) begin
      void'(send(0, local_cfg(1'b0, 1'b0, upstream_bridge(), offsets[i%8], 4'hf, 0)));
      if (i % 4 == 0) begin
        void'(send(0, new_mem_read(hole + 64'(64 * i), 8, local_requester, 8'(8'h31 + i))));
        for (int p = 1; p < NUM_PORTS; p++)
        void'(send(p, new_mem_read(address_in(p, 1'b0, 64 * i), 8, device(p), 8'(i))));
      end
    end
    settle();
    check_unsupported("UR answers during configuration reads");

    // MSI on Data Link Layer State Changed
    note("MSI writes of bridge 1");
    write_bridge(1, REG_SLOT_CONTROL, 32'h0100_0000, 4'b1000);
    write_bridge(1, REG_MSI_ADDRESS, 32'hfee0_1000);
    write_bridge(1, REG_MSI_UPPER, 32'h0);
    write_bridge(1, REG_MSI_DATA, 32'h0000_4321);
    write_bridge(1, REG_MSI_CONTROL, 32'h0001_0000, 4'b0100);
    write_bridge(1, REG_SLOT_CONTROL, 32'h0000_1020, 4'b0011);
    link_cycle(1);
    check(msi_writes == 1, $sformatf(
          "%0d MSI writes after the first link change, expected 1", msi_writes));
    write_bridge(1, REG_SLOT_CONTROL, 32'h0100_0000, 4'b1000);
    link_cycle(1);
    check(msi_writes == 2, $sformatf(
          "%0d MSI writes after clearing the status, expected 2", msi_writes));

    // Disable the events before MSI, so the bridge never raises its own INTA
    write_bridge(1, REG_SLOT_CONTROL, 32'h0000_0000, 4'b0011);
    write_bridge(1, REG_SLOT_CONTROL, 32'h0100_0000, 4'b1000);
    write_bridge(1, REG_MSI_CONTROL, 32'h0, 4'b0100);
    settle();
  endtask
endclass

// Lines of configuration writes, UR requests with data and nullified tails all come back
class qps_test_line_accounting extends qps_directed_test;
  bit [ 7:0] tag;

  // Host requests use an ID of their own, so their UR answers never meet the agent's tags
  bit [15:0] host;

  function new();
    super.new("line_accounting");
    tag  = 8'h00;
    host = make_id(0, 4, 0);
  endfunction

  function bit [7:0] next_tag();
    tag++;
    return tag;
  endfunction

  // Requests with data that the switch answers with UR
  function void ur_with_data(int round);
    bit [63:0] hole = 64'h0000_0000_2000_0000 + 64'(64 * round);
    int bus = qps_address_map::secondary_bus(1 + round % NUM_DOWN);
    bit [15:0] other_device = make_id(qps_address_map::primary_bus, 1, 0);
    bit [15:0] behind_port = make_id(bus, 3 + round % 29, 0);
    bit [15:0] no_bus = make_id(qps_address_map::last_bus() + 1, 0, 0);
    qps_tlp tlp;
    void'(send(0, local_cfg(1'b0, 1'b1, other_device, 12'h00c, 4'h1, $urandom())));
    void'(send(0, local_cfg(1'b1, 1'b1, behind_port, 12'h010, 4'hf, $urandom())));
    void'(send(0, local_cfg(1'b1, 1'b1, no_bus, 12'h010, 4'hf, $urandom())));
    void'(send(0, atomic(TYPE_FETCH_ADD, hole, 8, host, next_tag())));
    void'(send(0, atomic(TYPE_CAS, hole + 64'h20, 32, host, next_tag())));
    tlp = new_mem_write(address_in(1, 1'b0, 0), 4, host);
    tlp.ftype = TYPE_IO;
    tlp.address = 64'h1000;
    tlp.tag = next_tag();
    void'(send(0, tlp));
    if (round % 4 == 0) begin
      tlp = local_cfg(1'b0, 1'b1, upstream_bridge(), 12'h00c, 4'h1, 32'h0);
      tlp.ep = 1'b1;
      void'(send(0, tlp));
    end
    for (int p = 1; p < NUM_PORTS; p++) begin
      bit [15:0] bridge = make_id(qps_address_map::internal_bus, 0, 0);
      void'(send(p, new_cfg(1'b0, 1'b1, bridge, 12'h00c, 4'h1, $urandom(), device(p), next_tag())));
      void'(send(p, atomic(TYPE_SWAP, address_in(p, 1'b0, 64 * round), 8, device(p), next_tag())));
    end
  endfunction

  // Posted writes that nothing claims
  function void unclaimed_writes(int round);
    bit [63:0] hole = qps_address_map::memory_limit(1) + 64'h1001;
    for (int i = 0; i < 8; i++) void'(send(0, new_mem_write(hole + 64'(512 * i), 512, host)));
    for (int p = 1; p < NUM_PORTS; p++)
    void'(send(p, new_mem_write(address_in(p, 1'b1, 4096 * round), 512, device(p))));
  endfunction

  // Writes nullified at the tail after the egress has started them
  function void nullified_writes(int round);
    for (int p = 1; p < NUM_PORTS; p++) begin
      qps_rx_item item = new(new_mem_write(address_in(p, 1'b1, 4096 * round + 512), 512, host));
      item.nullify = 1'b1;
      item.stall_before_last = 20 + 4 * p;
      env.send_item(0, item);
      item = new(new_mem_write(qps_address_map::host_address(p), 512, device(p)));
      item.nullify = 1'b1;
      item.stall_before_last = 10 + 4 * p;
      env.send_item(p, item);
    end
  endfunction

  // Configuration writes to registers with no effect
  function void config_writes();
    for (int i = 0; i < 16; i++) begin
      int port = i % NUM_PORTS;
      if (port == 0)
        void'(send(0, local_cfg(1'b0, 1'b1, upstream_bridge(), 12'h00c, 4'h1, $urandom())));
      else
        void'(send(0, local_cfg(1'b1, 1'b1, downstream_bridge(port), 12'h03c, 4'h1, $urandom())));
    end
  endfunction

  virtual task body();
    configure();
    check_buffer(1'b1, "after configuration");
    for (int p = 1; p < NUM_PORTS; p++) env.dll[p].tx.backpressure_percent = 50;

    for (int round = 0; round < 8; round++) begin
      note($sformatf(
           "round %0d: configuration writes, UR requests with data, unclaimed and nullified writes",
           round
           ));
      if (round == 3) begin
        // Hold a write at a stalled port so the switch is certainly not idle during the read
        settle();
        env.dll[1].tx.stall = 1'b1;
        void'(send(0, new_mem_write(address_in(1, 1'b1, 64'h8_0000), 512, host)));
        check_buffer(1'b0, "under traffic");
        env.dll[1].tx.stall = 1'b0;
      end
      config_writes();
      ur_with_data(round);
      unclaimed_writes(round);
      nullified_writes(round);
      while (env.dll[0].rx.pending.size() > 40) env.wait_cycles(10);
    end
    settle();
    for (int p = 1; p < NUM_PORTS; p++) env.dll[p].tx.backpressure_percent = 0;
    check_buffer(1'b1, "after the rounds");

    // Ordinary traffic still flows, and the lines come back again
    note("ordinary reads and writes on every port");
    for (int p = 1; p < NUM_PORTS; p++) begin
      void'(send(0, new_mem_write(address_in(p, 1'b0, 1024), 512, host)));
      void'(send(0, new_mem_read(address_in(p, 1'b0, 1024), 512, host, next_tag())));
      void'(send(p, new_mem_write(qps_address_map::host_address(p), 512, device(p))));
      void'(send(p, new_mem_read(qps_address_map::host_address(p), 256, device(p), next_tag())));
    end
    settle();
    check_buffer(1'b1, "at the end");
  endtask
endclass

// Enumeration behind every downstream port finds only device 0
class qps_test_scan_devices extends qps_directed_test;
  function new();
    super.new("scan_devices");
  endfunction

  task probe(int port, int device_number, int function_number, bit forwarded, bit write = 1'b0);
    bit [31:0] value;
    bit [2:0] status;
    int bus = qps_address_map::secondary_bus(port);
    bit [15:0] target = make_id(bus, device_number, function_number);
    env.cfg.access(1'b1, write, target, 0, 4'hf, 32'h0, value, status);
    if (forwarded) begin
      check(status == CPL_SC, $sformatf(
            "device %0d function %0d behind port %0d: status %0d, expected SC",
            device_number,
            function_number,
            port,
            status
            ));
      if (!write)
        check(value == 32'hc0de_1d0f, $sformatf(
              "device %0d behind port %0d read %08h from the drive", device_number, port, value));
    end else begin
      check(status == CPL_UR, $sformatf(
            "device %0d function %0d behind port %0d: status %0d, expected UR",
            device_number,
            function_number,
            port,
            status
            ));
    end
  endtask

  virtual task body();
    configure();
    for (int port = 1; port < NUM_PORTS; port++) begin
      note($sformatf("scan of the secondary bus of port %0d", port));
      for (int d = 0; d < 32; d++) probe(port, d, 0, d == 0);
      for (int f = 1; f < 8; f++) probe(port, 0, f, 1'b1);
      for (int d = 1; d < 32; d += 6) probe(port, d, 0, 1'b0, 1'b1);
    end

    // ARI Forwarding Enable lets every device number through
    note("scan of port 1 with ARI Forwarding Enable");
    write_bridge(1, REG_DEVICE_CONTROL_2, 32'h0000_0020, 4'h1);
    for (int d = 1; d < 32; d += 3) probe(1, d, d % 8, 1'b1);
    write_bridge(1, REG_DEVICE_CONTROL_2, 32'h0, 4'h1);
    for (int d = 1; d < 32; d += 5) probe(1, d, 0, 1'b0);
    settle();
    check_buffer(1'b1, "after the scans");
  endtask
endclass

// Receive nullify while the TLP is cut through
class qps_test_nullify_cut_through extends qps_directed_test;
  function new();
    super.new("nullify_cut_through");
  endfunction

  // Send a TLP nullified at its tail and count what its egress did with it
  task nullified(int source, int target, qps_tlp tlp, int stall, bit must_start);
    qps_rx_item item = new(tlp);
    int nullified_before = env.dll[target].tx.nullified_count;
    int delivered_before = env.dll[target].tx.delivered_count;
    int nullified_beats;
    item.nullify = 1'b1;
    item.stall_before_last = stall;
    env.send_item(source, item);
    env.wait_sent(item);
    settle(20000, 64);
    nullified_beats = env.dll[target].tx.nullified_count - nullified_before;
    note($sformatf(
         "port %0d to port %0d, %s: %0d nullified beats at the egress",
         source,
         target,
         tlp.kind_name(),
         nullified_beats
         ));
    check(env.dll[target].tx.delivered_count == delivered_before, $sformatf(
          "port %0d to port %0d: a TLP was delivered while only a nullified one was sent",
          source,
          target
          ));
    check(nullified_beats <= 1, $sformatf(
          "port %0d to port %0d: %0d nullified endings of one TLP", source, target, nullified_beats
          ));
    if (must_start)
      check(nullified_beats == 1, $sformatf(
            "port %0d to port %0d: the TLP was not started before its tail %0d cycles later",
            source,
            target,
            stall
            ));
  endtask

  // An ordinary write and read on the same path afterwards
  task follow_up(int source, int target);
    bit [15:0] requester = (source == 0) ? root() : device(source);
    bit [63:0] address;
    if (target == 0) address = qps_address_map::host_address(source);
    else address = address_in(target, 1'b1, 2048);
    void'(send(source, new_mem_write(address, 256, requester)));
    void'(send(source, new_mem_read(address, 64, requester, 8'h44)));
    settle(20000, 64);
  endtask

  virtual task body();
    configure();
    for (int port = 1; port < NUM_PORTS; port++) begin
      note($sformatf("nullified tails between port 0 and port %0d", port));

      // x8 source stalls for 60 cycles before its tail, so its egress has started
      nullified(0, port, new_mem_write(address_in(port, 1'b1, 0), 512, root()), 60, 1'b1);
      follow_up(0, port);
      nullified(port, 0, new_mem_write(qps_address_map::host_address(port), 512, device(port)), 60,
                1'b0);
      follow_up(port, 0);

      // Single-beat and header-only TLPs nullified
      nullified(0, port, new_mem_write(address_in(port, 1'b0, 64), 8, root()), 0, 1'b0);
      nullified(port, 0, new_mem_read(qps_address_map::host_address(port), 64, device(port), 8'h45),
                0, 1'b0);
      follow_up(0, port);
    end

    if (PEER_TO_PEER) begin
      note("nullified tails between the downstream ports");
      nullified(1, 2, new_mem_write(address_in(2, 1'b1, 0), 512, device(1)), 60, 1'b1);
      follow_up(1, 2);
      nullified(2, 1, new_mem_write(address_in(1, 1'b1, 0), 512, device(2)), 30, 1'b0);
      follow_up(2, 1);
    end

    // Nullified writes toward a stalled egress, then a full window of posted credits
    note("six nullified writes toward stalled port 1, then eight writes of 512 bytes");
    env.dll[1].tx.stall = 1'b1;
    for (int i = 0; i < 6; i++) begin
      qps_rx_item item = new(new_mem_write(address_in(1, 1'b1, 512 * i), 512, root()));
      item.nullify = 1'b1;
      item.stall_before_last = 8;
      env.send_item(0, item);
    end
    env.wait_cycles(300);
    env.dll[1].tx.stall = 1'b0;
    for (int i = 0; i < initial_data_credits(0, CLASS_P) / 32; i++)
      void'(send(0, new_mem_write(address_in(1, 1'b1, 8192 + 512 * i), 512, root())));
    settle();
    check_buffer(1'b1, "after nullified writes toward a stalled port");

    // Nullified writes among ordinary ones, with gaps and backpressure
    note("nullified writes mixed with ordinary traffic");
    for (int p = 1; p < NUM_PORTS; p++) env.dll[p].tx.backpressure_percent = 40;
    for (int i = 0; i < 40; i++) begin
      int port = 1 + i % NUM_DOWN;
      qps_rx_item item = new(new_mem_write(address_in(port, 1'b1, 512 * i), 512, root()));
      item.gap_percent = 30;
      item.nullify = (i % 3 == 0);
      env.send_item(0, item);
      item = new(new_mem_write(qps_address_map::host_address(i), 256, device(port)));
      item.gap_percent = 20;
      item.nullify = (i % 4 == 1);
      env.send_item(port, item);
    end
    settle();
    for (int p = 1; p < NUM_PORTS; p++) env.dll[p].tx.backpressure_percent = 0;
    check_buffer(1'b1, "after the nullified TLPs");
  endtask
endclass

// More than 256 headers and 4096 data credits of every class through one port
class qps_test_credit_wrap extends qps_directed_test;
  int port;
  int headers[2][3];
  int data[2][3];

  function new();
    super.new("credit_wrap");
    port = 1;
  endfunction

  // Count what leaves the switch on the port and on the upstream port
  virtual function void on_delivered(int at, qps_tlp tlp);
    int direction;
    int kind = int'(tlp.tlp_class());
    bit [15:0] own_id = tlp.is_cpl() ? tlp.completer_id : tlp.requester_id;
    bit from_port = (own_id == device(port));
    super.on_delivered(at, tlp);
    if (at == port) direction = 0;
    else if (at == 0 && from_port) direction = 1;
    else return;
    headers[direction][kind]++;
    data[direction][kind] += tlp.data_credits();
  endfunction

  task throttle();
    while (env.dll[0].rx.pending.size() > 24 || env.dll[port].rx.pending.size() > 24)
      env.wait_cycles(8);
  endtask

  virtual task body();
    string names[3] = '{"posted", "non-posted", "completion"};
    string ways [2] = '{"toward", "from"};
    configure();

    note($sformatf("300 writes and 300 reads of 256 bytes each way through port %0d", port));
    for (int i = 0; i < 300; i++) begin
      bit [63:0] host = qps_address_map::host_address(i % 256);
      void'(send(0, new_mem_write(address_in(port, 1'b0, 256 * (i % 4096)), 256, root())));
      void'(send(0, new_mem_read(address_in(port, 1'b1, 256 * (i % 4096)), 256, root(), 8'(i))));
      void'(send(port, new_mem_write(host + 64'(256 * (i % 16)), 256, device(port))));
      void'(send(port, new_mem_read(host, 256, device(port), 8'(i))));
      throttle();
      if (i % 100 == 99) note($sformatf("%0d of each sent", i + 1));
    end

    note($sformatf("2100 compare-and-swap requests of 32 bytes each way through port %0d", port));
    for (int i = 0; i < 2100; i++) begin
      bit [63:0] drive = address_in(port, 1'b0, 64'h20_0000 + 32 * (i % 32768));
      bit [63:0] host = qps_address_map::host_address(i % 256) + 64'(32 * (i % 128));
      void'(send(0, atomic(TYPE_CAS, drive, 32, root(), 8'(i))));
      void'(send(port, atomic(TYPE_CAS, host, 32, device(port), 8'(i))));
      throttle();
      if (i % 300 == 299) note($sformatf("%0d of each sent", i + 1));
    end
    settle(400000);

    // The counters of every class wrapped in both directions
    for (int d = 0; d < 2; d++)
      for (int k = 0; k < 3; k++) begin
        note($sformatf(
             "%s TLPs %s port %0d: %0d headers, %0d data credits",
             names[k],
             ways[d],
             port,
             headers[d][k],
             data[d][k]
             ));
        check(headers[d][k] > 256 && data[d][k] > 4096, $sformatf(
              "%s credits %s port %0d did not wrap (%0d headers, %0d data credits)",
              names[k],
              ways[d],
              port,
              headers[d][k],
              data[d][k]
              ));
      end
  endtask
endclass

// rst_n in mid-traffic, then TLPs in the first cycle each link is up
class qps_test_reset_mid_traffic extends qps_directed_test;
  qps_rx_item first_items[NUM_PORTS];

  function new();
    super.new("reset_mid_traffic");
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

  function bit rx_quiet_edge();
    for (int p = 0; p < NUM_PORTS; p++) if (env.dll[p].rx.finished.size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Every output is low while rst_n is low
  task watch_outputs(int cycles);
    int control_faults = 0;
    string first = "";
    for (int edge_index = 1; edge_index < cycles; edge_index++) begin
      @(ctrl.cb);
      if (edge_index < 2) continue;
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit control_low = vifs[p].cb.tx_valid === 1'b0 && vifs[p].cb.tx_sop === 1'b0 &&
            vifs[p].cb.tx_eop === 1'b0 && vifs[p].cb.tx_nullify === 1'b0 &&
            vifs[p].cb.fc_valid === 1'b0;
        if (p != 0)
          control_low = control_low && vifs[p].cb.link_disable === 1'b0 &&
              vifs[p].cb.hot_reset === 1'b0;
        if (!control_low) begin
          control_faults++;
          if (first == "")
            first = $sformatf(
                "port %0d at reset edge %0d: valid %b sop %b eop %b nullify %b fc_valid %b fc_adv %015h link_disable %b hot_reset %b",
                p,
                edge_index,
                vifs[p].cb.tx_valid,
                vifs[p].cb.tx_sop,
                vifs[p].cb.tx_eop,
                vifs[p].cb.tx_nullify,
                vifs[p].cb.fc_valid,
                vifs[p].cb.fc_adv,
                vifs[p].cb.link_disable,
                vifs[p].cb.hot_reset
            );
        end
      end
    end
    check(control_faults == 0, $sformatf(
          "%0d port-cycles with a control output not low during rst_n, first %s",
          control_faults,
          first
          ));
  endtask

  task watch_fc_valid();
    int rise[NUM_PORTS];
    int worst = 0;
    for (int p = 0; p < NUM_PORTS; p++) rise[p] = -1;
    for (int waited = 1; waited <= 300; waited++) begin
      @(ctrl.cb);
      for (int p = 0; p < NUM_PORTS; p++)
      if (rise[p] < 0 && vifs[p].cb.fc_valid === 1'b1) rise[p] = waited;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(rise[p] >= 0 && rise[p] <= 128, $sformatf(
            "port %0d: fc_valid rose %0d cycles after rst_n was released, at most 128", p, rise[p]
            ));
      if (rise[p] > worst) worst = rise[p];
    end
    note($sformatf(
         "fc_valid rose on every port within %0d cycles of the release (at most 128)", worst));
  endtask

  task reset_round(int round, int cycles);
    int waited = 0;
    note($sformatf("round %0d: rst_n for %0d cycles in mid-traffic", round, cycles));
    traffic(3);
    for (int p = 1; p < NUM_PORTS; p++) env.dll[p].tx.backpressure_percent = 60;
    env.wait_cycles($urandom_range(150, 60));

    // Hold transmit ready and pick an edge where no receive TLP has just ended
    for (int p = 0; p < NUM_PORTS; p++) env.dll[p].tx.stall = 1'b1;
    env.wait_cycles(3);
    while (!rx_quiet_edge() && waited < 200) begin
      env.wait_cycles(1);
      waited++;
    end
    note($sformatf("%0d TLPs still expected when rst_n falls", env.sb.outstanding()));

    // The port models check fc_adv once more after it drops with fc_valid at the reset,
    // so mute that check for the link that is going down
    for (int p = 0; p < NUM_PORTS; p++) env.dll[p].rx.reported = 1'b1;
    fork
      env.reset(cycles);
    join_none
    watch_outputs(cycles);
    while (env.in_reset) env.wait_cycles(1);

    // The reset cut off any frame a port model was taking
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.dll[p].tx.stall = 1'b0;
      env.dll[p].tx.in_frame = 1'b0;
      env.dll[p].tx.backpressure_percent = 0;
      link_up_cycle[p] = -1;
    end

    // Queue the first TLPs so each goes out in the cycle its link comes up
    first_items[0] =
        send(0, new_cfg(1'b0, 1'b0, make_id(0, 0, 0), 0, 4'hf, 0, local_requester, 8'h80));
    for (int p = 1; p < NUM_PORTS; p++)
      first_items[p] =
          send(p, new_mem_read(qps_address_map::host_address(p), 16, device(p), 8'h81));
    for (int p = 1; p < NUM_PORTS; p++)
      void'(send(p, new_mem_write(qps_address_map::host_address(p), 64, device(p))));
    watch_fc_valid();
    env.wait_links_up();
    for (int p = 0; p < NUM_PORTS; p++)
      check(first_items[p].start_cycle == link_up_cycle[p], $sformatf(
            "port %0d: first TLP started in cycle %0d, link came up in cycle %0d",
            p,
            first_items[p].start_cycle,
            link_up_cycle[p]
            ));
    settle();

    // The first requests from the drives met cleared enables, so each bridge logged UR
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [31:0] errors;
      bit [31:0] control;
      env.cfg.primary_bus  = 0;
      env.cfg.internal_bus = 0;
      if (p != 0) begin
        bit [2:0] status;
        env.cfg.access(1'b1, 1'b0, make_id(0, p - 1, 0), REG_ERR_STS, 4'hf, 0, errors, status);
        env.cfg.access(1'b1, 1'b0, make_id(0, p - 1, 0), REG_DEVICE_CONTROL, 4'hf, 0, control,
                       status);
        note($sformatf(
             "port %0d (link up in cycle %0d) after the first requests: QPS_ERR_STS %08h, Device Status %04h",
             p,
             link_up_cycle[p],
             errors,
             control[31:16]
             ));
        check(errors[KIND_UNSUPPORTED] && control[19], $sformatf(
              "port %0d: UR answer in the first cycle after reset left QPS_ERR_STS %08h, Device Status %04h",
              p,
              errors,
              control[31:16]
              ));
      end
    end
    configure();
    traffic(2);
    settle();
  endtask

  virtual task body();
    configure();
    reset_round(0, 20);
    reset_round(1, 5);
    reset_round(2, 20);
  endtask
endclass

// Throughput scenario with one drive trained at Gen1
class qps_test_slow_drive extends qps_test_throughput;
  function new();
    super.new("slow_drive", 2);
  endfunction
endclass

// Peer-to-peer: routed in the accelerator build, blocked in the storage build
class qps_test_peer_to_peer extends qps_directed_test;
  bit [2:0] read_status[int];
  bit [15:0] read_completer[int];
  int read_bytes[int];
  int peer_writes[NUM_PORTS];
  int redirected;

  function new();
    super.new("peer_to_peer");
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (port != 0 && tlp.is_cpl() && tlp.requester_id == device(port) && tlp.tag >= 8'h60) begin
      int key = 256 * port + int'(tlp.tag);
      read_status[key] = tlp.status;
      read_completer[key] = tlp.completer_id;
      if (!read_bytes.exists(key)) read_bytes[key] = 0;
      read_bytes[key] += tlp.payload.size();
    end
    if (port != 0 && tlp.is_mem_write() && tlp.address[15:12] == 4'h7) peer_writes[port]++;
    if (port == 0 && tlp.is_mem_write() && tlp.address[15:12] == 4'h7) redirected++;
  endfunction

  function bit [63:0] peer_write_address(int target, int source);
    return address_in(target, 1'b0, 64'h7000 + 64'(64 * source));
  endfunction

  task check_read(int port, bit [7:0] tag, bit [2:0] status, bit [15:0] completer, int bytes);
    int key = 256 * port + int'(tag);
    bit matched;
    check(read_status.exists(key), $sformatf("port %0d read tag %02h got no completion", port, tag
          ));
    if (!read_status.exists(key)) return;
    matched = read_status[key] == status && read_completer[key] == completer &&
        read_bytes[key] == bytes;
    check(matched, $sformatf(
          "port %0d read tag %02h: status %0d completer %04h %0d bytes, expected status %0d completer %04h %0d bytes",
          port,
          tag,
          read_status[key],
          read_completer[key],
          read_bytes[key],
          status,
          completer,
          bytes
          ));
  endtask

  virtual task body();
    bit [7:0] tag = 8'h60;
    bit [7:0] tags[NUM_PORTS][NUM_PORTS];
    bit [31:0] value;
    configure();

    // Requests, messages and completions between every pair of drives
    for (int source = 1; source < NUM_PORTS; source++)
      for (int target = 1; target < NUM_PORTS; target++) begin
        bit [63:0] target_id = {8'(qps_address_map::secondary_bus(target)), 56'h0};
        bit [63:0] peer_memory = address_in(target, 1'b1, 256 * source);
        qps_tlp request;
        qps_tlp cpl;
        if (source == target) continue;
        note($sformatf("port %0d to port %0d", source, target));
        tags[source][target] = tag;
        void'(send(source, new_mem_write(peer_write_address(target, source), 64, device(source))));
        void'(send(source, new_mem_read(peer_memory, 64, device(source), tag)));
        void'(send(source, new_message(MSG_BY_ID, MSG_VENDOR_1, device(source), target_id)));
        request = new_mem_read(address_in(source, 1'b0, 0), 4, device(target), 8'h50);
        cpl = new_completion(request, device(source), CPL_SC, 4, 7'h0, 1);
        cpl.fill_payload(1);
        void'(send(source, cpl));
        tag++;
      end
    settle();

    for (int source = 1; source < NUM_PORTS; source++) begin
      for (int target = 1; target < NUM_PORTS; target++)
      if (source != target) begin
        if (PEER_TO_PEER) check_read(source, tags[source][target], CPL_SC, device(target), 64);
        else check_read(source, tags[source][target], CPL_CA, downstream_bridge(source), 0);
      end
      check(peer_writes[source] == (PEER_TO_PEER ? NUM_DOWN - 1 : 0), $sformatf(
            "port %0d received %0d peer writes", source, peer_writes[source]));
      read_bridge(source, REG_ERR_STS, value);
      check(value[KIND_ACCESS] == !PEER_TO_PEER, $sformatf(
            "port %0d ACCESS error status %0d", source, value[KIND_ACCESS]));
      read_bridge(source, REG_SECONDARY_STATUS, value);
      check(value[27] == !PEER_TO_PEER, $sformatf(
            "port %0d Signaled Target Abort (secondary) %0d", source, value[27]));
      read_bridge(source, REG_COMMAND, value);
      note($sformatf("port %0d Status %04h", source, value[31:16]));
    end

    // Egress control blocks requests but not completions
    if (PEER_TO_PEER) begin
      note("egress control of port 1 blocks port 2");
      write_bridge(1, REG_EGR_CTL_VEC, 32'h0000_0004);
      void'(send(1, new_mem_write(peer_write_address(2, 1), 64, device(1))));
      void'(send(1, new_mem_read(address_in(2, 1'b1, 0), 64, device(1), 8'h7e)));
      settle();
      check_read(1, 8'h7e, CPL_CA, downstream_bridge(1), 0);
      check(peer_writes[2] == NUM_DOWN - 1, "a peer write passed egress control");
      write_bridge(1, REG_EGR_CTL_VEC, 32'h0);
    end

    // Redirect sends peer requests to the upstream port
    note("peer requests of port 1 redirected upstream");
    write_bridge(1, REG_ACC_CTL, 32'h0000_0002);
    void'(send(1, new_mem_write(peer_write_address(2, 1), 64, device(1))));
    void'(send(1, new_mem_read(address_in(2, 1'b1, 0), 64, device(1), 8'h7f)));
    settle();
    check(redirected == 1, $sformatf("%0d redirected writes reached port 0, expected 1", redirected
          ));
    check_read(1, 8'h7f, CPL_SC, root(), 64);
    write_bridge(1, REG_ACC_CTL, 32'h0);
    settle();
  endtask
endclass

// A drive keeps its link up but returns no credits, and the stall timer contains it
class qps_test_stall_trigger extends qps_directed_test;
  int stuck;
  int timeout;
  longint last_accept;
  longint disable_cycle;
  int answered;
  longint last_answer;
  int writes_sent;
  int writes_seen;
  int other_reads;

  function new();
    super.new("stall_trigger");
    stuck = 2;
    timeout = 4096;
    last_accept = -1;
    disable_cycle = -1;
  endfunction

  virtual function void prepare();
    env.dll[stuck].tx.init_h[CLASS_NP] = 2;
    env.dll[stuck].tx.init_d[CLASS_NP] = 2;
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (port == 0 && tlp.is_cpl() && tlp.requester_id == root()) begin
      if (tlp.tag >= 8'h82 && tlp.tag <= 8'h8f && tlp.status != CPL_SC) begin
        answered++;
        last_answer = qps_report::cycle;
      end
      if (tlp.tag >= 8'h90 && tlp.tag <= 8'h9f && tlp.status == CPL_SC) other_reads++;
    end
    if (port != 0 && port != stuck && tlp.is_mem_write() && tlp.address[15:12] == 4'h5)
      writes_seen++;
  endfunction

  task watch_port();
    forever begin
      @(ctrl.cb);
      if (vifs[stuck].cb.tx_valid === 1'b1 && vifs[stuck].tx_ready === 1'b1)
        last_accept = qps_report::cycle;
      if (disable_cycle < 0 && vifs[stuck].cb.link_disable === 1'b1)
        disable_cycle = qps_report::cycle;
    end
  endtask

  function int other(int index);
    int port = 1 + index % (NUM_DOWN - 1);
    return (port >= stuck) ? port + 1 : port;
  endfunction

  virtual task body();
    qps_rx_item reads[16];
    longint timer_start;
    longint earliest;
    longint latest;
    int waited = 0;
    bit [31:0] value;
    configure();
    write_bridge(stuck, REG_STALL_TIMEOUT, timeout);
    env.dll[stuck].tx.hold_returns = 1'b1;
    fork
      watch_port();
    join_none

    // Two reads fit the drive's credits, fourteen wait in the switch
    note($sformatf("16 reads to port %0d, which returns no credits", stuck));
    for (int i = 0; i < 16; i++)
      reads[i] = send(0, new_mem_read(address_in(stuck, 1'b0, 64 * i), 4, root(), 8'(8'h80 + i)));
    env.wait_sent(reads[15]);
    while (env.dll[stuck].tx.delivered_count < 2 && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(20);
    timer_start = (last_accept > reads[2].start_cycle + 1) ? last_accept : reads[2].start_cycle + 1;
    earliest = timer_start + timeout;
    latest = earliest + 32;
    note($sformatf(
         "stall timer runs from cycle %0d, trigger due between %0d and %0d",
         timer_start,
         earliest,
         latest
         ));

    // Posted writes and the two spare read credits keep serving the other drives
    void'(send(0, new_mem_read(address_in(other(0), 1'b0, 0), 16, root(), 8'h90)));
    void'(send(0, new_mem_read(address_in(other(1), 1'b0, 0), 16, root(), 8'h91)));
    while (qps_report::cycle < earliest - 600) begin
      int offset = 'h5000 + 64 * (writes_sent % 64);
      bit [63:0] address = address_in(other(writes_sent), 1'b0, offset);
      void'(send(0, new_mem_write(address, 64, root())));
      writes_sent++;
      env.wait_cycles(40);
    end
    waited = 0;
    while ((writes_seen < writes_sent || other_reads < 2) && waited < 300) begin
      env.wait_cycles(1);
      waited++;
    end
    note($sformatf(
         "%0d of %0d writes and %0d of 2 reads to other drives done during the stall",
         writes_seen,
         writes_sent,
         other_reads
         ));
    check(writes_seen == writes_sent && other_reads == 2,
          "traffic to the other drives did not keep flowing while the drive stalled");
    check(disable_cycle < 0, $sformatf(
          "port %0d was closed at cycle %0d, before the timeout", stuck, disable_cycle));

    // The model learns of the trigger before it can fire, at its latest allowed cycle
    env.model.set_error(stuck, KIND_STALL);
    env.model.trigger(stuck, TRIGGER_STALL, latest);
    waited = 0;
    while (disable_cycle < 0 && waited < 1200) begin
      env.wait_cycles(1);
      waited++;
    end
    check(disable_cycle >= earliest - 2 && disable_cycle <= latest + 16 + 2, $sformatf(
          "link_disable of port %0d rose at cycle %0d, expected between %0d and %0d",
          stuck,
          disable_cycle,
          earliest,
          latest + 16
          ));
    if (disable_cycle >= 0 && disable_cycle < latest) latest = disable_cycle;

    // Every waiting read gets one answer within the bound
    waited = 0;
    while (answered < 14 && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(answered == 14, $sformatf("%0d of 14 waiting reads were answered", answered));

    // The trigger cycle is known only within its window, so the figure is a range
    if (answered > 0) begin
      $display(
          "MEASURED containment answers: last of %0d left between %0d and %0d cycles after the trigger (target at most 256)",
          answered, last_answer - latest, last_answer - earliest);
      check(last_answer - latest <= 256, $sformatf(
            "answers to the waiting reads left %0d cycles after the latest trigger cycle",
            last_answer - latest
            ));
    end
    note($sformatf(
         "link_disable rose %0d cycles after the timeout (allowed 32 plus 16)",
         disable_cycle - earliest
         ));
    read_expect(stuck, REG_CTN_STS, 32'h0000_013f, 32'h0000_0121, "QPS_CTN_STS");
    read_expect(stuck, REG_ERR_STS, 32'h0000_0080, 32'h0000_0080, "STALL error status");

    // Reads flow again, and a read to the closed port is answered
    for (int i = 0; i < 6; i++)
      void'(send(0, new_mem_read(address_in(other(i), 1'b1, 64 * i), 32, root(), 8'(8'h92 + i))));
    void'(send(0, new_mem_read(address_in(stuck, 1'b1, 0), 32, root(), 8'ha0)));
    settle();
    check(other_reads == 8, $sformatf("%0d of 8 reads to the other drives completed", other_reads));

    // Release the port with a drive that returns credits
    note($sformatf("release port %0d", stuck));
    env.dll[stuck].tx.hold_returns = 1'b0;
    env.dll[stuck].tx.init_h[CLASS_NP] = 32;
    env.dll[stuck].tx.init_d[CLASS_NP] = 256;
    write_bridge(stuck, REG_CTN_STS, 32'h1);
    wait_link(stuck, 1'b1);
    void'(send(0, new_mem_write(address_in(stuck, 1'b0, 4096), 256, root())));
    void'(send(0, new_mem_read(address_in(stuck, 1'b0, 4096), 256, root(), 8'h70)));
    settle();
    read_bridge(stuck, REG_CTN_STS, value);
  endtask
endclass

// A drive stops in the middle of a TLP and keeps its link up
class qps_test_truncated_tlp extends qps_directed_test;
  function new();
    super.new("truncated_tlp");
  endfunction

  task background(int skip, int count);
    for (int i = 0; i < count; i++)
      for (int p = 1; p < NUM_PORTS; p++) begin
        bit [63:0] host = qps_address_map::host_address(32 + 8 * p + i % 8);
        if (p == skip) continue;
        void'(send(p, new_mem_write(host, 256, device(p))));
        void'(send(0, new_mem_write(address_in(p, 1'b0, 256 * i), 128, root())));
        void'(send(p, new_mem_read(qps_address_map::host_address(p), 64, device(p), 8'(i))));
      end
  endtask

  virtual task body();
    qps_rx_item item;
    int nullified_before;
    int delivered_before;
    longint truncated_at;
    bit [31:0] value;
    configure();

    // Truncation trigger disabled: the TLP is dropped and the link stays up
    note("port 1 stops mid-TLP for 300 cycles with MALFORMED_EN clear");
    write_bridge(1, REG_CTN_CTL, 32'h0000_0217);
    nullified_before = env.dll[0].tx.nullified_count;
    item = new(new_mem_write(qps_address_map::host_address(1), 512, device(1)));
    item.stall_before_last = 300;
    env.send_item(1, item);
    background(1, 8);
    env.wait_sent(item);
    for (int i = 0; i < 4; i++) begin
      bit [63:0] host = qps_address_map::host_address(2) + 64'(512 * i);
      void'(send(1, new_mem_write(host, 512, device(1))));
    end
    void'(send(1, new_mem_read(qps_address_map::host_address(3), 128, device(1), 8'h40)));
    settle();
    check(item.truncated, "the port model did not leave the TLP open past the gap limit");
    check(env.dll[1].link_up, "port 1 went down although its truncation trigger is disabled");
    note($sformatf(
         "%0d nullified endings at the upstream egress",
         env.dll[0].tx.nullified_count - nullified_before
         ));
    read_expect(1, REG_REASON_COUNT0 + 4 * REASON_TRUNCATED, 32'hffff_ffff, 1, "TRUNCATED count");
    read_expect(1, REG_ERR_STS, 32'h0000_0001, 32'h0000_0001, "MALFORMED error status");
    read_expect(1, REG_CTN_STS, 32'h0000_0001, 32'h0, "CONTAINED");
    write_bridge(1, REG_CTN_CTL, 32'h0000_021f);

    // Trigger enabled: the drive never ends the TLP and the port is contained
    note("port 2 stops mid-TLP and never ends it");
    env.dll[2].nullify_on_failure_percent = 0;
    nullified_before = env.dll[0].tx.nullified_count;
    item = new(new_mem_write(qps_address_map::host_address(4), 512, device(2)));
    item.stall_before_last = 1_000_000;
    env.send_item(2, item);
    background(2, 8);
    wait_link(2, 1'b0, 4000);
    truncated_at = item.last_beat_cycle + 65;
    note($sformatf(
         "port 2 went down %0d cycles after the gap limit fired", qps_report::cycle - truncated_at
         ));

    // The upstream egress keeps serving the other drives
    delivered_before = delivered[0];
    background(2, 6);
    settle();
    check(delivered[0] > delivered_before,
          "the upstream port delivered nothing after the truncation");
    note($sformatf(
         "%0d nullified endings at the upstream egress",
         env.dll[0].tx.nullified_count - nullified_before
         ));
    read_expect(2, REG_REASON_COUNT0 + 4 * REASON_TRUNCATED, 32'hffff_ffff, 1, "TRUNCATED count");
    read_expect(2, REG_CTN_STS, 32'h0000_003f, 32'h0000_0011, "QPS_CTN_STS");

    // Release port 2 and use it again
    note("release port 2");
    env.dll[2].nullify_on_failure_percent = 50;
    write_bridge(2, REG_CTN_STS, 32'h1);
    wait_link(2, 1'b1);
    void'(send(2, new_mem_write(qps_address_map::host_address(5), 512, device(2))));
    void'(send(0, new_mem_read(address_in(2, 1'b0, 0), 128, root(), 8'h41)));
    settle();
    read_bridge(2, REG_CTN_STS, value);
  endtask
endclass

// A drive that accepts no completions keeps issuing reads that the switch answers with UR
class qps_test_no_completion_requester extends qps_directed_test;
  int stuck;
  bit config_done;
  int worst_config;

  function new();
    super.new("no_completion_requester");
    stuck = NUM_DOWN;
  endfunction

  virtual function void prepare();
    env.dll[stuck].tx.init_h[CLASS_CPL] = 2;
    env.dll[stuck].tx.init_d[CLASS_CPL] = 8;
  endfunction

  task config_reads();
    int offsets[6] = '{12'h000, 12'h008, 12'h018, 12'h100, 12'h14c, 12'h150};
    bit [31:0] value;
    for (int i = 0; i < 24; i++) begin
      longint started = qps_report::cycle;
      read_bridge(i % NUM_PORTS, offsets[i%6], value);
      if (qps_report::cycle - started > worst_config) worst_config = qps_report::cycle - started;
    end
    config_done = 1'b1;
  endtask

  virtual task body();
    int waited = 0;
    int waiting;
    configure();
    write_bridge(stuck, REG_STALL_TIMEOUT, 32'h0);
    env.dll[stuck].tx.hold_returns = 1'b1;

    // Reads into its own window are answered with UR, and only two answers get through
    note($sformatf("port %0d sends 24 reads that get UR and accepts two completions", stuck));
    for (int i = 0; i < 24; i++)
      void'(send(stuck, new_mem_read(address_in(stuck, 1'b0, 64 * i), 16, device(stuck), 8'(i))));
    env.wait_cycles(600);

    // Everyone else is still answered
    note("configuration reads and other requests meanwhile");
    fork
      config_reads();
    join_none
    for (int i = 0; i < 8; i++) begin
      bit [63:0] hole = qps_address_map::memory_limit(1) + 64'h1001 + 64'(64 * i);
      bit [63:0] host = qps_address_map::host_address(i);
      void'(send(0, new_mem_read(hole, 8, root(), 8'(8'h40 + i))));
      for (int p = 1; p < NUM_PORTS; p++) begin
        if (p == stuck) continue;
        void'(send(0, new_mem_read(address_in(p, 1'b0, 64 * i), 32, root(), 8'(8'h50 + i))));
        void'(send(p, new_mem_read(address_in(p, 1'b0, 64 * i), 16, device(p), 8'(8'h60 + i))));
        void'(send(p, new_mem_read(host, 32, device(p), 8'(8'h70 + i))));
      end
    end
    waiting = pending_elsewhere(stuck);
    while (!(config_done && waiting == 0) && waited < 10000) begin
      env.wait_cycles(1);
      waited++;
      waiting = pending_elsewhere(stuck);
    end
    check(config_done, $sformatf(
          "configuration reads not all answered while port %0d accepts no completions", stuck));
    check(waiting == 0, $sformatf(
          "%0d TLPs for other ports still waiting while port %0d accepts no completions",
          waiting,
          stuck
          ));
    note($sformatf(
         "worst configuration read took %0d cycles; port %0d took %0d TLPs, %0d reads wait in its model",
         worst_config,
         stuck,
         env.dll[stuck].tx.delivered_count,
         env.dll[stuck].rx.pending.size()
         ));

    // The drive takes its completions again
    note($sformatf("port %0d returns credits again", stuck));
    env.dll[stuck].tx.hold_returns = 1'b0;
    settle();
  endtask
endclass

// Tests of configuration, access control and interrupts, defined after this file
typedef class qps_test_register_reset;
typedef class qps_test_bus_reprogram;
typedef class qps_test_access_control;
typedef class qps_test_intx_aggregate;
typedef class qps_test_intx_behind_credits;
typedef class qps_test_msi_events;

class qps_directed_registry;
  static function qps_test create(string name);
    // The throughput figures are stated for the storage build only
    if (BUILD_NAME != "storage" && name inside {"throughput", "throughput_pool_drained", "slow_drive"})
      return null;
    case (name)
      "throughput": begin
        qps_test_throughput selected = new("throughput");
        return selected;
      end
      "throughput_pool_drained": begin
        qps_test_throughput_pool_drained selected = new();
        return selected;
      end
      "slow_drive": begin
        qps_test_slow_drive selected = new();
        return selected;
      end
      "latency": begin
        qps_test_latency selected = new();
        return selected;
      end
      "back_to_back": begin
        qps_test_back_to_back selected = new();
        return selected;
      end
      "broadcast_slot_empty": begin
        qps_test_broadcast_slot_empty selected = new();
        return selected;
      end
      "digest_header_only": begin
        qps_test_digest_header_only selected = new();
        return selected;
      end
      "config_read_data": begin
        qps_test_config_read_data selected = new();
        return selected;
      end
      "line_accounting": begin
        qps_test_line_accounting selected = new();
        return selected;
      end
      "scan_devices": begin
        qps_test_scan_devices selected = new();
        return selected;
      end
      "nullify_cut_through": begin
        qps_test_nullify_cut_through selected = new();
        return selected;
      end
      "credit_wrap": begin
        qps_test_credit_wrap selected = new();
        return selected;
      end
      "reset_mid_traffic": begin
        qps_test_reset_mid_traffic selected = new();
        return selected;
      end
      "peer_to_peer": begin
        qps_test_peer_to_peer selected = new();
        return selected;
      end
      "stall_trigger": begin
        qps_test_stall_trigger selected = new();
        return selected;
      end
      "truncated_tlp": begin
        qps_test_truncated_tlp selected = new();
        return selected;
      end
      "no_completion_requester": begin
        qps_test_no_completion_requester selected = new();
        return selected;
      end
      "register_reset": begin
        qps_test_register_reset selected = new();
        return selected;
      end
      "bus_reprogram": begin
        qps_test_bus_reprogram selected = new();
        return selected;
      end
      "access_control": begin
        qps_test_access_control selected = new();
        return selected;
      end
      "intx_aggregate": begin
        qps_test_intx_aggregate selected = new();
        return selected;
      end
      "intx_behind_credits": begin
        qps_test_intx_behind_credits selected = new();
        return selected;
      end
      "msi_events": begin
        qps_test_msi_events selected = new();
        return selected;
      end
      default: begin
        qps_test found = qps_regs_registry::create(name);
        return (found != null) ? found : qps_contain_registry::create(name);
      end
    endcase
  endfunction
endclass
