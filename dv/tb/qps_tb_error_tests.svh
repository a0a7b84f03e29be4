// Error signalling tests

// Error kinds, severities, enables and messages of the bridges, and device error messages
class qps_test_error_messages extends qps_directed_test;
  // Bridges that see errors: the upstream bridge and the first two downstream bridges
  int bridges[3] = '{0, 1, 2};
  int kinds[5] = '{KIND_MALFORMED, KIND_OVERFLOW, KIND_UNSUPPORTED, KIND_UNEXPECTED_CPL,
                   KIND_POISONED};

  // What the test has written, and the error status it expects from that
  bit [15:0] severity[NUM_PORTS];
  bit [7:0] mask[NUM_PORTS];
  bit [3:0] reporting[NUM_PORTS];
  bit serr[NUM_PORTS];
  bit [7:0] status[NUM_PORTS];
  bit [3:0] detected[NUM_PORTS];
  bit signaled[NUM_PORTS];

  // Error messages at port 0 by requester and code: expected and seen
  int expected[string];
  int seen[string];
  bit [7:0] tag;

  function new();
    super.new("error_messages");
    tag = 8'h40;
  endfunction

  function string message_key(bit [15:0] requester, bit [7:0] code);
    return $sformatf("%04h/%02h", requester, code);
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (port == 0 && tlp.is_msg() && tlp.msg_code inside {MSG_ERR_COR, MSG_ERR_NONFATAL,
                                                          MSG_ERR_FATAL}) begin
      string key = message_key(tlp.requester_id, tlp.msg_code);
      if (!seen.exists(key)) seen[key] = 0;
      seen[key]++;
    end
  endfunction

  function bit [15:0] bridge_requester(int bridge);
    return (bridge == 0) ? upstream_bridge() : downstream_bridge(bridge);
  endfunction

  function void expect_message(bit [15:0] requester, bit [7:0] code);
    string key = message_key(requester, code);
    if (!expected.exists(key)) expected[key] = 0;
    expected[key]++;
  endfunction

  // Expected effect of one error of a kind at a bridge
  function void note_error(int bridge, int kind);
    int level = int'(severity[bridge][2*kind+:2]);
    int status_bit = (level >= 2) ? 2 : level;
    bit enabled;
    bit newly_set = !status[bridge][kind];
    status[bridge][kind] = 1'b1;
    detected[bridge][status_bit] = 1'b1;
    if (kind == KIND_UNSUPPORTED) detected[bridge][3] = 1'b1;
    if (!newly_set || mask[bridge][kind]) return;
    enabled = reporting[bridge][status_bit] || (status_bit != 0 && serr[bridge]);
    if (kind == KIND_UNSUPPORTED) enabled = enabled && reporting[bridge][3];
    if (!enabled) return;
    if (status_bit != 0) signaled[bridge] = 1'b1;
    expect_message(bridge_requester(bridge),
                   (status_bit == 0) ? MSG_ERR_COR :
                   (status_bit == 1) ? MSG_ERR_NONFATAL : MSG_ERR_FATAL);
  endfunction

  // Program severity, mask, Device Control enables and Command SERR# Enable of a bridge
  task program_bridge(int bridge, bit [15:0] new_severity, bit [7:0] new_mask,
                      bit [3:0] new_reporting, bit new_serr);
    bit [31:0] control;
    severity[bridge] = new_severity;
    mask[bridge] = new_mask;
    reporting[bridge] = new_reporting;
    serr[bridge] = new_serr;
    write_bridge(bridge, REG_ERR_SEV, {16'h0, new_severity});
    write_bridge(bridge, REG_ERR_MASK, {24'h0, new_mask});
    read_bridge(bridge, pcie_cap[bridge] + 8, control);
    control[3:0] = new_reporting;
    write_bridge(bridge, pcie_cap[bridge] + 8, control, 4'b0011);
    write_bridge(bridge, REG_COMMAND, {16'h0, 7'h0, new_serr, 8'h06}, 4'b0011);
  endtask

  // Clear the error status, Device Status and Signaled System Error of a bridge
  task clear_bridge(int bridge);
    write_bridge(bridge, REG_ERR_STS, 32'hff);
    write_bridge(bridge, pcie_cap[bridge] + 8, 32'h000f_0000, 4'b1100);
    write_bridge(bridge, REG_COMMAND, 32'hc000_0000, 4'b1100);
    status[bridge] = 8'h0;
    detected[bridge] = 4'h0;
    signaled[bridge] = 1'b0;
  endtask

  function qps_rx_item overflow_read(int port);
    bit [63:0] address = (port == 0) ? address_in(1, 1'b1, 64 * int'(tag)) :
        qps_address_map::host_address(int'(tag));
    qps_rx_item item = new(new_mem_read(address, 4, (port == 0) ? root() : device(port), tag));
    tag = (tag == 8'hff) ? 8'h40 : tag + 1;
    return item;
  endfunction

  // Stall the egress the reads wait for, use up the advertised non-posted header credits with
  // reads, then send one read past them. Reads are queued only while the port model is idle,
  // because a read queued in front of the overflowing one could wait for credits that the
  // stalled reads hold, and the overflowing one would never go.
  task overflow(int port);
    int target = (port == 0) ? 1 : 0;
    int credits = initial_header_credits(port, CLASS_NP);
    int waited = 0;
    int reads = 0;
    longint queued_cycle = -1;
    qps_rx_item item = overflow_read(port);
    item.overflow = 1'b1;
    env.dll[target].tx.stall = 1'b1;
    while (!item.sent && waited < 5000) begin
      qps_dll_rx rx = env.dll[port].rx;

      // Take the overflowing read back if credits came back before it went
      if (queued_cycle >= 0 && rx.current != item && rx.pending.size() > 0 &&
          rx.pending[0] == item && qps_report::cycle - queued_cycle > 4) begin
        rx.pending.delete(0);
        queued_cycle = -1;
      end

      if (rx.idle()) begin
        if (rx.advertised_header_room(CLASS_NP) > 0) begin
          env.send_item(port, overflow_read(port));
          reads++;
        end else begin
          env.send_item(port, item);
          queued_cycle = qps_report::cycle;
        end
      end
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(4);
    note($sformatf(
         "port %0d: %0d reads in credit, then one past the %0d header credits after %0d cycles",
         port, reads, credits, waited));
    check(item.sent && item.over_credit, $sformatf(
          "port %0d: no read went past the credits in %0d cycles (%s)", port, waited,
          env.dll[port].rx.credit_state()));
    if (!item.sent) foreach (env.dll[port].rx.pending[i])
      if (env.dll[port].rx.pending[i] == item) begin
        env.dll[port].rx.pending.delete(i);
        break;
      end
    env.wait_cycles(50);
    env.dll[target].tx.stall = 1'b0;

    // Wait until the held reads have left and their credits are back at the partner, so that
    // the next overflow starts from the full credits
    waited = 0;
    while (env.dll[port].rx.free_header(CLASS_NP) < credits && waited < 5000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(waited < 5000, $sformatf("port %0d: non-posted credits not back after the overflow (%s)",
                                   port, env.dll[port].rx.credit_state()));
  endtask

  // Cause one error of a kind at the port of a bridge
  task cause(int port, int kind);
    bit [15:0] requester = (port == 0) ? root() : device(port);
    bit [63:0] target = (port == 0) ? address_in(1, 1'b0, 'h4000) :
        qps_address_map::host_address(16 + port);
    qps_tlp tlp;
    case (kind)
      KIND_MALFORMED: begin
        tlp = new_mem_write(target, 64, requester);
        tlp.frame_extra = 1;
        void'(send(port, tlp));
      end
      KIND_OVERFLOW: overflow(port);
      KIND_UNSUPPORTED: begin
        bit [63:0] hole = (port == 0) ? 64'h0000_0000_1000_0000 :
            qps_address_map::memory_limit(1) + 64'h1001;
        void'(send(port, new_mem_write(hole, 32, requester)));
      end
      KIND_UNEXPECTED_CPL: begin
        bit [15:0] nobody = (port == 0) ? make_id(qps_address_map::last_bus() + 9, 0, 0) :
            device(port);
        qps_tlp request = new_mem_read(64'h0, 4, nobody, 8'h11);
        tlp = new_completion(request, requester, CPL_SC, 4, 7'h0, 1);
        tlp.fill_payload(1);
        void'(send(port, tlp));
      end
      KIND_POISONED: begin
        tlp = new_mem_write(target, 64, requester);
        tlp.ep = 1'b1;
        void'(send(port, tlp));
      end
      default: qps_report::error($sformatf("%s: no stimulus for error kind %0d", name, kind));
    endcase
  endtask

  // Cause every kind at every bridge, some of them more than once
  task cause_all(int times);
    foreach (bridges[b])
    foreach (kinds[k])
    for (int n = 0; n < times; n++) begin
      cause(bridges[b], kinds[k]);
      note_error(bridges[b], kinds[k]);
    end
    settle();
  endtask

  // Compare messages and registers with what the test expects
  task check_round(string label);
    bit [31:0] value;
    string keys[$];
    foreach (expected[key]) keys.push_back(key);
    foreach (seen[key]) if (!expected.exists(key)) keys.push_back(key);
    foreach (keys[i]) begin
      int want = expected.exists(keys[i]) ? expected[keys[i]] : 0;
      int got = seen.exists(keys[i]) ? seen[keys[i]] : 0;
      note($sformatf("%s: requester/code %s sent %0d times, expected %0d", label, keys[i], got,
                     want));
      check(got == want, $sformatf("%s: message %s seen %0d times, expected %0d", label, keys[i],
                                   got, want));
    end
    foreach (bridges[b]) begin
      int bridge = bridges[b];
      read_bridge(bridge, REG_ERR_STS, value);
      check(value[7:0] == status[bridge], $sformatf(
            "%s: bridge %0d error status %02h, expected %02h", label, bridge, value[7:0],
            status[bridge]));
      read_bridge(bridge, pcie_cap[bridge] + 8, value);
      check(value[19:16] == detected[bridge], $sformatf(
            "%s: bridge %0d Device Status %01h, expected %01h", label, bridge, value[19:16],
            detected[bridge]));
      read_bridge(bridge, REG_COMMAND, value);
      check(value[30] == signaled[bridge], $sformatf(
            "%s: bridge %0d Signaled System Error %0d, expected %0d", label, bridge, value[30],
            signaled[bridge]));
    end
  endtask

  // Send the three error messages from a drive
  task device_messages(int port);
    bit [7:0] codes[3] = '{MSG_ERR_COR, MSG_ERR_NONFATAL, MSG_ERR_FATAL};
    foreach (codes[i]) begin
      void'(send(port, new_message(MSG_TO_RC, codes[i], device(port))));
      if (serr_forward(port)) expect_message(device(port), codes[i]);
    end
  endtask

  function bit serr_forward(int port);
    return port == 1;
  endfunction

  virtual task body();
    bit [31:0] value;
    configure();

    // Keep the ports open whatever they receive
    for (int port = 1; port < NUM_PORTS; port++) write_bridge(port, REG_CTN_CTL, 32'h0000_0200);

    // Severities away from the defaults, reporting off
    note("reporting disabled");
    program_bridge(0, 16'h65e4, 8'h00, 4'h0, 1'b0);
    for (int port = 1; port < NUM_PORTS; port++) program_bridge(port, 16'h6d49, 8'h00, 4'h0, 1'b0);
    cause_all(1);
    check_round("reporting disabled");

    // Device Control enables, one kind masked per bridge, each error twice
    note("Device Control enables with masks");
    foreach (bridges[b]) clear_bridge(bridges[b]);
    program_bridge(0, 16'h65e4, 8'h01 << KIND_UNEXPECTED_CPL, 4'hf, 1'b0);
    program_bridge(1, 16'h6d49, 8'h01 << KIND_OVERFLOW, 4'hf, 1'b0);
    program_bridge(2, 16'h6d49, 8'h01 << KIND_UNEXPECTED_CPL, 4'hf, 1'b0);
    cause_all(2);
    check_round("Device Control enables");

    // A kind sends again only after its status bit is cleared
    note("status cleared, errors again");
    foreach (bridges[b]) clear_bridge(bridges[b]);
    cause_all(1);
    check_round("after clearing");

    // SERR# Enable in Command reports non-fatal and fatal errors only
    note("Command SERR# Enable only");
    foreach (bridges[b]) begin
      clear_bridge(bridges[b]);
      program_bridge(bridges[b], severity[bridges[b]], 8'h00, 4'h8, 1'b1);
    end
    cause_all(1);
    check_round("SERR# Enable");

    // Device messages follow SERR# Enable of the bridge that receives them
    note("error messages from drives");
    write_bridge(1, REG_BRIDGE_CONTROL, 32'h0002_0000, 4'b0100);
    write_bridge(2, REG_BRIDGE_CONTROL, 32'h0000_0000, 4'b0100);
    device_messages(1);
    device_messages(2);
    settle();
    check_round("device messages");
    for (int port = 1; port <= 2; port++) begin
      read_bridge(port, REG_SECONDARY_STATUS, value);
      check(value[30], $sformatf("port %0d: Received System Error is clear", port));
    end
    // Send a gathered error message through a bridge with SERR# Enable clear
    void'(send(2, new_message(MSG_GATHER, MSG_ERR_FATAL, device(2))));
    expect_message(device(2), MSG_ERR_FATAL);
    settle();
    check_round("gathered error message");

    write_bridge(1, REG_SECONDARY_STATUS, 32'h4000_0000, 4'b1000);
    read_bridge(1, REG_SECONDARY_STATUS, value);
    check(!value[30], "port 1: Received System Error did not clear");

    // A correctable message alone leaves Received System Error clear
    void'(send(1, new_message(MSG_TO_RC, MSG_ERR_COR, device(1))));
    expect_message(device(1), MSG_ERR_COR);
    settle();
    check_round("correctable device message");
    read_bridge(1, REG_SECONDARY_STATUS, value);
    check(!value[30], "port 1: ERR_COR set Received System Error");
  endtask
endclass
