// Traffic generation, tests and their registry
typedef class qps_directed_registry;
typedef class qps_reopen_registry;
typedef class qps_kinds_registry;
typedef class qps_release_registry;
typedef class qps_framing_registry;
typedef class qps_pool_registry;
typedef class qps_poison_registry;
typedef class qps_trigger_registry;
typedef class qps_eop_registry;
typedef class qps_test_error_messages;
typedef class qps_test_nullify_spares;
typedef class qps_test_drain_spares;

// Per-test traffic knobs, randomized once because the solver is slow
class qps_traffic_profile;
  rand int unsigned write_weight;
  rand int unsigned read_weight;
  rand int unsigned message_weight;
  rand int unsigned bad_address_weight;
  rand int unsigned max_bytes;
  rand int unsigned digest_percent;
  rand int unsigned relaxed_percent;
  rand int unsigned id_based_percent;
  rand int unsigned poison_percent;
  rand int unsigned gap_percent;
  rand int unsigned backpressure_percent;
  rand int unsigned split_percent;
  rand int unsigned wide_address_percent;
  rand int unsigned function_percent;

  constraint c_weights {
    write_weight inside {[20 : 60]};
    read_weight inside {[20 : 60]};
    message_weight inside {[0 : 10]};
    bad_address_weight inside {[0 : 6]};
  }
  constraint c_shape {
    max_bytes inside {64, 128, 256, 512};
    digest_percent inside {[0 : 30]};
    relaxed_percent inside {[0 : 30]};
    id_based_percent inside {[0 : 30]};
    poison_percent inside {[0 : 3]};
  }
  constraint c_link {
    gap_percent inside {[0 : 30]};
    backpressure_percent dist {
      0 := 2,
      [1 : 30] :/ 5,
      [31 : 70] :/ 3
    };
    split_percent inside {[0 : 60]};
    wide_address_percent inside {[0 : 100]};
    function_percent inside {[0 : 50]};
  }

  function string sprint();
    return $sformatf(
        "weights w%0d r%0d m%0d bad%0d, max %0d bytes, td %0d%% ro %0d%% ido %0d%% ep %0d%%, gaps %0d%% backpressure %0d%% splits %0d%%",
        write_weight,
        read_weight,
        message_weight,
        bad_address_weight,
        max_bytes,
        digest_percent,
        relaxed_percent,
        id_based_percent,
        poison_percent,
        gap_percent,
        backpressure_percent,
        split_percent
    );
  endfunction
endclass

// Builds random requests from a port toward the other ports
class qps_traffic;
  qps_traffic_profile profile;
  bit [7:0] next_tag[NUM_PORTS];

  function new(qps_traffic_profile profile);
    this.profile = profile;
  endfunction

  // Other functions of a device give ID-based ordering a different ID to pass
  function bit [15:0] requester(int port);
    int function_number = 0;
    if ($urandom_range(99) < profile.function_percent) function_number = $urandom_range(7, 1);
    return (port == 0) ? make_id(0, 0, function_number) :
        qps_address_map::device_id(port, function_number);
  endfunction

  // The configuration agent also requests as 0000 with tags 00 to 1f, so the root complex's
  // traffic keeps out of that range to avoid taking the agent's completions for its own
  function bit [7:0] tag(int port);
    next_tag[port]++;
    if (port == 0 && next_tag[port] < 8'h20) next_tag[port] = 8'h20;
    return next_tag[port];
  endfunction

  // A byte range inside one 4 KB page whose dwords fit in the largest payload
  function void pick_range(output int offset, output int length);
    offset = $urandom_range(4095, 0);
    length = $urandom_range(profile.max_bytes - offset % 4, 1);
    if (offset + length > 4096) length = 4096 - offset;
  endfunction

  // Address a request from this port is meant to reach
  function bit [63:0] target_address(int port, int target, int offset);
    if (target == 0) return qps_address_map::host_address($urandom_range(255, 0)) + 64'(offset);
    if ($urandom_range(99) < profile.wide_address_percent)
      return qps_address_map::prefetch_base(
          target
      ) + 64'($urandom_range(
          1023, 0
      )) * 64'h1000 + 64'(offset);
    return qps_address_map::memory_base(
        target
    ) + 64'($urandom_range(
        1023, 0
    )) * 64'h1000 + 64'(offset);
  endfunction

  // Address that no window claims
  function bit [63:0] hole_address(int offset);
    case ($urandom_range(
        2, 0
    ))
      0: return qps_address_map::memory_limit(1) + 64'h1 + 64'(offset);
      1: return qps_address_map::upstream_prefetch_limit() + 64'h1001 + 64'(offset);
      default: return 64'h0000_0000_1000_0000 + 64'(offset);
    endcase
  endfunction

  function void decorate(qps_tlp tlp);
    tlp.tc = ($urandom_range(99) < 20) ? 3'($urandom_range(7, 1)) : 3'h0;
    tlp.ro = ($urandom_range(99) < profile.relaxed_percent);
    tlp.ns = $urandom_range(1, 0);
    tlp.ido = ($urandom_range(99) < profile.id_based_percent);
    tlp.td = ($urandom_range(99) < profile.digest_percent);
    tlp.digest = $urandom();
    tlp.ep = tlp.has_data() && ($urandom_range(99) < profile.poison_percent);
  endfunction

  // One random request from a port
  function qps_tlp request(int port, int target);
    int offset;
    int length;
    int total = profile.write_weight + profile.read_weight + profile.message_weight +
        profile.bad_address_weight;
    int pick = $urandom_range(total - 1, 0);
    bit [63:0] address;
    qps_tlp tlp;
    pick_range(offset, length);
    address = target_address(port, target, offset);
    if (pick >= profile.write_weight + profile.read_weight + profile.message_weight) begin
      address = hole_address(offset);
      pick = $urandom_range(profile.write_weight + profile.read_weight - 1, 0);
    end
    if (pick < profile.write_weight) begin
      tlp = new_mem_write(address, length, requester(port), $urandom_range(3, 0) == 0);
    end else if (pick < profile.write_weight + profile.read_weight) begin
      tlp = new_mem_read(address, length, requester(port), tag(port), $urandom_range(3, 0) == 0);
    end else begin
      if (port == 0) tlp = new_message(MSG_LOCAL, MSG_VENDOR_1, requester(port), 64'h0, 0);
      else tlp = new_message(MSG_TO_RC, MSG_PM_PME, requester(port));
    end
    decorate(tlp);
    if (tlp.is_msg()) tlp.td = 1'b0;
    return tlp;
  endfunction
endclass

// Reads and writes on every port pair
class qps_test_smoke extends qps_test;
  function new();
    super.new("smoke");
  endfunction

  task send_and_wait(int port, qps_tlp tlp);
    qps_rx_item item = send(port, tlp);
    env.wait_sent(item);
  endtask

  virtual task body();
    bit [15:0] root = qps_address_map::root_id();
    configure();

    // Root complex to every downstream port
    for (int port = 1; port < NUM_PORTS; port++) begin
      qps_report::info($sformatf("%s: port 0 to port %0d", name, port));
      send_and_wait(0, new_mem_write(address_in(port, 0, 64), 64, root));
      send_and_wait(0, new_mem_write(address_in(port, 1, 4096 - 4), 4, root));
      send_and_wait(0, new_mem_write(address_in(port, 1, 256), 512, root));
      send_and_wait(0, new_mem_read(address_in(port, 0, 128), 256, root, 8'(port)));
      send_and_wait(0, new_mem_read(address_in(port, 1, 2), 5, root, 8'(16 + port)));
    end

    // Every downstream port to the root complex
    for (int port = 1; port < NUM_PORTS; port++) begin
      bit [15:0] device = qps_address_map::device_id(port);
      qps_report::info($sformatf("%s: port %0d to port 0", name, port));
      send_and_wait(port, new_mem_write(qps_address_map::host_address(port), 128, device));
      send_and_wait(port, new_mem_write(qps_address_map::host_address(port) + 64'h800, 512, device
                    ));
      send_and_wait(port, new_mem_read(qps_address_map::host_address(port), 64, device, 8'h40));
      send_and_wait(port, new_message(MSG_TO_RC, MSG_PM_PME, device));
    end

    // Every downstream port to every other one
    for (int port = 1; port < NUM_PORTS; port++)
      for (int target = 1; target < NUM_PORTS; target++) begin
        bit [15:0] device = qps_address_map::device_id(port);
        if (target == port) continue;
        qps_report::info($sformatf("%s: port %0d to port %0d", name, port, target));
        send_and_wait(port, new_mem_write(address_in(target, 0, 512), 32, device));
        send_and_wait(port, new_mem_read(address_in(target, 1, 0), 64, device, 8'(target)));
      end
    env.wait_cycles(500);
  endtask
endclass

// Random mixed traffic on every port with backpressure and gaps
class qps_test_random extends qps_test;
  int transactions;
  qps_traffic_profile profile;
  qps_traffic traffic;
  bit hold_source[NUM_PORTS];

  function new(string name = "random");
    super.new(name);
    transactions = 2000;
  endfunction

  // Partners with infinite completion credits, and some with few non-posted credits
  virtual function void setup();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if ($urandom_range(1, 0) == 1) begin
        env.dll[p].tx.init_h[CLASS_CPL] = 0;
        env.dll[p].tx.init_d[CLASS_CPL] = 0;
      end
      if (p != 0 && $urandom_range(1, 0) == 1) env.dll[p].tx.init_h[CLASS_NP] = 2;
      qps_report::info($sformatf(
                       "%s: port %0d partner credits P %0d/%0d NP %0d/%0d CPL %0d/%0d (0 is infinite)",
                       name,
                       p,
                       env.dll[p].tx.init_h[0],
                       env.dll[p].tx.init_d[0],
                       env.dll[p].tx.init_h[1],
                       env.dll[p].tx.init_d[1],
                       env.dll[p].tx.init_h[2],
                       env.dll[p].tx.init_d[2]
                       ));
    end
  endfunction

  // Arbitration weights and ID-based ordering enables, set after every configuration
  task tune_bridges();
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [31:0] control;
      bit [31:0] weights = $urandom();
      write_bridge(p, REG_ARB_WEIGHT0, weights);
      write_bridge(p, REG_ARB_WEIGHT1, 32'($urandom_range(255, 0)));
      control = {22'h0, $urandom_range(1, 0) == 1, $urandom_range(3, 0) != 0, 8'h00};
      write_bridge(p, REG_DEVICE_CONTROL_2, control, 4'b0010);
      qps_report::info($sformatf(
                       "%s: port %0d weights %08h, IDO request %0d completion %0d",
                       name,
                       p,
                       weights,
                       control[8],
                       control[9]
                       ));
    end
  endtask

  task setup_traffic();
    configure();
    tune_bridges();
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.dll[p].tx.backpressure_percent = profile.backpressure_percent;
      env.endpoint[p].split_percent = profile.split_percent;
    end
  endtask

  // Chance for a test to inject an event between transactions
  virtual task between(int count);
  endtask

  virtual task body();
    int count;
    profile = new();
    if (!profile.randomize()) qps_report::error("traffic profile did not randomize");
    void'($value$plusargs("transactions=%d", transactions));
    traffic = new(profile);
    qps_report::info($sformatf("%s: %s", name, profile.sprint()));
    setup_traffic();

    for (count = 0; count < transactions; count++) begin
      int port = $urandom_range(NUM_DOWN, 0);
      int target;
      between(count);
      if (port == 0) target = $urandom_range(NUM_DOWN, 1);
      else if (PEER_TO_PEER && $urandom_range(3, 0) == 0) begin
        target = $urandom_range(NUM_DOWN, 1);
        if (target == port) target = 0;
      end else target = 0;
      if (!env.dll[port].link_up || hold_source[port]) continue;
      void'(env.send(port, traffic.request(port, target), profile.gap_percent));

      // Keep the queues short so the test is not one long burst
      for (int waited = 0; env.dll[port].rx.pending.size() > 8 && waited < 5000; waited++)
      env.wait_cycles(4);
      if (count % 100 == 99) qps_report::info($sformatf("%s: %0d TLPs sent", name, count + 1));
    end
  endtask

  virtual task end_checks();
    env.sb.report_passes(name);
  endtask
endclass

// Random traffic with errors, link events, containment and resets at random times
class qps_test_random_events extends qps_test_random;
  int event_percent;
  int event_count[string];
  bit moved_bus[NUM_PORTS];
  bit closed_window[NUM_PORTS];
  longint last_accept[NUM_PORTS];
  longint progress_limit;

  function new();
    super.new("random_events");
    transactions = 1500;
    event_percent = 3;
    progress_limit = 100_000;
  endfunction

  // Note the last accepted transmit beat of every port, and end a test that has stopped
  // moving. No beat in either direction for the progress limit while TLPs are still owed or
  // waiting to be sent is a hang, which the cycle watchdog would find only much later.
  task watch_progress();
    longint last_progress = qps_report::cycle;
    int sent_before[NUM_PORTS];
    forever begin
      bit waiting = env.sb.outstanding() > 0;
      env.wait_cycles(1);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (env.dll[p].tx.accepted_now) begin
          last_accept[p] = qps_report::cycle;
          last_progress = qps_report::cycle;
        end
        if (env.dll[p].rx.sent_count != sent_before[p]) last_progress = qps_report::cycle;
        sent_before[p] = env.dll[p].rx.sent_count;
        if (env.dll[p].rx.pending.size() > 0) waiting = 1'b1;
      end
      if (!waiting || env.in_reset) last_progress = qps_report::cycle;
      if (qps_report::cycle - last_progress > progress_limit) begin
        qps_report::error($sformatf(
                          "%s: no beat sent or received for %0d cycles, %0d deliveries expected",
                          name,
                          progress_limit,
                          env.sb.outstanding()
                          ));
        env.dump_state();
        foreach (env.sb.pending[i])
        if (i < 8) qps_report::info($sformatf("still expected: %s", env.sb.pending[i].sprint()));
        $display("%s: %0d passed, %0d failed", name, qps_report::passed, qps_report::failed);
        $fatal(1, "%s: no progress", name);
      end
    end
  endtask

  virtual task body();
    for (int p = 0; p < NUM_PORTS; p++) last_accept[p] = -1;
    fork
      watch_progress();
    join_none
    super.body();
  endtask

  virtual task between(int count);
    int pick;
    if ($urandom_range(99) >= event_percent) return;
    check_buffer();
    pick = $urandom_range(99);
    if (pick < 10) malformed();
    else if (pick < 18) poisoned();
    else if (pick < 26) nullified();
    else if (pick < 33) truncated();
    else if (pick < 41) unroutable();
    else if (pick < 47) overflow();
    else if (pick < 55) surprise_down();
    else if (pick < 61) poisoned_armed();
    else if (pick < 67) egress_stall();
    else if (pick < 73) secondary_bus_reset();
    else if (pick < 79) link_disable();
    else if (pick < 89) reprogram();
    else if (pick < 94) reset_switch();
    else upstream_down();
  endtask

  function void count_event(string what);
    if (!event_count.exists(what)) event_count[what] = 0;
    event_count[what]++;
    qps_report::info($sformatf("%s: event %s", name, what));
  endfunction

  // Free plus allocated lines, read while traffic runs
  task check_buffer();
    bit [31:0] value;
    read_bridge(0, REG_BUF_STATUS, value);
    qps_report::check(int'(value[10:0]) + int'(value[26:16]) == 1024, $sformatf(
                      "%s: %0d free plus %0d allocated lines is not 1024",
                      name,
                      value[10:0],
                      value[26:16]
                      ));
  endtask

  function int open_downstream();
    int choices[$];
    for (int p = 1; p < NUM_PORTS; p++)
    if (env.dll[p].link_up && env.model.port_open(p)) choices.push_back(p);
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size() - 1, 0)];
  endfunction

  function int any_port();
    int port = $urandom_range(NUM_DOWN, 0);
    if (!env.dll[port].link_up) port = 0;
    return port;
  endfunction

  function qps_tlp random_request(int port);
    return traffic.request(port, (port == 0) ? $urandom_range(NUM_DOWN, 1) : 0);
  endfunction

  function qps_tlp random_write(int port, int bytes);
    bit [63:0] address = (port == 0) ? address_in($urandom_range(NUM_DOWN, 1), 0, 4096 * $urandom_range(
        255, 0)) : qps_address_map::host_address($urandom_range(255, 0));
    return new_mem_write(address, bytes, traffic.requester(port));
  endfunction

  task wait_item(qps_rx_item item, int limit = 20000);
    int waited = 0;
    while (!item.sent && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
  endtask

  // Release a contained port and wait for its new link
  task release_if_contained(int port);
    bit [31:0] value;
    int waited = 0;
    env.wait_cycles(60);
    if (!env.model.contained[port]) begin
      env.dll[port].enable_link = 1'b1;
      return;
    end
    env.wait_cycles($urandom_range(300, 20));
    read_bridge(port, REG_CTN_STS, value);
    env.dll[port].enable_link = 1'b1;
    write_bridge(port, REG_CTN_STS, 32'h1);
    while (!env.dll[port].link_up && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    qps_report::check(env.dll[port].link_up, $sformatf(
                      "%s: port %0d did not come back after its release", name, port));
  endtask

  task wait_link(int port, bit up, int limit = 20000);
    int waited = 0;
    while (env.dll[port].link_up != up && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    qps_report::check(env.dll[port].link_up == up, $sformatf(
                      "%s: port %0d link still %s after %0d cycles",
                      name,
                      port,
                      up ? "down" : "up",
                      limit
                      ));
  endtask

  // Malformed TLP of a random kind
  task malformed();
    int port = any_port();
    qps_tlp tlp;
    int which = $urandom_range(9, 0);
    count_event("malformed");
    case (which)
      0: tlp = random_write(port, 516);
      1: begin
        tlp = random_write(port, 64);
        tlp.last_be = 4'h0;
      end
      2: begin
        tlp = random_write(port, 4);
        tlp.last_be = 4'hf;
      end
      3: begin
        tlp = random_write(port, 128);
        tlp.address[11:0] = 12'hfc0;
      end
      4: begin
        tlp = new_cfg(1'b0, 1'b0, 16'h0100, 0, 4'hf, 0, traffic.requester(port), 8'h02);
        tlp.tc = 3'h2;
      end
      5: begin
        tlp = random_write(port, 64);
        tlp.frame_extra = ($urandom_range(1, 0) == 0) ? -1 : 1;
      end
      6: begin
        tlp = random_write(port, 16);
        tlp.ftype = TYPE_SWAP;
        tlp.length = 10'd4;
      end

      // Reserved Fmt and Type pairs, which count by dword 0 as received
      7: begin
        tlp = random_request(port);
        if ($urandom_range(1, 0) == 0) tlp.ftype = 5'b00011;
        else tlp.fmt = FMT_PREFIX;

        // Cut the payload to the minimum non-posted data credits of the port. A reserved type
        // with data counts as non-posted, and that allowance grows only while the partner has
        // used half of it, so a longer TLP would wait for credits forever.
        if (tlp.data_credits() > initial_data_credits(port, CLASS_NP)) begin
          tlp.length = 10'(4 * initial_data_credits(port, CLASS_NP));
          tlp.fill_payload(tlp.payload_dwords());
        end
      end
      8: begin
        tlp = new_mem_read(64'h1000, 4, traffic.requester(port), traffic.tag(port));
        tlp.frame_extra = -1;
      end
      default: begin
        tlp = new_mem_read(qps_address_map::host_address($urandom_range(255, 0)) + 64'hffc, 64,
                           traffic.requester(port), traffic.tag(port));
      end
    endcase

    // Requests right behind it meet the containment of a downstream port. Those still queued
    // in the port model when the containment takes the link down go out on the new link.
    void'(send(port, tlp, profile.gap_percent));
    for (int i = $urandom_range(3, 0); i > 0; i--) void'(send(port, random_request(port)));
    for (int waited = 0; !env.dll[port].rx.idle() && env.dll[port].link_up && waited < 20000;
         waited++)
    env.wait_cycles(1);
    if (port != 0) release_if_contained(port);
  endtask

  task poisoned();
    int port = any_port();
    qps_tlp tlp = random_write(port, 4 * $urandom_range(64, 1));
    count_event("poisoned write");
    tlp.ep = 1'b1;
    void'(send(port, tlp, profile.gap_percent));
  endtask

  task nullified();
    int port = any_port();
    qps_rx_item item = new(random_request(port));
    count_event("nullified TLP");
    item.nullify = 1'b1;
    item.gap_percent = profile.gap_percent;
    env.send_item(port, item);
  endtask

  // A TLP whose last beat comes after the gap limit
  task truncated();
    int port = any_port();
    qps_rx_item item = new(random_write(port, 256));
    count_event("truncated TLP");
    item.stall_before_last = $urandom_range(100, 70);
    env.send_item(port, item);
    wait_item(item);
    if (port != 0) release_if_contained(port);
  endtask

  // Requests and messages that nothing claims, and a completion for nobody
  task unroutable();
    int port = any_port();
    bit [15:0] id = traffic.requester(port);
    qps_tlp tlp;
    count_event("unroutable");
    void'(send(port, new_mem_read(traffic.hole_address(0), 64, id, traffic.tag(port))));
    void'(send(port, new_mem_write(traffic.hole_address(64), 32, id)));
    void'(send(port, new_cfg(1'b1, 1'b0, make_id(qps_address_map::last_bus() + 1, 0, 0), 0, 4'hf,
                             0, id, traffic.tag(port))));
    if (port == 0) begin
      tlp = new_mem_read(0, 4, make_id(qps_address_map::last_bus() + 9, 0, 0), 8'h20);
      void'(send(0, new_completion(tlp, id, CPL_SC, 4, 0, 0)));
    end else void'(send(port, new_message(MSG_BCAST, MSG_PME_TURN_OFF, id)));
  endtask

  // TLP beyond the credits while an egress holds them
  task overflow();
    int port = any_port();
    int target = (port == 0) ? $urandom_range(NUM_DOWN, 1) : 0;
    qps_rx_item item;
    int waited = 0;
    if (target != 0 && closed_window[target]) return;
    count_event($sformatf("overflow at port %0d", port));
    env.dll[target].tx.stall = 1'b1;
    for (int i = 0; i <= initial_header_credits(port, CLASS_NP); i++) begin
      bit [63:0] address = (port == 0) ? address_in(target, 0, 64 * i) :
          qps_address_map::host_address(i);
      item = new(new_mem_read(address, 4, traffic.requester(port), traffic.tag(port)));
      item.overflow = (i == initial_header_credits(port, CLASS_NP));
      env.send_item(port, item);
    end
    while (!item.sent && waited < 3000) begin
      env.wait_cycles(1);
      waited++;
    end

    // Credits came back meanwhile, so the overflow is not reached; withdraw it unsent
    if (!item.sent && env.dll[port].rx.current != item) begin
      foreach (env.dll[port].rx.pending[i])
      if (env.dll[port].rx.pending[i] == item) begin
        env.dll[port].rx.pending.delete(i);
        break;
      end
      qps_report::info($sformatf("%s: overflow at port %0d not reached", name, port));
    end
    env.wait_cycles(100);
    env.dll[target].tx.stall = 1'b0;
    if (port != 0) release_if_contained(port);
  endtask

  // Surprise link-down while a 512-byte write is cut through toward the port
  task surprise_down();
    int port = open_downstream();
    qps_rx_item write;
    if (port < 0) return;
    count_event("surprise link-down");
    if ($urandom_range(3, 0) == 0) write_bridge(port, REG_CTN_CTL, 32'h0000_001f);
    else write_bridge(port, REG_CTN_CTL, 32'h0000_021f);
    for (int i = 0; i < 3; i++) void'(send(0, random_request(0)));
    void'(send(0, new_mem_read(address_in(port, 1, 64), 128, traffic.requester(0), traffic.tag(0))
          ));
    void'(send(port, random_request(port)));
    write = send(0, new_mem_write(address_in(port, 1, 4096), 512, traffic.requester(0)), 10);
    for (int waited = 0; write.start_cycle == 0 && !write.sent && waited < 20000; waited++)
    env.wait_cycles(1);
    env.wait_cycles($urandom_range(20, 0));
    env.dll[port].enable_link = 1'b0;
    env.wait_cycles($urandom_range(400, 40));
    release_if_contained(port);
    wait_link(port, 1'b1);
  endtask

  // Poisoned posted write on an armed port
  task poisoned_armed();
    int port = open_downstream();
    qps_tlp tlp;
    qps_rx_item item;
    if (port < 0) return;
    count_event("poisoned write on an armed port");
    write_bridge(port, REG_CTN_CTL, 32'h0000_031f);
    tlp = random_write(port, 4 * $urandom_range(32, 1));
    tlp.ep = 1'b1;
    item = send(port, tlp, profile.gap_percent);
    wait_item(item);
    release_if_contained(port);
    write_bridge(port, REG_CTN_CTL, 32'h0000_021f);
  endtask

  // Egress stall timer fires on a drive that stops taking beats
  task egress_stall();
    int port = open_downstream();
    int timeout = 400;
    longint stall_cycle;
    longint timer_start;
    longint first_sop;
    longint disable_cycle = -1;
    qps_rx_item first;
    if (port < 0) return;
    count_event("egress stall");
    write_bridge(port, REG_STALL_TIMEOUT, timeout);
    for (int waited = 0; !env.dll[port].rx.idle() && waited < 20000; waited++) env.wait_cycles(1);
    env.dll[port].tx.stall = 1'b1;
    stall_cycle = qps_report::cycle;

    // A TLP already waiting on the drive's credits runs the timer from the last accepted beat
    timer_start = (last_accept[port] >= 0) ? last_accept[port] : stall_cycle;
    first = send(0, new_mem_write(address_in(port, 0, 64), 256, traffic.requester(0)));
    void'(send(0, new_mem_read(address_in(port, 0, 64), 64, traffic.requester(0), traffic.tag(0))));
    void'(send(0, new_mem_write(address_in(port, 1, 64), 64, traffic.requester(0))));
    wait_item(first);
    first_sop = first.start_cycle;

    // The model learns of the trigger when the port closes, at most 16 cycles after it
    for (int waited = 0; waited < timeout + 600 && disable_cycle < 0; waited++) begin
      env.wait_cycles(1);
      if (env.dll[port].vif.cb.link_disable === 1'b1) disable_cycle = qps_report::cycle;
    end
    qps_report::check(disable_cycle >= timer_start + timeout &&
                          disable_cycle <= first_sop + timeout + 32 + 16 + 16, $sformatf(
                      "%s: stall of port %0d from cycle %0d (last beat %0d) closed it at %0d, expected %0d to %0d",
                      name,
                      port,
                      stall_cycle,
                      last_accept[port],
                      disable_cycle,
                      timer_start + timeout,
                      first_sop + timeout + 64
                      ));
    if (disable_cycle >= 0) begin
      env.model.set_error(port, KIND_STALL);
      env.model.trigger(port, TRIGGER_STALL, qps_report::cycle);
    end
    env.wait_cycles(50);
    env.dll[port].tx.stall = 1'b0;
    release_if_contained(port);
    write_bridge(port, REG_STALL_TIMEOUT, 32'h0001_0000);
  endtask

  task secondary_bus_reset();
    int port = open_downstream();
    if (port < 0) return;
    count_event("Secondary Bus Reset");
    for (int i = 0; i < 3; i++) void'(send(0, random_request(0)));
    write_bridge(port, REG_BRIDGE_CONTROL, 32'h0040_0000, 4'h4);
    wait_link(port, 1'b0);
    env.wait_cycles($urandom_range(300, 20));
    write_bridge(port, REG_BRIDGE_CONTROL, 32'h0, 4'h4);
    wait_link(port, 1'b1);
  endtask

  task link_disable();
    int port = open_downstream();
    if (port < 0) return;
    count_event("Link Disable");
    for (int i = 0; i < 3; i++) void'(send(0, random_request(0)));
    write_bridge(port, REG_LINK_CONTROL, 32'h0000_0010, 4'h1);
    wait_link(port, 1'b0);
    env.wait_cycles($urandom_range(300, 20));
    write_bridge(port, REG_LINK_CONTROL, 32'h0, 4'h1);
    wait_link(port, 1'b1);
  endtask

  // Move a port's bus numbers or close its memory window, or put them back
  task reprogram();
    int port = $urandom_range(NUM_DOWN, 1);
    int waited = 0;

    // A TLP received while the write is in flight may see either value, so none is sent then
    while (!(env.quiet() && env.sb.outstanding() == 0) && waited < 30000) begin
      env.wait_cycles(1);
      waited++;
    end
    qps_report::check(waited < 30000, $sformatf(
                      "%s: traffic did not settle before reprogramming port %0d, %0d deliveries expected",
                      name,
                      port,
                      env.sb.outstanding()
                      ));
    if ($urandom_range(1, 0) == 0) begin
      int secondary = moved_bus[port] ? qps_address_map::secondary_bus(port) : 100 + 4 * port;
      count_event(moved_bus[port] ? "bus numbers restored" : "bus numbers moved");
      write_bridge(port, REG_BUS, {
                   8'h00, 8'(secondary + 3), 8'(secondary), 8'(qps_address_map::internal_bus)});
      moved_bus[port] = !moved_bus[port];
    end else begin
      bit [63:0] base = qps_address_map::memory_base(port);
      bit [63:0] limit = qps_address_map::memory_limit(port);
      count_event(closed_window[port] ? "window opened" : "window closed");
      if (closed_window[port])
        write_bridge(port, REG_MEMORY, {limit[31:20], 4'h0, base[31:20], 4'h0});
      else write_bridge(port, REG_MEMORY, {16'h0000, 16'hfff0});
      closed_window[port] = !closed_window[port];
    end
  endtask

  task restart();
    for (int p = 0; p < NUM_PORTS; p++) begin
      moved_bus[p] = 1'b0;
      closed_window[p] = 1'b0;
      env.dll[p].enable_link = 1'b1;
    end
    env.cfg.primary_bus = 0;
    env.wait_links_up(20000);
    setup_traffic();
  endtask

  // rst_n under traffic, with a configuration read queued for the first cycle after
  task reset_switch();
    bit [31:0] value;
    count_event("rst_n");
    fork
      env.reset();
    join_none
    env.wait_cycles(2);
    env.cfg.primary_bus = 0;
    read_bridge(0, 12'h000, value);
    restart();
  endtask

  task upstream_down();
    bit [31:0] value;
    count_event("upstream link-down");
    env.dll[0].enable_link = 1'b0;
    env.flush_traffic();
    env.wait_cycles($urandom_range(60, 20));
    env.flush_traffic();
    env.dll[0].enable_link = 1'b1;
    env.cfg.primary_bus = 0;
    read_bridge(0, 12'h000, value);
    restart();
  endtask

  virtual task end_checks();
    super.end_checks();
    check_buffer();
    foreach (event_count[what])
    qps_report::info($sformatf("%s: %0d x %s", name, event_count[what], what));
  endtask
endclass

// Reset values and write masks of every bridge register
class qps_test_config_regs extends qps_test;
  function new();
    super.new("config_regs");
  endfunction

  // Bits whose writes would reset or disable links
  function bit [31:0] unsafe_bits(int offset);
    case (offset)
      12'h03c: return 32'h0040_0000;
      12'h050: return 32'h0000_0010;
      REG_CTN_STS: return 32'h0000_0001;
      REG_LOG_CTL: return 32'h0000_0300;
      REG_STALL_TIMEOUT: return 32'hffff_ffff;
      default: return 32'h0;
    endcase
  endfunction

  task read_all(int port);
    bit [31:0] value;
    for (int offset = 0; offset < 12'h190; offset += 4) read_bridge(port, offset, value);
    for (int i = 0; i < 16; i++) read_bridge(port, 12'h190 + 4 * $urandom_range(12'h39b, 0), value);
  endtask

  task write_all(int port);
    bit [31:0] value;
    for (int offset = 0; offset < 12'h190; offset += 4) begin
      bit [31:0] pattern = $urandom();
      bit [ 3:0] be = ($urandom_range(3, 0) == 0) ? 4'($urandom()) : 4'hf;
      pattern &= ~unsafe_bits(offset);
      if (port == 0 && offset == REG_BUS) continue;
      write_bridge(port, offset, pattern, be);
      read_bridge(port, offset, value);
      write_bridge(port, offset, 32'h0 & ~unsafe_bits(offset), be);
      read_bridge(port, offset, value);
    end
  endtask

  virtual task body();
    bit [31:0] value;

    // Reset values of the upstream bridge, then of the downstream bridges behind it
    qps_report::info($sformatf("%s: reset values of port 0", name));
    read_all(0);
    env.cfg.primary_bus  = qps_address_map::primary_bus;
    env.cfg.internal_bus = qps_address_map::internal_bus;
    write_bridge(0, REG_BUS, {
                 8'h0,
                 8'(qps_address_map::last_bus()),
                 8'(qps_address_map::internal_bus),
                 8'(qps_address_map::primary_bus)
                 });
    for (int port = 1; port < NUM_PORTS; port++) begin
      qps_report::info($sformatf("%s: reset values of port %0d", name, port));
      read_all(port);
    end

    // Write patterns and read them back
    for (int port = 0; port < NUM_PORTS; port++) begin
      qps_report::info($sformatf("%s: write masks of port %0d", name, port));
      write_all(port);
    end

    // Type 0 requests to other devices and Type 1 to missing bridges get UR
    configure();
    for (int device = 1; device < 32; device += 7) begin
      bit [2:0] status;
      env.cfg.access(1'b0, 1'b0, make_id(qps_address_map::primary_bus, device, 0), 0, 4'hf, 0,
                     value, status);
    end
    for (int device = NUM_DOWN; device < 32; device += 5) begin
      bit [2:0] status;
      env.cfg.access(1'b1, 1'b0, make_id(qps_address_map::internal_bus, device, 0), 0, 4'hf, 0,
                     value, status);
    end
  endtask
endclass

// Requests that nothing claims, and TLPs the switch refuses
class qps_test_unsupported extends qps_test;
  function new();
    super.new("unsupported");
  endfunction

  task send_and_wait(int port, qps_tlp tlp);
    qps_rx_item item = send(port, tlp);
    env.wait_sent(item);
    env.wait_cycles(20);
  endtask

  virtual task body();
    bit [15:0] root = qps_address_map::root_id();
    bit [31:0] value;
    qps_tlp tlp;
    configure();

    // Memory holes and addresses outside the upstream windows
    qps_report::info($sformatf("%s: memory requests nothing claims", name));
    send_and_wait(0, new_mem_read(qps_address_map::memory_limit(1) + 64'h100, 16, root, 8'h01));
    send_and_wait(0, new_mem_write(qps_address_map::memory_limit(1) + 64'h100, 16, root));
    send_and_wait(0, new_mem_read(64'h0000_0000_2000_0000, 4, root, 8'h02));
    send_and_wait(0, new_mem_read(
                  qps_address_map::upstream_prefetch_limit() + 64'h1, 64, root, 8'h03, 1'b1));
    tlp = new_mem_read(0, 4, root, 8'h04);
    tlp.first_be = 4'h0;
    send_and_wait(0, tlp);

    // I/O, locked reads and AtomicOps that nothing claims
    tlp = new_mem_read(address_in(1, 0, 0), 4, root, 8'h05);
    tlp.ftype = TYPE_IO;
    tlp.address = 64'h1000;
    send_and_wait(0, tlp);
    tlp = new_mem_write(address_in(1, 0, 0), 4, root);
    tlp.ftype = TYPE_IO;
    tlp.address = 64'h1000;
    tlp.tag = 8'h06;
    send_and_wait(0, tlp);
    tlp = new_mem_read(address_in(1, 0, 8), 8, root, 8'h07);
    tlp.ftype = TYPE_MEM_LOCKED;
    send_and_wait(0, tlp);
    tlp = new_mem_write(64'h0000_0000_2000_0010, 8, root);
    tlp.ftype = TYPE_FETCH_ADD;
    tlp.tag = 8'h08;
    send_and_wait(0, tlp);
    tlp = new_mem_write(64'h0000_0000_2000_0020, 16, root);
    tlp.ftype = TYPE_CAS;
    tlp.tag = 8'h09;
    send_and_wait(0, tlp);

    // Configuration requests that route nowhere or arrive downstream
    qps_report::info($sformatf("%s: configuration requests nothing claims", name));
    send_and_wait(
        0, new_cfg(
        1'b1, 1'b0, make_id(qps_address_map::secondary_bus(1), 1, 0), 0, 4'hf, 0, root, 8'h0a));
    send_and_wait(
        0, new_cfg(
        1'b1, 1'b0, make_id(qps_address_map::last_bus() + 1, 0, 0), 0, 4'hf, 0, root, 8'h0b));
    send_and_wait(
        0, new_cfg(
        1'b1, 1'b0, make_id(qps_address_map::secondary_bus(1), 0, 0), 0, 4'hf, 0, root, 8'h0c));
    send_and_wait(0, new_cfg(
                  1'b1,
                  1'b1,
                  make_id(
                      qps_address_map::secondary_bus(1) + 1, 0, 0
                  ),
                  12'h10,
                  4'hf,
                  32'h1234_5678,
                  root,
                  8'h0d
                  ));
    send_and_wait(1, new_cfg(
                  1'b0,
                  1'b0,
                  make_id(
                      qps_address_map::internal_bus, 0, 0
                  ),
                  0,
                  4'hf,
                  0,
                  qps_address_map::device_id(
                      1
                  ),
                  8'h0e
                  ));

    // Requests a downstream port aims at its own window, and peer traffic
    qps_report::info($sformatf("%s: downstream requests", name));
    for (int port = 1; port < NUM_PORTS; port++) begin
      bit [15:0] device = qps_address_map::device_id(port);
      int peer_port = (port % NUM_DOWN) + 1;
      send_and_wait(port, new_mem_read(address_in(port, 0, 64), 32, device, 8'h10));
      send_and_wait(port, new_mem_write(address_in(port, 1, 64), 32, device));
      send_and_wait(port, new_mem_write(address_in(peer_port, 0, 0), 8, device));
      send_and_wait(port, new_mem_read(address_in(peer_port, 0, 0), 8, device, 8'h11));
      send_and_wait(port, new_message(MSG_BCAST, MSG_PME_TURN_OFF, device));
      send_and_wait(port, new_message(MSG_LOCAL, MSG_VENDOR_0, device));
      send_and_wait(port, new_message(MSG_LOCAL, MSG_VENDOR_1, device));
      send_and_wait(port, new_message(MSG_TO_RC, MSG_ERR_NONFATAL, device));
    end

    // Messages and completions from the root complex that route nowhere
    qps_report::info($sformatf("%s: upstream messages and completions", name));
    send_and_wait(0, new_message(MSG_TO_RC, MSG_PM_PME, root));
    send_and_wait(0, new_message(MSG_GATHER, MSG_PME_TO_ACK, root));
    send_and_wait(0, new_message(MSG_LOCAL, MSG_VENDOR_0, root));
    send_and_wait(0, new_message(
                  MSG_BY_ID, MSG_VENDOR_1, root, {8'(qps_address_map::last_bus() + 5), 56'h0}));
    send_and_wait(0, new_message(MSG_BCAST, MSG_PME_TURN_OFF, root));
    tlp = new_mem_read(0, 4, make_id(qps_address_map::last_bus() + 3, 0, 0), 8'h20);
    send_and_wait(0, new_completion(tlp, root, CPL_SC, 4, 0, 0));
    tlp = new_mem_read(0, 4, make_id(qps_address_map::internal_bus, 1, 0), 8'h21);
    send_and_wait(0, new_completion(tlp, root, CPL_UR, 4, 0, 0));

    // Enables cleared: Memory Space on port 1, Bus Master on the last port
    qps_report::info($sformatf("%s: enables cleared", name));
    write_bridge(1, REG_COMMAND, 32'h0000_0004);
    send_and_wait(0, new_mem_read(address_in(1, 0, 0), 4, root, 8'h30));
    send_and_wait(0, new_mem_write(address_in(1, 1, 0), 4, root));
    write_bridge(NUM_DOWN, REG_COMMAND, 32'h0000_0002);
    send_and_wait(NUM_DOWN, new_mem_read(
                  qps_address_map::host_address(0), 4, qps_address_map::device_id(NUM_DOWN), 8'h31
                  ));
    send_and_wait(NUM_DOWN, new_mem_write(
                  qps_address_map::host_address(0), 4, qps_address_map::device_id(NUM_DOWN)));
    env.wait_cycles(300);

    // Error status that the drops set
    for (int port = 0; port < NUM_PORTS; port++) begin
      read_bridge(port, REG_ERR_STS, value);
      read_bridge(port, REG_DEVICE_CONTROL, value);
      read_bridge(port, REG_COMMAND, value);
      read_bridge(port, REG_SECONDARY_STATUS, value);
    end
  endtask
endclass

// Malformed, overflowing and truncated TLPs, with containment of downstream ports
class qps_test_malformed extends qps_test;
  function new();
    super.new("malformed");
  endfunction

  task send_and_wait(int port, qps_tlp tlp, int stall = 0);
    qps_rx_item item = new(tlp);
    item.stall_before_last = stall;
    env.send_item(port, item);
    env.wait_sent(item);
    env.wait_cycles(40);
  endtask

  // Release a contained port and wait for its link
  task release_port(int port);
    bit [31:0] value;
    read_bridge(port, REG_CTN_STS, value);
    write_bridge(port, REG_CTN_STS, 32'h1);
    env.wait_links_up(20000);
    read_bridge(port, REG_CTN_STS, value);
  endtask

  // Malformed TLPs, one of each check
  function qps_tlp bad_tlp(int which, int port, int target);
    bit [15:0] requester = (port == 0) ? qps_address_map::root_id() : qps_address_map::device_id(
        port
    );
    bit [63:0] address = (port == 0) ? address_in(
        target, 0, 256
    ) : qps_address_map::host_address(
        1
    ) + 64'h100;
    qps_tlp tlp;
    case (which)
      0: begin
        tlp = new_mem_write(address, 516, requester);
      end
      1: begin
        tlp = new_mem_write(address, 64, requester);
        tlp.last_be = 4'h0;
      end
      2: begin
        tlp = new_mem_read(address, 4, requester, 8'h01);
        tlp.last_be = 4'hf;
      end
      3: begin
        tlp = new_mem_write({address[63:12], 12'hfc0}, 128, requester);
      end
      4: begin
        tlp = new_cfg(1'b0, 1'b0, 16'h0100, 0, 4'hf, 0, requester, 8'h02);
        tlp.tc = 3'h2;
      end
      5: begin
        tlp = new_mem_write(address, 64, requester);
        tlp.frame_extra = ($urandom_range(1, 0) == 0) ? -1 : 1;
      end
      default: begin
        tlp = new_mem_write(address, 16, requester);
        tlp.ftype = TYPE_SWAP;
        tlp.length = 10'd4;
      end
    endcase
    return tlp;
  endfunction

  virtual task body();
    bit [31:0] value;
    configure();

    // Upstream port: dropped and logged, never contained
    qps_report::info($sformatf("%s: malformed TLPs at port 0", name));
    for (int which = 0; which < 7; which++) send_and_wait(0, bad_tlp(which, 0, 1));

    // Downstream ports: each malformed TLP contains the port
    for (int port = 1; port < NUM_PORTS; port++) begin
      int which = $urandom_range(6, 0);
      qps_report::info($sformatf("%s: malformed TLP %0d at port %0d", name, which, port));
      send_and_wait(port, bad_tlp(which, port, 0));
      env.wait_cycles(200);
      release_port(port);
    end

    // Truncated by the gap limit
    qps_report::info($sformatf("%s: truncated TLPs", name));
    send_and_wait(0, new_mem_write(address_in(1, 0, 0), 256, qps_address_map::root_id()), 80);
    send_and_wait(1, new_mem_write(
                  qps_address_map::host_address(2), 256, qps_address_map::device_id(1)), 90);
    env.wait_cycles(200);
    release_port(1);

    // Receiver overflow: stall an egress so no credit comes back, then exceed the credits
    for (int port = 0; port < NUM_PORTS; port += NUM_DOWN) begin
      int target = (port == 0) ? 1 : 0;
      qps_rx_item item;
      qps_report::info($sformatf("%s: overflow at port %0d", name, port));
      env.dll[target].tx.stall = 1'b1;
      for (int i = 0; i <= initial_header_credits(port, 1); i++) begin
        qps_tlp tlp = (port == 0) ? new_mem_read(
            address_in(1, 0, 64 * i), 4, qps_address_map::root_id(), 8'(i)
        ) : new_mem_read(
            qps_address_map::host_address(i), 4, qps_address_map::device_id(port), 8'(i)
        );
        item = new(tlp);
        item.overflow = (i == initial_header_credits(port, 1));
        env.send_item(port, item);
      end
      env.wait_sent(item, 20000);
      env.wait_cycles(100);
      env.dll[target].tx.stall = 1'b0;
      env.wait_cycles(2000);
      if (port != 0) release_port(port);
    end
    env.wait_cycles(500);
    for (int port = 0; port < NUM_PORTS; port++) begin
      read_bridge(port, REG_ERR_STS, value);
      read_bridge(port, REG_CTN_STS, value);
    end
  endtask
endclass

// Surprise link-down, Link Disable and Secondary Bus Reset under traffic
class qps_test_containment extends qps_test;
  function new();
    super.new("containment");
  endfunction

  int serial;

  // Reads and writes from the root complex toward one port, and reads from it, each one unique
  task traffic(int port, int count);
    bit [15:0] root = qps_address_map::root_id();
    for (int i = 0; i < count; i++) begin
      serial++;
      void'(send(
          0, new_mem_read(address_in(port, serial % 2, 256 * serial), 64, root, 8'(serial))
      ));
      void'(send(0, new_mem_write(address_in(port, 0, 4096 * 16 + 512 * serial), 512, root), 20));
      void'(send(
          port,
          new_mem_read(
              qps_address_map::host_address(
                  serial
              ),
              128,
              qps_address_map::device_id(
                  port
              ),
              8'(serial))
      ));
    end
  endtask

  task wait_port_state(int port, bit up, int limit = 20000);
    int waited = 0;
    while (env.dll[port].link_up != up && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    qps_report::check(env.dll[port].link_up == up, $sformatf(
                      "port %0d: link still %s after %0d cycles", port, up ? "down" : "up", limit));
  endtask

  task release_port(int port);
    bit [31:0] value;
    read_bridge(port, REG_CTN_STS, value);
    read_bridge(port, REG_ERR_STS, value);
    write_bridge(port, REG_CTN_STS, 32'h1);
    wait_port_state(port, 1'b1);
  endtask

  virtual task body();
    bit [31:0] value;
    qps_rx_item write;
    bit [15:0] root = qps_address_map::root_id();
    configure();

    // Surprise link-down of port 1 while a 512-byte write is cut through
    qps_report::info($sformatf("%s: surprise link-down of port 1", name));
    env.dll[1].tx.backpressure_percent = 30;
    traffic(1, 6);
    write = send(0, new_mem_write(address_in(1, 1, 0), 512, root), 10);
    while (write.start_cycle == 0 || qps_report::cycle < write.start_cycle + 4) env.wait_cycles(1);
    env.dll[1].enable_link = 1'b0;
    env.wait_cycles(400);

    // Requests toward the contained port are answered
    traffic(1, 2);
    env.wait_cycles(400);
    env.dll[1].enable_link = 1'b1;
    env.wait_cycles(100);
    release_port(1);
    traffic(1, 4);
    env.wait_cycles(600);

    // Link Disable of bridge 2 is a plain link-down with UR answers
    qps_report::info($sformatf("%s: Link Disable of port 2", name));
    traffic(2, 4);
    env.wait_cycles(30);
    write_bridge(2, REG_LINK_CONTROL, 32'h0000_0010, 4'h1);
    wait_port_state(2, 1'b0);
    traffic(2, 2);
    env.wait_cycles(400);
    write_bridge(2, REG_LINK_CONTROL, 32'h0, 4'h1);
    wait_port_state(2, 1'b1);
    traffic(2, 2);
    env.wait_cycles(600);

    // Secondary Bus Reset of the last bridge
    qps_report::info($sformatf("%s: Secondary Bus Reset of port %0d", name, NUM_DOWN));
    traffic(NUM_DOWN, 3);
    write_bridge(NUM_DOWN, REG_BRIDGE_CONTROL, 32'h0040_0000, 4'h4);
    wait_port_state(NUM_DOWN, 1'b0);
    env.wait_cycles(300);
    write_bridge(NUM_DOWN, REG_BRIDGE_CONTROL, 32'h0, 4'h4);
    wait_port_state(NUM_DOWN, 1'b1);
    traffic(NUM_DOWN, 2);
    env.wait_cycles(600);

    // Containment answering with UR, then the status registers
    qps_report::info($sformatf("%s: surprise link-down of port 1 with UR answers", name));
    write_bridge(1, REG_CTN_CTL, 32'h0000_001f);
    traffic(1, 3);
    env.wait_cycles(50);
    env.dll[1].enable_link = 1'b0;
    env.wait_cycles(300);
    traffic(1, 1);
    env.wait_cycles(300);
    env.dll[1].enable_link = 1'b1;
    release_port(1);
    env.wait_cycles(300);
    for (int port = 0; port < NUM_PORTS; port++) begin
      read_bridge(port, REG_CTN_STS, value);
      read_bridge(port, REG_ERR_STS, value);
      read_bridge(port, REG_SLOT_CONTROL, value);
    end
  endtask
endclass

// rst_n and upstream link-down in mid-traffic, with an access in the first cycle after each
class qps_test_reset extends qps_test;
  function new();
    super.new("reset");
  endfunction

  int serial;

  task traffic(int count);
    bit [15:0] root = qps_address_map::root_id();
    for (int i = 0; i < count; i++)
      for (int port = 1; port < NUM_PORTS; port++) begin
        serial++;
        void'(send(0, new_mem_write(address_in(port, 0, 512 * serial), 256, root), 10));
        void'(send(0, new_mem_read(address_in(port, 1, 64 * serial), 64, root, 8'(serial))));
        void'(send(
            port,
            new_mem_write(
                qps_address_map::host_address(serial), 128, qps_address_map::device_id(port))
        ));
      end
  endtask

  // Queue a read before the link is up, so it goes out in the first cycle of link-up
  task first_access();
    bit [31:0] value;
    env.cfg.primary_bus = 0;
    read_bridge(0, 12'h000, value);
  endtask

  virtual task body();
    configure();
    qps_report::info($sformatf("%s: rst_n in mid-traffic", name));
    traffic(4);
    env.wait_cycles($urandom_range(120, 20));
    fork
      env.reset();
    join_none
    env.wait_cycles(2);
    first_access();
    env.wait_links_up();
    configure();
    traffic(3);
    env.wait_cycles(800);

    qps_report::info($sformatf("%s: upstream link-down in mid-traffic", name));
    traffic(4);
    env.wait_cycles($urandom_range(120, 20));
    env.dll[0].enable_link = 1'b0;
    env.flush_traffic();
    env.wait_cycles(40);
    env.flush_traffic();
    env.dll[0].enable_link = 1'b1;
    first_access();
    env.wait_links_up();
    configure();
    traffic(3);
    env.wait_cycles(800);
  endtask
endclass

class qps_test_registry;
  static function qps_test create(virtual qps_ctrl_if ctrl, virtual qps_port_if vifs[NUM_PORTS]);
    string   name;
    qps_test test;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    case (name)
      "smoke": begin
        qps_test_smoke selected = new();
        test = selected;
      end
      "random": begin
        qps_test_random selected = new();
        test = selected;
      end
      "random_events": begin
        qps_test_random_events selected = new();
        test = selected;
      end
      "config_regs": begin
        qps_test_config_regs selected = new();
        test = selected;
      end
      "unsupported": begin
        qps_test_unsupported selected = new();
        test = selected;
      end
      "malformed": begin
        qps_test_malformed selected = new();
        test = selected;
      end
      "containment": begin
        qps_test_containment selected = new();
        test = selected;
      end
      "reset": begin
        qps_test_reset selected = new();
        test = selected;
      end
      "error_messages": begin
        qps_test_error_messages selected = new();
        test = selected;
      end
      "nullify_spares": begin
        qps_test_nullify_spares selected = new();
        test = selected;
      end
      "drain_spares": begin
        qps_test_drain_spares selected = new();
        test = selected;
      end
      default: begin
        test = qps_directed_registry::create(name);
        if (test == null) test = qps_reopen_registry::create(name);
        if (test == null) test = qps_kinds_registry::create(name);
        if (test == null) test = qps_release_registry::create(name);
        if (test == null) test = qps_framing_registry::create(name);
        if (test == null) test = qps_pool_registry::create(name);
        if (test == null) test = qps_poison_registry::create(name);
        if (test == null) test = qps_trigger_registry::create(name);
        if (test == null) test = qps_eop_registry::create(name);
        if (test == null) $fatal(1, "unknown test %s", name);
      end
    endcase
    test.ctrl = ctrl;
    test.vifs = vifs;
    return test;
  endfunction
endclass
