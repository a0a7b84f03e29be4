// Routing tests

// Expected fate of one TLP, keyed by its requester ID and tag
typedef struct {
  string what;
  int source;
  int target;
  bit answered;
  bit [2:0] status;
  bit completion;
} route_plan_t;

virtual class qps_route_test extends qps_directed_test;
  localparam int BROADCAST = -2;
  localparam int NOWHERE = -1;

  route_plan_t plan[int];
  int arrivals[int];
  int arrival_port[int];
  int answers[int];
  int answer_port[int];
  bit [2:0] answer_status[int];
  bit [7:0] next_tag;
  int outcomes;

  function new(string name);
    super.new(name);
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    int key = {tlp.requester_id, tlp.tag};
    super.on_delivered(port, tlp);
    if (!plan.exists(key)) return;
    if (tlp.is_cpl() && !plan[key].completion) begin
      if (!answers.exists(key)) answers[key] = 0;
      answers[key]++;
      answer_port[key] = port;
      answer_status[key] = tlp.status;
    end else begin
      if (!arrivals.exists(key)) arrivals[key] = 0;
      arrivals[key]++;
      arrival_port[key] = port;
    end
  endfunction

  // Requester ID of the traffic a port sends, kept apart from the configuration agent
  function bit [15:0] source_id(int port);
    return (port == 0) ? make_id(0, 5, 0) : device(port);
  endfunction

  // Queue a TLP with its expected fate: the port it leaves on, and for a request the answer
  function void route(int source, qps_tlp tlp, int target, string what, bit answered = 1'b0,
                      bit [2:0] status = CPL_SC);
    route_plan_t entry;
    int key;
    tlp.tag = next_tag;
    next_tag++;
    key = {tlp.requester_id, tlp.tag};
    if (plan.exists(key)) begin
      check(1'b0, $sformatf("%s: tag %02h reused within one batch", what, tlp.tag));
      return;
    end
    entry.what = what;
    entry.source = source;
    entry.target = target;
    entry.answered = answered;
    entry.status = status;
    entry.completion = tlp.is_cpl();
    plan[key] = entry;
    void'(send(source, tlp));
  endfunction

  // A posted request or message: forwarded to the target, or dropped when the target is NOWHERE
  function void posted(int source, qps_tlp tlp, int target, string what);
    route(source, tlp, target, what);
  endfunction

  // A non-posted request: forwarded and completed by the device there, or answered by the switch
  function void request(int source, qps_tlp tlp, int target, string what,
                        bit [2:0] status = CPL_UR, bit completed = 1'b1);
    if (target == NOWHERE) route(source, tlp, NOWHERE, what, 1'b1, status);
    else route(source, tlp, target, what, completed, CPL_SC);
  endfunction

  // A memory write and a read at one address, with the same fate
  function void write_and_read(int source, bit [63:0] address, int target, string what,
                               bit [2:0] status = CPL_UR);
    posted(source, new_mem_write(address, 4, source_id(source)), target, {"write ", what});
    request(source, new_mem_read(address, 4, source_id(source), 8'h0), target, {"read ", what},
            status);
  endfunction

  // Wait for the batch to finish and compare every TLP with its expected fate
  task verify(string when);
    settle();
    foreach (plan[key]) begin
      route_plan_t entry = plan[key];
      int seen = arrivals.exists(key) ? arrivals[key] : 0;
      int answered = answers.exists(key) ? answers[key] : 0;
      int expected_arrivals = (entry.target == BROADCAST) ? NUM_DOWN : (entry.target >= 0);
      string label = $sformatf("%s, %s from port %0d", when, entry.what, entry.source);
      outcomes++;
      check(seen == expected_arrivals, $sformatf(
            "%s: left %0d times, expected %0d", label, seen, expected_arrivals));
      if (entry.target >= 0 && seen > 0)
        check(arrival_port[key] == entry.target, $sformatf(
              "%s: left on port %0d, expected port %0d", label, arrival_port[key], entry.target));
      if (!entry.answered) begin
        check(answered == 0, $sformatf("%s: %0d completions, expected none", label, answered));
        continue;
      end
      check(answered == 1, $sformatf("%s: %0d completions, expected 1", label, answered));
      if (answered > 0)
        check(answer_port[key] == entry.source && answer_status[key] == entry.status, $sformatf(
              "%s: completion with status %0d on port %0d, expected status %0d on port %0d",
              label,
              answer_status[key],
              answer_port[key],
              entry.status,
              entry.source
              ));
    end
    plan.delete();
    arrivals.delete();
    arrival_port.delete();
    answers.delete();
    answer_port.delete();
    answer_status.delete();
  endtask

  // Completion toward a requester bus, without a request behind it
  function qps_tlp completion_to(int bus, bit [15:0] completer);
    qps_tlp request = new_mem_read(64'h0, 4, make_id(bus, 0, 0), 8'h0);
    qps_tlp cpl = new_completion(request, completer, CPL_SC, 4, 7'h0, 1);
    cpl.fill_payload(1);
    return cpl;
  endfunction

  // Vendor_Defined Type 1 message routed by the ID in its bytes 8 and 9
  function qps_tlp message_to(int source, int bus, int device_number = 0);
    bit [63:0] target = {make_id(bus, device_number, 0), 48'h0};
    return new_message(MSG_BY_ID, MSG_VENDOR_1, source_id(source), target);
  endfunction

  // The downstream port after this one, wrapping to port 1
  function int next_port(int port);
    return (port % NUM_DOWN) + 1;
  endfunction

  virtual task end_checks();
    note($sformatf("%0d routing outcomes compared", outcomes));
    check(outcomes > 0, "no routing outcome was compared");
  endtask
endclass

// Memory and prefetchable windows at both limits, 64-bit windows and the enables
class qps_test_route_windows extends qps_route_test;
  function new();
    super.new("route_windows");
  endfunction

  // Each downstream window from the upstream port, at its base and limit and just outside
  task upstream_limits();
    note("windows of every downstream bridge from the upstream port");
    for (int port = 1; port < NUM_PORTS; port++) begin
      bit [63:0] base = qps_address_map::memory_base(port);
      bit [63:0] limit = qps_address_map::memory_limit(port);
      bit [63:0] prefetch_base = qps_address_map::prefetch_base(port);
      bit [63:0] prefetch_limit = qps_address_map::prefetch_limit(port);
      write_and_read(0, base, port, $sformatf("at the memory base of port %0d", port));
      write_and_read(0, base - 4, NOWHERE, $sformatf("below the memory base of port %0d", port));
      write_and_read(0, limit - 3, port, $sformatf("at the memory limit of port %0d", port));
      write_and_read(0, limit + 1, NOWHERE, $sformatf("above the memory limit of port %0d", port));
      write_and_read(0, prefetch_base, port, $sformatf("at the prefetchable base of port %0d", port));
      write_and_read(0, prefetch_base - 4, NOWHERE, $sformatf(
                     "below the prefetchable base of port %0d", port));
      write_and_read(0, prefetch_limit - 3, port, $sformatf(
                     "at the prefetchable limit of port %0d", port));
      write_and_read(0, prefetch_limit + 1, NOWHERE, $sformatf(
                     "above the prefetchable limit of port %0d", port));
    end

    // A 64-bit address whose low half falls in a memory window is not in it
    write_and_read(0, 64'h40_0000_0000 | qps_address_map::memory_base(2), NOWHERE,
                   "with the memory window of port 2 in its low half");
    verify("upstream windows");
  endtask

  // A prefetchable window over several 4 GB regions, and one below 4 GB
  task wide_windows();
    bit [63:0] base = 64'h41_fff0_0000;
    bit [63:0] limit = 64'h43_000f_ffff;
    bit [63:0] low_base = 64'h0000_0000_c000_0000;
    bit [63:0] low_limit = 64'h0000_0000_c0ff_ffff;

    note("prefetchable window of port 1 over three 4 GB regions, port 2 below 4 GB");
    program_windows(0, qps_address_map::upstream_memory_base(),
                    qps_address_map::upstream_memory_limit(), low_base, 64'h4f_ffff_ffff);
    program_windows(1, qps_address_map::memory_base(1), qps_address_map::memory_limit(1), base,
                    limit);
    program_windows(2, qps_address_map::memory_base(2), qps_address_map::memory_limit(2),
                    low_base, low_limit);

    write_and_read(0, base, 1, "at the base of the wide window");
    write_and_read(0, base - 4, NOWHERE, "below the base of the wide window, same upper half");
    write_and_read(0, 64'h42_0000_0000, 1, "in the middle region of the wide window");
    write_and_read(0, 64'h42_ffff_fffc, 1, "at the top of the middle region");
    write_and_read(0, limit - 3, 1, "at the limit of the wide window");
    write_and_read(0, limit + 1, NOWHERE, "above the limit of the wide window, same upper half");
    write_and_read(0, 64'h40_8000_0000, NOWHERE, "below the upper half of the wide window");
    write_and_read(0, 64'h44_0000_0000, NOWHERE, "above the upper half of the wide window");
    write_and_read(0, low_base, 2, "at the base of the window below 4 GB");
    write_and_read(0, low_base - 4, NOWHERE, "below the window below 4 GB");
    write_and_read(0, low_limit - 3, 2, "at the limit of the window below 4 GB");
    write_and_read(0, low_limit + 1, NOWHERE, "above the window below 4 GB");
    posted(0, new_mem_write(low_base + 64'h40, 8, source_id(0), 1'b1), 2,
           "4-dword write below 4 GB in the window below 4 GB");

    // From a drive, the wide window of a peer and the upstream window at its base
    write_and_read(2, 64'h42_8000_0000, PEER_TO_PEER ? 1 : NOWHERE,
                   "from port 2 into the wide window of port 1", CPL_CA);
    write_and_read(1, low_base, PEER_TO_PEER ? 2 : NOWHERE,
                   "from port 1 into the window of port 2 below 4 GB", CPL_CA);
    write_and_read(1, low_base + 64'h0100_0000, NOWHERE,
                   "from port 1 into the upstream window above the window of port 2");
    verify("wide windows");

    program_windows(0, qps_address_map::upstream_memory_base(),
                    qps_address_map::upstream_memory_limit(),
                    qps_address_map::upstream_prefetch_base(),
                    qps_address_map::upstream_prefetch_limit());
    for (int port = 1; port <= 2; port++)
      program_windows(port, qps_address_map::memory_base(port), qps_address_map::memory_limit(port),
                      qps_address_map::prefetch_base(port), qps_address_map::prefetch_limit(port));
  endtask

  // Requests of each drive toward its own window, a peer, the upstream window and the host
  task downstream_limits();
    note("windows from every downstream port");
    for (int port = 1; port < NUM_PORTS; port++) begin
      int peer = next_port(port);
      bit [63:0] host = qps_address_map::host_address(port);
      bit [63:0] hole = (port < NUM_DOWN) ? qps_address_map::memory_limit(port) + 1 :
          qps_address_map::memory_base(port) - 4;
      write_and_read(port, qps_address_map::memory_base(port), NOWHERE, $sformatf(
                     "at its own memory base, port %0d", port));
      write_and_read(port, qps_address_map::prefetch_limit(port) - 3, NOWHERE, $sformatf(
                     "at its own prefetchable limit, port %0d", port));
      write_and_read(port, qps_address_map::memory_base(peer), PEER_TO_PEER ? peer : NOWHERE,
                     $sformatf("at the memory base of peer port %0d", peer), CPL_CA);
      write_and_read(port, qps_address_map::prefetch_limit(peer) - 3,
                     PEER_TO_PEER ? peer : NOWHERE, $sformatf(
                     "at the prefetchable limit of peer port %0d", peer), CPL_CA);
      write_and_read(port, hole, NOWHERE, "in a hole of the upstream memory window");
      write_and_read(port, qps_address_map::upstream_memory_base() - 4, 0,
                     "below the upstream memory window");
      write_and_read(port, qps_address_map::upstream_memory_limit() + 1, 0,
                     "above the upstream memory window");
      write_and_read(port, qps_address_map::upstream_prefetch_limit() + 1, 0,
                     "above the upstream prefetchable window");
      write_and_read(port, host, 0, "to host memory");
    end
    verify("downstream windows");
  endtask

  // Memory Space Enable and Bus Master Enable of the upstream and downstream bridges
  task enables();
    note("Memory Space Enable clear in the upstream bridge");
    write_bridge(0, REG_COMMAND, 32'h0000_0004);
    write_and_read(0, qps_address_map::memory_base(1), NOWHERE, "with upstream MSE clear");
    write_and_read(1, qps_address_map::host_address(0), 0, "from port 1 with upstream MSE clear");
    verify("upstream MSE clear");
    write_bridge(0, REG_COMMAND, 32'h0000_0006);

    note("Memory Space Enable clear in every downstream bridge in turn");
    for (int port = 1; port < NUM_PORTS; port++) begin
      int peer = next_port(port);
      write_bridge(port, REG_COMMAND, 32'h0000_0004);
      write_and_read(0, qps_address_map::prefetch_base(port), NOWHERE, $sformatf(
                     "to port %0d with its MSE clear", port));
      write_and_read(peer, qps_address_map::memory_base(port), NOWHERE, $sformatf(
                     "from peer port %0d to port %0d with its MSE clear", peer, port));
      write_and_read(port, qps_address_map::host_address(port), 0, $sformatf(
                     "from port %0d with its own MSE clear", port));
      verify($sformatf("MSE of port %0d clear", port));
      write_bridge(port, REG_COMMAND, 32'h0000_0006);
    end

    note("Bus Master Enable clear in each bridge");
    for (int port = 1; port < NUM_PORTS; port++) begin
      write_bridge(port, REG_COMMAND, 32'h0000_0002);
      write_and_read(port, qps_address_map::host_address(port), NOWHERE, $sformatf(
                     "from port %0d with its BME clear", port));
      write_and_read(0, qps_address_map::memory_base(port), port, $sformatf(
                     "to port %0d with its BME clear", port));
      verify($sformatf("BME of port %0d clear", port));
      write_bridge(port, REG_COMMAND, 32'h0000_0006);
    end
    write_bridge(0, REG_COMMAND, 32'h0000_0002);
    for (int port = 1; port < NUM_PORTS; port++)
      write_and_read(port, qps_address_map::host_address(port), NOWHERE, $sformatf(
                     "from port %0d with upstream BME clear", port));
    write_and_read(0, qps_address_map::memory_base(1), 1, "to port 1 with upstream BME clear");
    verify("upstream BME clear");
    write_bridge(0, REG_COMMAND, 32'h0000_0006);
  endtask

  virtual task body();
    configure();
    upstream_limits();
    wide_windows();
    downstream_limits();
    enables();
    check_buffer(1'b1, "after the window tests");
  endtask
endclass

// ID routing at the bus limits, implicit message routing and Type 1 requests
class qps_test_route_ids extends qps_route_test;
  function new();
    super.new("route_ids");
  endfunction

  // Completions and ID-routed messages at the secondary and subordinate limits of each port
  task id_limits();
    bit [15:0] completer = source_id(0);
    int last_bus = qps_address_map::last_bus();
    int internal = qps_address_map::internal_bus;
    note("completions and ID-routed messages from the upstream port");
    for (int port = 1; port < NUM_PORTS; port++) begin
      int secondary = qps_address_map::secondary_bus(port);
      int subordinate = qps_address_map::subordinate_bus(port);
      posted(0, completion_to(secondary, completer), port, $sformatf(
             "completion to the secondary bus of port %0d", port));
      posted(0, completion_to(subordinate, completer), port, $sformatf(
             "completion to the subordinate bus of port %0d", port));
      posted(0, message_to(0, secondary), port, $sformatf(
             "message to the secondary bus of port %0d", port));
      posted(0, message_to(0, subordinate, 31), port, $sformatf(
             "message to the subordinate bus of port %0d", port));
    end
    posted(0, completion_to(internal, completer), NOWHERE, "completion to the internal bus");
    posted(0, completion_to(last_bus + 1, completer), NOWHERE, "completion above every range");
    posted(0, completion_to(qps_address_map::primary_bus, completer), NOWHERE,
           "completion to the primary bus");
    posted(0, message_to(0, internal, 3), NOWHERE, "message to the internal bus");
    posted(0, message_to(0, qps_address_map::primary_bus), NOWHERE,
           "message to the upstream bridge");
    posted(0, message_to(0, qps_address_map::primary_bus, 1), NOWHERE,
           "message to another device on the primary bus");
    posted(0, message_to(0, last_bus + 1), NOWHERE, "message above every range");
    verify("ID routing from the upstream port");

    note("completions and ID-routed messages from every downstream port");
    for (int port = 1; port < NUM_PORTS; port++) begin
      int peer = next_port(port);
      bit [15:0] own = source_id(port);
      posted(port, completion_to(qps_address_map::primary_bus, own), 0,
             "completion below the upstream range");
      posted(port, completion_to(last_bus + 1, own), 0, "completion above the upstream range");
      posted(port, completion_to(internal, own), NOWHERE, "completion to the internal bus");
      posted(port, completion_to(qps_address_map::secondary_bus(port), own), NOWHERE,
             "completion to its own secondary bus");
      posted(port, completion_to(qps_address_map::secondary_bus(peer), own),
             PEER_TO_PEER ? peer : NOWHERE, "completion to the secondary bus of a peer");
      posted(port, completion_to(qps_address_map::subordinate_bus(peer), own),
             PEER_TO_PEER ? peer : NOWHERE, "completion to the subordinate bus of a peer");
      posted(port, message_to(port, qps_address_map::primary_bus), 0,
             "message below the upstream range");
      posted(port, message_to(port, last_bus + 1), 0, "message above the upstream range");
      posted(port, message_to(port, internal, port - 1), NOWHERE, "message to the internal bus");
      posted(port, message_to(port, qps_address_map::subordinate_bus(port)), NOWHERE,
             "message to its own subordinate bus");
      posted(port, message_to(port, qps_address_map::secondary_bus(peer)),
             PEER_TO_PEER ? peer : NOWHERE, "message to the secondary bus of a peer");
      posted(port, message_to(port, qps_address_map::subordinate_bus(peer)),
             PEER_TO_PEER ? peer : NOWHERE, "message to the subordinate bus of a peer");
    end
    verify("ID routing from the downstream ports");
  endtask

  // Every implicit routing code from the upstream port and from each downstream port
  task message_codes();
    bit [63:0] window = qps_address_map::memory_base(1) + 64'h40;
    qps_tlp with_data;
    note("implicit message routing from the upstream port");
    posted(0, new_message(MSG_TO_RC, MSG_PM_PME, source_id(0)), NOWHERE, "message to the root");
    posted(0, new_message(MSG_GATHER, MSG_PME_TO_ACK, source_id(0)), NOWHERE, "gathered message");
    posted(0, new_message(MSG_BY_ADDR, MSG_VENDOR_1, source_id(0), window), 1,
           "address-routed message");
    posted(0, new_message(MSG_BY_ADDR, MSG_VENDOR_1, source_id(0), 64'h2000_0000), NOWHERE,
           "address-routed message nothing claims");
    posted(0, new_message(MSG_BCAST, MSG_PME_TURN_OFF, source_id(0)), BROADCAST, "broadcast");
    posted(0, new_message(MSG_LOCAL, MSG_VENDOR_1, source_id(0)), NOWHERE, "local message");
    posted(0, new_message(MSG_LOCAL, MSG_VENDOR_0, source_id(0)), NOWHERE,
           "local Vendor_Defined Type 0");
    posted(0, new_message(MSG_LOCAL, MSG_ASSERT_INTA, source_id(0)), NOWHERE,
           "Assert_INTA from the upstream port");
    posted(0, new_message(MSG_LOCAL, MSG_DEASSERT_INTA, source_id(0)), NOWHERE,
           "Deassert_INTA from the upstream port");
    with_data = new_message(MSG_BY_ID, MSG_VENDOR_1, source_id(0),
                            {make_id(qps_address_map::secondary_bus(2), 0, 0), 48'h0}, 2);
    posted(0, with_data, 2, "ID-routed message with data");
    verify("messages from the upstream port");

    note("implicit message routing from every downstream port");
    for (int port = 1; port < NUM_PORTS; port++) begin
      bit [15:0] own = source_id(port);
      posted(port, new_message(MSG_TO_RC, MSG_PM_PME, own), 0, "message to the root");
      posted(port, new_message(MSG_TO_RC, MSG_VENDOR_1, own, 64'h0, 1), 0,
             "message with data to the root");
      posted(port, new_message(MSG_GATHER, MSG_PME_TO_ACK, own), 0, "gathered message");
      posted(port, new_message(MSG_BY_ADDR, MSG_VENDOR_1, own, qps_address_map::host_address(9)), 0,
             "address-routed message to the host");
      posted(port, new_message(MSG_BY_ADDR, MSG_VENDOR_1, own, qps_address_map::memory_base(port)),
             NOWHERE, "address-routed message to its own window");
      posted(port, new_message(MSG_BCAST, MSG_PME_TURN_OFF, own), NOWHERE, "broadcast");
      posted(port, new_message(MSG_LOCAL, MSG_VENDOR_1, own), NOWHERE, "local message");
      posted(port, new_message(MSG_LOCAL, MSG_VENDOR_0, own), NOWHERE,
             "local Vendor_Defined Type 0");
      posted(port, new_message(MSG_TO_RC, MSG_ERR_COR, own), NOWHERE,
             "ERR_COR with SERR# Enable clear");
    end
    verify("messages from the downstream ports");

    note("error messages with SERR# Enable set in Bridge Control");
    for (int port = 1; port < NUM_PORTS; port++) begin
      write_bridge(port, REG_BRIDGE_CONTROL, 32'h0002_0000, 4'b0100);
      posted(port, new_message(MSG_TO_RC, MSG_ERR_COR, source_id(port)), 0,
             "ERR_COR with SERR# Enable set");
      posted(port, new_message(MSG_GATHER, MSG_ERR_COR, source_id(port)), 0,
             "gathered message with an error code");
    end
    verify("error messages");
    for (int port = 1; port < NUM_PORTS; port++)
      write_bridge(port, REG_BRIDGE_CONTROL, 32'h0, 4'b0100);
  endtask

  // Type 0 and Type 1 configuration requests of every kind
  task configuration();
    bit [15:0] own = source_id(0);
    int internal = qps_address_map::internal_bus;
    qps_tlp poisoned;
    note("configuration requests from the upstream port");
    request(0, new_cfg(1'b0, 1'b0, make_id(9, 0, 0), 0, 4'hf, 0, own, 0), NOWHERE,
            "Type 0 read of the upstream bridge", CPL_SC);
    request(0, new_cfg(1'b0, 1'b0, make_id(1, 1, 0), 0, 4'hf, 0, own, 0), NOWHERE,
            "Type 0 read of device 1");
    request(0, new_cfg(1'b0, 1'b0, make_id(1, 0, 2), 0, 4'hf, 0, own, 0), NOWHERE,
            "Type 0 read of function 2");
    poisoned = new_cfg(1'b0, 1'b1, make_id(1, 0, 0), 12'h00c, 4'h1, 32'h55, own, 0);
    poisoned.ep = 1'b1;
    request(0, poisoned, NOWHERE, "poisoned Type 0 write");
    for (int port = 1; port < NUM_PORTS; port++)
      request(0, new_cfg(1'b1, 1'b0, make_id(internal, port - 1, 0), 0, 4'hf, 0, own, 0),
              NOWHERE, $sformatf("Type 1 read of bridge %0d", port), CPL_SC);
    request(0, new_cfg(1'b1, 1'b0, make_id(internal, NUM_DOWN, 0), 0, 4'hf, 0, own, 0), NOWHERE,
            "Type 1 read of a device past the last bridge");
    request(0, new_cfg(1'b1, 1'b0, make_id(internal, 0, 1), 0, 4'hf, 0, own, 0), NOWHERE,
            "Type 1 read of function 1 on the internal bus");

    for (int port = 1; port < NUM_PORTS; port++) begin
      int secondary = qps_address_map::secondary_bus(port);
      int subordinate = qps_address_map::subordinate_bus(port);
      request(0, new_cfg(1'b1, 1'b0, make_id(secondary, 0, 0), 0, 4'hf, 0, own, 0), port,
              $sformatf("Type 1 read of device 0 behind port %0d", port));
      request(0, new_cfg(1'b1, 1'b0, make_id(secondary, 0, 5), 0, 4'hf, 0, own, 0), port,
              $sformatf("Type 1 read of device 0 function 5 behind port %0d", port));
      request(0, new_cfg(1'b1, 1'b0, make_id(secondary, 4, 0), 0, 4'hf, 0, own, 0), NOWHERE,
              $sformatf("Type 1 read of device 4 behind port %0d without ARI", port));
      request(0, new_cfg(1'b1, 1'b0, make_id(secondary + 1, 2, 0), 0, 4'hf, 0, own, 0), port,
              $sformatf("Type 1 read above the secondary bus of port %0d", port), CPL_UR, 1'b0);
      request(0, new_cfg(1'b1, 1'b0, make_id(subordinate, 0, 0), 0, 4'hf, 0, own, 0), port,
              $sformatf("Type 1 read of the subordinate bus of port %0d", port), CPL_UR, 1'b0);
    end
    request(0, new_cfg(1'b1, 1'b0, make_id(qps_address_map::last_bus() + 1, 0, 0), 0, 4'hf, 0,
                       own, 0), NOWHERE, "Type 1 read above every range");
    request(0, new_cfg(1'b1, 1'b0, make_id(qps_address_map::primary_bus, 0, 0), 0, 4'hf, 0,
                       own, 0), NOWHERE, "Type 1 read of the primary bus");
    verify("configuration requests from the upstream port");

    note("Type 1 requests with ARI Forwarding Enable");
    for (int port = 1; port < NUM_PORTS; port++) begin
      int secondary = qps_address_map::secondary_bus(port);
      write_bridge(port, REG_DEVICE_CONTROL_2, 32'h0000_0020, 4'h1);
      request(0, new_cfg(1'b1, 1'b0, make_id(secondary, 4, 0), 0, 4'hf, 0, own, 0), port,
              $sformatf("Type 1 read of device 4 behind port %0d with ARI", port));
      request(0, new_cfg(1'b1, 1'b1, make_id(secondary, 31, 7), 12'h010, 4'hf, 32'h1234, own, 0),
              port, $sformatf("Type 1 write of device 31 behind port %0d with ARI", port));
    end
    verify("Type 1 requests with ARI");
    for (int port = 1; port < NUM_PORTS; port++)
      write_bridge(port, REG_DEVICE_CONTROL_2, 32'h0, 4'h1);

    note("configuration requests from the downstream ports");
    for (int port = 1; port < NUM_PORTS; port++) begin
      request(port, new_cfg(1'b0, 1'b0, make_id(1, 0, 0), 0, 4'hf, 0, source_id(port), 0),
              NOWHERE, "Type 0 read from a drive");
      request(port, new_cfg(1'b1, 1'b1, make_id(qps_address_map::secondary_bus(next_port(port)), 0,
                                                0), 0, 4'hf, 0, source_id(port), 0), NOWHERE,
              "Type 1 write from a drive");
    end
    verify("configuration requests from the downstream ports");
  endtask

  // I/O, locked and AtomicOp requests
  task other_requests();
    note("I/O, locked and AtomicOp requests");
    for (int port = 0; port < NUM_PORTS; port++) begin
      qps_tlp tlp;
      bit [63:0] target = (port == 0) ? qps_address_map::memory_base(1) :
          qps_address_map::host_address(port);
      tlp = new_mem_read(64'h1000, 4, source_id(port), 8'h0);
      tlp.ftype = TYPE_IO;
      request(port, tlp, NOWHERE, "I/O read");
      tlp = new_mem_write(64'h1004, 4, source_id(port));
      tlp.ftype = TYPE_IO;
      request(port, tlp, NOWHERE, "I/O write");
      tlp = new_mem_read(target, 4, source_id(port), 8'h0);
      tlp.ftype = TYPE_MEM_LOCKED;
      request(port, tlp, NOWHERE, "locked read");
      tlp = new_mem_write(target + 64'h10, 8, source_id(port));
      tlp.ftype = TYPE_FETCH_ADD;
      request(port, tlp, port == 0 ? 1 : 0, "FetchAdd", CPL_UR, 1'b0);
      tlp = new_mem_write(target + 64'h20, 16, source_id(port), 1'b1);
      tlp.ftype = TYPE_CAS;
      request(port, tlp, port == 0 ? 1 : 0, "4-dword CAS", CPL_UR, 1'b0);
    end
    verify("I/O, locked and AtomicOp requests");

    // Byte Count and Lower Address of UR answers follow the byte enables of the read
    note("UR answers to reads with every byte-enable shape");
    for (int shape = 0; shape < 16; shape++) begin
      qps_tlp tlp = new_mem_read(64'h2000_0000 + 64'(4 * shape), 4, source_id(0), 8'h0);
      tlp.first_be = 4'(shape);
      request(0, tlp, NOWHERE, $sformatf("one-dword read with First DW BE %b", tlp.first_be));
    end
    for (int shape = 1; shape < 16; shape++) begin
      bit [63:0] own = qps_address_map::memory_base(1) + 64'(64 * shape);
      qps_tlp tlp = new_mem_read(own, 12, source_id(1), 8'h0);
      tlp.first_be = 4'(shape);
      tlp.last_be = 4'(16 - shape);
      request(1, tlp, NOWHERE, $sformatf(
              "three-dword read with First DW BE %b and Last DW BE %b", tlp.first_be, tlp.last_be));
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      qps_tlp tlp;
      bit [63:0] nowhere = (port == 0) ? 64'h2000_0040 : qps_address_map::memory_base(port) + 64'h80;
      tlp = new_mem_write(nowhere, 4, source_id(port));
      tlp.ftype = TYPE_FETCH_ADD;
      request(port, tlp, NOWHERE, "four-byte FetchAdd nothing claims");
      tlp = new_mem_write(nowhere + 64'h8, 8, source_id(port));
      tlp.ftype = TYPE_SWAP;
      request(port, tlp, NOWHERE, "eight-byte Swap nothing claims");
      tlp = new_mem_write(nowhere + 64'h20, 32, source_id(port), 1'b1);
      tlp.ftype = TYPE_CAS;
      request(port, tlp, NOWHERE, "32-byte CAS nothing claims");
      tlp = new_mem_read(nowhere + 64'h40, 512, source_id(port), 8'h0, 1'b1);
      request(port, tlp, NOWHERE, "512-byte read nothing claims");
    end
    verify("UR answer fields");
  endtask

  // Fmt and Type pairs that are not legal reach routing before the receive checks drop them
  task reserved_pairs();
    note("reserved Fmt and Type pairs, with the malformed trigger off on the downstream ports");
    for (int port = 1; port < NUM_PORTS; port++) write_bridge(port, REG_CTN_CTL, 32'h0000_0217);
    for (int port = 0; port < NUM_PORTS; port++) begin
      bit [15:0] own = source_id(port);
      bit [63:0] target = (port == 0) ? qps_address_map::memory_base(1) :
          qps_address_map::host_address(port);
      qps_tlp tlp;
      tlp = new_mem_read(target, 4, own, 8'h0);
      tlp.ftype = TYPE_FETCH_ADD;
      route(port, tlp, NOWHERE, "FetchAdd without data");
      tlp = new_mem_read(target + 64'h10, 8, own, 8'h0);
      tlp.ftype = TYPE_CAS;
      route(port, tlp, NOWHERE, "CAS without data");
      route(port, new_message(3'b110, MSG_VENDOR_1, own), NOWHERE, "message with routing 110");
      route(port, new_message(3'b111, MSG_VENDOR_1, own, 64'h0, 1), NOWHERE,
            "message with data and routing 111");
      tlp = new_mem_read(target, 4, own, 8'h0);
      tlp.ftype = 5'b00011;
      route(port, tlp, NOWHERE, "reserved Type 00011");
    end
    verify("reserved Fmt and Type pairs");
    for (int port = 1; port < NUM_PORTS; port++) write_bridge(port, REG_CTN_CTL, 32'h0000_021f);
  endtask

  // A broadcast while Link Disable holds every downstream link down is consumed
  task broadcast_nowhere();
    int waited = 0;
    bit any_up = 1'b1;
    note("broadcast with Link Disable set in every downstream bridge");
    for (int port = 1; port < NUM_PORTS; port++)
      write_bridge(port, REG_LINK_CONTROL, 32'h0000_0010, 4'b0001);
    while (any_up && waited < 2000) begin
      any_up = 1'b0;
      for (int port = 1; port < NUM_PORTS; port++) any_up |= env.dll[port].link_up;
      env.wait_cycles(1);
      waited++;
    end
    check(!any_up, "a downstream link stayed up under Link Disable");
    env.wait_cycles(20);
    posted(0, new_message(MSG_BCAST, MSG_PME_TURN_OFF, source_id(0)), NOWHERE,
           "broadcast with every downstream link down");
    verify("broadcast with every downstream link down");
    for (int port = 1; port < NUM_PORTS; port++)
      write_bridge(port, REG_LINK_CONTROL, 32'h0000_0000, 4'b0001);
    env.wait_links_up(20000);
    settle();
  endtask

  virtual task body();
    configure();
    id_limits();
    message_codes();
    broadcast_nowhere();
    configuration();
    other_requests();
    reserved_pairs();
    check_buffer(1'b1, "after the ID routing tests");
  endtask
endclass

// Every access-control outcome from every downstream port
class qps_test_route_access extends qps_route_test;
  function new();
    super.new("route_access");
  endfunction

  // Source validation of requests, messages and completions
  task source_validation(int port);
    int secondary = qps_address_map::secondary_bus(port);
    bit [15:0] above = make_id(qps_address_map::subordinate_bus(port) + 1, 0, 0);
    bit [15:0] below = make_id(secondary - 1, 7, 0);
    bit [15:0] at_limit = make_id(qps_address_map::subordinate_bus(port), 2, 0);
    bit [63:0] host = qps_address_map::host_address(16 + port);
    qps_tlp cpl;

    write_bridge(port, REG_ACC_CTL, 32'h1);
    posted(port, new_mem_write(host, 4, above), NOWHERE, "write with a requester above the range");
    posted(port, new_mem_write(host + 64, 4, below), NOWHERE,
           "write with a requester below the range");
    request(port, new_mem_read(host, 4, above, 8'h0), NOWHERE, "read with a requester outside",
            CPL_CA);
    request(port, new_mem_read(qps_address_map::memory_base(port), 4, below, 8'h0), NOWHERE,
            "read of its own window with a requester outside", CPL_CA);
    posted(port, new_message(MSG_TO_RC, MSG_PM_PME, above), NOWHERE,
           "message with a requester outside");
    cpl = completion_to(qps_address_map::primary_bus, above);
    posted(port, cpl, NOWHERE, "completion with a completer outside");
    cpl = completion_to(qps_address_map::primary_bus, at_limit);
    posted(port, cpl, 0, "completion with a completer at the subordinate bus");
    posted(port, new_mem_write(host + 128, 4, at_limit), 0,
           "write with a requester at the subordinate bus");
    request(port, new_mem_read(host, 4, make_id(secondary, 0, 1), 8'h0), 0,
            "read with a requester at the secondary bus");
    verify($sformatf("source validation of port %0d", port));
    write_bridge(port, REG_ACC_CTL, 32'h0);
  endtask

  // Peer requests and messages sent upstream instead
  task redirect(int port);
    int peer = next_port(port);
    bit [63:0] window = qps_address_map::memory_base(peer) + 64'h3000;
    write_bridge(port, REG_ACC_CTL, 32'h2);
    write_and_read(port, window, 0, "peer request with redirect");
    posted(port, message_to(port, qps_address_map::secondary_bus(peer)), 0,
           "peer message with redirect");
    posted(port, completion_to(qps_address_map::secondary_bus(peer), source_id(port)),
           PEER_TO_PEER ? peer : NOWHERE, "peer completion with redirect");
    write_and_read(port, qps_address_map::host_address(port), 0, "upstream request with redirect");
    verify($sformatf("redirect of port %0d", port));

    write_bridge(0, REG_COMMAND, 32'h0000_0002);
    write_and_read(port, window, NOWHERE, "peer request with redirect and upstream BME clear");
    posted(port, message_to(port, qps_address_map::subordinate_bus(peer)), NOWHERE,
           "peer message with redirect and upstream BME clear");
    verify($sformatf("redirect of port %0d with upstream BME clear", port));
    write_bridge(0, REG_COMMAND, 32'h0000_0006);
    write_bridge(port, REG_ACC_CTL, 32'h0);
  endtask

  // Egress control of the accelerator build, and the fixed blocking of the storage build
  task egress_control(int port);
    int peer = next_port(port);
    bit [63:0] window = qps_address_map::prefetch_base(peer) + 64'h5000;
    if (PEER_TO_PEER) begin
      write_and_read(port, window, peer, "peer request without egress control");
      write_bridge(port, REG_EGR_CTL_VEC, 32'(1) << peer);
    end
    write_and_read(port, window + 64, NOWHERE, "peer request blocked by egress control", CPL_CA);
    posted(port, message_to(port, qps_address_map::subordinate_bus(peer)), NOWHERE,
           "peer message blocked by egress control");
    posted(port, completion_to(qps_address_map::subordinate_bus(peer), source_id(port)),
           PEER_TO_PEER ? peer : NOWHERE, "peer completion under egress control");
    verify($sformatf("egress control of port %0d", port));
    write_bridge(port, REG_EGR_CTL_VEC, 32'h0);
  endtask

  virtual task body();
    configure();
    for (int port = 1; port < NUM_PORTS; port++) begin
      note($sformatf("access control of port %0d", port));
      source_validation(port);
      redirect(port);
      egress_control(port);
    end
    check_buffer(1'b1, "after the access-control tests");
  endtask
endclass

// ID-routed messages to the upstream bridge after its Primary Bus Number moved away from the bus
// number the bridge captured from its last Type 0 write
class qps_test_route_bridge_id extends qps_route_test;
  function new();
    super.new("route_bridge_id");
  endfunction

  virtual task body();
    bit [31:0] count_before;
    bit [31:0] count_after;
    qps_tlp poisoned;
    int moved = 8'h30;
    configure();
    read_bridge(0, REG_REASON_COUNT0 + 4 * REASON_UNSUPPORTED, count_before);

    note("upstream Primary Bus Number 0x30, captured bus number unchanged");
    write_bridge(0, REG_BUS, {
                 8'h0,
                 8'(qps_address_map::last_bus()),
                 8'(qps_address_map::internal_bus),
                 8'(moved)
                 });
    posted(0, message_to(0, qps_address_map::primary_bus), NOWHERE,
           "message to the ID of the upstream bridge");
    posted(0, message_to(0, moved), NOWHERE, "message to the new Primary Bus Number");
    verify("messages to the upstream bridge");

    // Only the second message is unsupported, because the bridge ID follows the captured bus
    read_bridge(0, REG_REASON_COUNT0 + 4 * REASON_UNSUPPORTED, count_after);
    check(count_after - count_before == 1, $sformatf(
          "%0d UNSUPPORTED records at the upstream bridge, expected 1", count_after - count_before));
    read_expect(0, REG_LOG_INFO, 32'h0000_07f1, {21'h0, 3'd0, 4'(REASON_UNSUPPORTED), 3'h0, 1'b1},
                "log head after the messages");
    read_expect(0, REG_LOG_HDR0 + 8, 32'hffff_0000, {8'(moved), 24'h0},
                "target ID in the logged header");

    // A poisoned write to a downstream bridge is answered UR by the bridge it was received on
    poisoned = new_cfg(1'b1, 1'b1, make_id(qps_address_map::internal_bus, 0, 0), 12'h00c, 4'h1,
                       32'h55, source_id(0), 0);
    poisoned.ep = 1'b1;
    request(0, poisoned, NOWHERE, "poisoned Type 1 write to bridge 1");
    verify("poisoned Type 1 write");
    write_bridge(0, REG_BUS, {
                 8'h0,
                 8'(qps_address_map::last_bus()),
                 8'(qps_address_map::internal_bus),
                 8'(qps_address_map::primary_bus)
                 });
  endtask
endclass
