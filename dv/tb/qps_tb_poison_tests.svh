// Consumed poisoned message tests

// Poisoned messages that the switch consumes, with EP clear and EP on a Msg without data as controls
class qps_test_poisoned_consumed extends qps_kinds_test;
  localparam bit [7:0] MSG_SET_SLOT_POWER = 8'h50;
  localparam bit [63:0] VENDOR_DWORDS = 64'h0000_1234_0000_0000;

  // Stop waiting well inside the port progress watchdog (2,048 cycles), so that a missing error
  // message fails its own case and the register reads of every case still run
  localparam int SETTLE_LIMIT = 1000;

  // TLPs other than error messages and configuration completions seen in a case
  int stray;

  function new();
    super.new("poisoned_consumed");
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    bit error_message = tlp.is_msg() && tlp.msg_code inside {MSG_ERR_COR, MSG_ERR_NONFATAL,
                                                             MSG_ERR_FATAL};
    bit config_answer = tlp.is_cpl() && tlp.requester_id == env.cfg.requester_id;
    super.on_delivered(port, tlp);
    if (port != 0 || !(error_message || config_answer)) begin
      stray++;
      note($sformatf("port %0d delivered %s", port, tlp.sprint()));
    end
  endfunction

  // Clear the error state and the log counters of every bridge
  task begin_case(string label);
    start_case(label);
    for (int bridge = 0; bridge < NUM_PORTS; bridge++)
      write_bridge(bridge, REG_LOG_CTL, 32'h0000_0200, 4'b0010);
    stray = 0;
  endtask

  // Read a register and compare it with the model and the model with the specification
  task check_register(int bridge, int offset, bit [31:0] mask, bit [31:0] wanted, string what);
    bit [31:0] value;
    bit [31:0] predicted;
    bit [31:0] known;
    read_bridge(bridge, offset, value);
    predicted = env.model.read_register(bridge, offset);
    known = env.model.known_bits(bridge, offset);
    compare(known & mask, mask, {what, " bits the model predicts"});
    compare(value & mask, predicted & mask, {what, " against the model"});
    compare(predicted & mask, wanted & mask, {what, " of the model"});
  endtask

  // Wait for the case and check every bridge, the error messages and the deliveries
  task check_case(string label);
    string keys[$];
    settle(SETTLE_LIMIT);
    cases++;
    for (int bridge = 0; bridge < NUM_PORTS; bridge++) begin
      string where = $sformatf("%s: bridge %0d", label, bridge);
      check_register(bridge, REG_ERR_STS, 32'hff, {24'h0, error_status[bridge]},
                     {where, " QPS_ERR_STS"});
      check_register(bridge, pcie_cap[bridge] + 8, 32'h000f_0000,
                     {12'h0, device_status[bridge], 16'h0}, {where, " Device Status"});
      check_register(bridge, REG_COMMAND, {STATUS_BITS, 16'h0}, {primary_status[bridge], 16'h0},
                     {where, " Status"});
      check_register(bridge, REG_SECONDARY_STATUS, {STATUS_BITS, 16'h0},
                     {secondary_status[bridge], 16'h0}, {where, " Secondary Status"});
      check_register(bridge, REG_LOG_CTL, 32'h7, 32'h0, {where, " log FIFO count"});
      check_register(bridge, REG_LOG_FULL_DROPS, 32'hffff_ffff, 32'h0,
                     {where, " QPS_LOG_FULL_DROPS"});
      for (int reason = 0; reason < NUM_REASONS; reason++)
        check_register(bridge, REG_REASON_COUNT0 + 4 * reason, 32'hffff_ffff, 32'h0,
                       $sformatf("%s QPS_REASON_COUNT%0d", where, reason));
    end

    // Error messages by requester and code
    foreach (expected_messages[key]) keys.push_back(key);
    foreach (seen_messages[key]) if (!expected_messages.exists(key)) keys.push_back(key);
    foreach (keys[i]) begin
      int wanted = expected_messages.exists(keys[i]) ? expected_messages[keys[i]] : 0;
      int seen = seen_messages.exists(keys[i]) ? seen_messages[keys[i]] : 0;
      compare(seen, wanted, $sformatf("%s: error message %s (requester/code) count", label,
                                      keys[i]));
    end
    compare(stray, 0, {label, ": TLPs delivered other than error messages"});
    end_case(label);
  endtask

  function qps_tlp message(int port, bit [2:0] routing, bit with_data, bit ep);
    bit [15:0] source = (port == 0) ? root() : device(port);
    bit [7:0] code = (port == 0 && routing == MSG_LOCAL) ? MSG_SET_SLOT_POWER : MSG_VENDOR_1;
    bit [63:0] dwords = (code == MSG_VENDOR_1) ? VENDOR_DWORDS : 64'h0;
    qps_tlp tlp = new_message(routing, code, source, dwords, with_data ? 1 : 0);
    tlp.ep = ep;
    return tlp;
  endfunction

  // One message, one case
  task send_case(int port, bit [2:0] routing, bit with_data, bit ep);
    qps_tlp tlp = message(port, routing, with_data, ep);
    string kind = (routing == MSG_BCAST) ? "broadcast" : "local";
    string format = with_data ? "MsgD" : "Msg";
    string label = $sformatf("%s %s code %02h from port %0d, EP %0d", kind, format, tlp.msg_code,
                             port, ep);
    begin_case(label);
    if (with_data && ep) expect_poisoned(port);
    void'(send(port, tlp));
    check_case(label);
  endtask

  // Poisoned MsgD, then the two controls
  task three_cases(int port, bit [2:0] routing);
    send_case(port, routing, 1'b1, 1'b1);
    send_case(port, routing, 1'b1, 1'b0);
    send_case(port, routing, 1'b0, 1'b1);
  endtask

  task set_links(bit up);
    for (int port = 1; port < NUM_PORTS; port++)
      write_bridge(port, REG_LINK_CONTROL, up ? 32'h0 : 32'h0000_0010, 4'h1);
    for (int port = 1; port < NUM_PORTS; port++) begin
      int waited = 0;
      wait_link(port, up);
      while (env.model.port_open(port) != up && waited < 2000) begin
        env.wait_cycles(1);
        waited++;
      end
      check(env.model.port_open(port) == up, $sformatf("port %0d still %s after its link %s",
                                                       port, up ? "closed" : "open",
                                                       up ? "came up" : "went down"));
    end
    env.wait_cycles(100);
  endtask

  virtual task body();
    configure();
    for (int bridge = 0; bridge < NUM_PORTS; bridge++) program_bridge(bridge, 4'hf, 8'h00);

    note("local messages from the host");
    three_cases(0, MSG_LOCAL);

    for (int port = 1; port < NUM_PORTS; port++) begin
      note($sformatf("local messages from drive %0d", port));
      three_cases(port, MSG_LOCAL);
    end

    note("Link Disable on every downstream bridge");
    set_links(1'b0);
    for (int port = 1; port < NUM_PORTS; port++)
      check_register(port, REG_CTN_STS, 32'h0000_0101, 32'h0000_0100,
                     $sformatf("bridge %0d QPS_CTN_STS with the link disabled", port));

    note("broadcasts from the host with every downstream port closed");
    three_cases(0, MSG_BCAST);

    note("links enabled again");
    set_links(1'b1);
  endtask
endclass

class qps_poison_registry;
  static function qps_test create(string name);
    case (name)
      "poisoned_consumed": begin
        qps_test_poisoned_consumed selected = new();
        return selected;
      end
      default: return null;
    endcase
  endfunction
endclass
