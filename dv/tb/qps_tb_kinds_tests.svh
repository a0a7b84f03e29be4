// Error kind and poisoned TLP tests

// One log record as a test expects it
typedef struct {
  int reason;
  int source;
  bit [31:0] header[4];
} kinds_record_t;

// Error status of every bridge, predicted case by case and compared after each case
virtual class qps_kinds_test extends qps_directed_test;
  localparam bit [15:0] DEFAULT_SEVERITY = 16'h651a;
  localparam bit [15:0] STATUS_BITS = 16'hc800;
  localparam int DETECTED_PARITY_ERROR = 15;
  localparam int SYSTEM_ERROR = 14;

  // Enables in force
  bit [3:0] reporting[NUM_PORTS];
  bit [7:0] mask[NUM_PORTS];

  // Expected state after the current case
  bit [7:0] error_status[NUM_PORTS];
  bit [3:0] device_status[NUM_PORTS];
  bit [15:0] primary_status[NUM_PORTS];
  bit [15:0] secondary_status[NUM_PORTS];
  kinds_record_t records[NUM_PORTS][$];
  int expected_messages[string];
  int seen_messages[string];

  // Completions for the requests of the test
  bit [15:0] requester;
  bit [7:0] next_tag;
  qps_tlp answers[int];

  int cases;
  int compared;
  string differences[$];
  int first_compared;

  function new(string name);
    super.new(name);
    requester = make_id(0, 5, 0);
    next_tag  = 8'h00;
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (port == 0 && tlp.is_msg() && tlp.msg_code inside {MSG_ERR_COR, MSG_ERR_NONFATAL,
                                                          MSG_ERR_FATAL}) begin
      string key = message_key(tlp.requester_id, tlp.msg_code);
      if (!seen_messages.exists(key)) seen_messages[key] = 0;
      seen_messages[key]++;
    end
    if (port == 0 && tlp.is_cpl() && tlp.requester_id == requester) answers[int'(tlp.tag)] = tlp;
  endfunction

  function string message_key(bit [15:0] id, bit [7:0] code);
    return $sformatf("%04h/%02h", id, code);
  endfunction

  function bit [15:0] bridge_requester(int bridge);
    return (bridge == 0) ? upstream_bridge() : downstream_bridge(bridge);
  endfunction

  function bit [7:0] take_tag();
    bit [7:0] tag = next_tag;
    next_tag++;
    return tag;
  endfunction

  // Expected effect of one error of a kind at a bridge, with the default severities
  function void expect_error(int bridge, int kind);
    int level = int'(DEFAULT_SEVERITY[2*kind+:2]);
    int status_bit = (level >= 2) ? 2 : level;
    bit newly_set = !error_status[bridge][kind];
    bit enabled;
    error_status[bridge][kind] = 1'b1;
    device_status[bridge][status_bit] = 1'b1;
    if (kind == KIND_UNSUPPORTED) device_status[bridge][3] = 1'b1;
    if (!newly_set || mask[bridge][kind]) return;
    enabled = reporting[bridge][status_bit];
    if (kind == KIND_UNSUPPORTED) enabled = enabled && reporting[bridge][3];
    if (!enabled) return;
    if (status_bit != 0) primary_status[bridge][SYSTEM_ERROR] = 1'b1;
    begin
      string key = message_key(bridge_requester(bridge),
                               (status_bit == 0) ? MSG_ERR_COR :
                               (status_bit == 1) ? MSG_ERR_NONFATAL : MSG_ERR_FATAL);
      if (!expected_messages.exists(key)) expected_messages[key] = 0;
      expected_messages[key]++;
    end
  endfunction

  // POISONED and Detected Parity Error of a poisoned TLP received on a port
  function void expect_poisoned(int port);
    expect_error(port, KIND_POISONED);
    if (port == 0) primary_status[0][DETECTED_PARITY_ERROR] = 1'b1;
    else secondary_status[port][DETECTED_PARITY_ERROR] = 1'b1;
  endfunction

  function void expect_record(int bridge, int reason, int source, qps_tlp tlp);
    kinds_record_t record;
    byte_q_t bytes = tlp.to_bytes();
    int dwords = bytes[0][5] ? 4 : 3;
    record.reason = reason;
    record.source = source;
    record.header = '{default: 32'h0};
    for (int i = 0; i < dwords; i++)
    record.header[i] = {bytes[4*i], bytes[4*i+1], bytes[4*i+2], bytes[4*i+3]};
    records[bridge].push_back(record);
  endfunction

  // Device Control enables and error masks of a bridge
  task program_bridge(int bridge, bit [3:0] new_reporting, bit [7:0] new_mask);
    bit [31:0] control;
    reporting[bridge] = new_reporting;
    mask[bridge] = new_mask;
    write_bridge(bridge, REG_ERR_SEV, {16'h0, DEFAULT_SEVERITY});
    write_bridge(bridge, REG_ERR_MASK, {24'h0, new_mask});
    read_bridge(bridge, pcie_cap[bridge] + 8, control);
    control[3:0] = new_reporting;
    write_bridge(bridge, pcie_cap[bridge] + 8, control, 4'b0011);
  endtask

  // Clear the error status and the log FIFO of every bridge, and every expectation
  task clear_all();
    bit [31:0] value;
    for (int bridge = 0; bridge < NUM_PORTS; bridge++) begin
      write_bridge(bridge, REG_ERR_STS, 32'hff);
      write_bridge(bridge, pcie_cap[bridge] + 8, 32'h000f_0000, 4'b1100);
      write_bridge(bridge, REG_COMMAND, {STATUS_BITS, 16'h0}, 4'b1100);
      write_bridge(bridge, REG_SECONDARY_STATUS, {STATUS_BITS, 16'h0}, 4'b1100);
      read_bridge(bridge, REG_LOG_CTL, value);
      repeat (int'(value[2:0])) write_bridge(bridge, REG_LOG_CTL, 32'h0000_0100, 4'b0010);
      error_status[bridge] = 8'h0;
      device_status[bridge] = 4'h0;
      primary_status[bridge] = 16'h0;
      secondary_status[bridge] = 16'h0;
      records[bridge].delete();
    end
    expected_messages.delete();
    seen_messages.delete();
    answers.delete();
  endtask

  task start_case(string label);
    note($sformatf("case %0d: %s", cases + 1, label));
    clear_all();
    first_compared = compared;
    differences.delete();
  endtask

  // Compare one value and count the comparison
  function void compare(bit [31:0] seen, bit [31:0] wanted, string what);
    compared++;
    check(seen == wanted, $sformatf("%s reads %0h, expected %0h", what, seen, wanted));
    if (seen != wanted) differences.push_back($sformatf("%s %0h (expected %0h)", what, seen, wanted));
  endfunction

  // One line per case, because the error messages of a long run are cut off
  function void case_summary(string label, int values);
    string text = $sformatf("case %0d, %s: %0d of %0d values differ", cases, label,
                            differences.size(), values);
    foreach (differences[i]) text = {text, "\n    ", differences[i]};
    note(text);
    differences.delete();
  endfunction

  // Wait for the case to finish and compare every bridge and the error messages
  task finish_case(string label);
    bit [31:0] value;
    string keys[$];
    settle();
    cases++;
    for (int bridge = 0; bridge < NUM_PORTS; bridge++) begin
      string where = $sformatf("%s: bridge %0d", label, bridge);
      read_bridge(bridge, REG_ERR_STS, value);
      compare(value[7:0], error_status[bridge], {where, " error status"});
      read_bridge(bridge, pcie_cap[bridge] + 8, value);
      compare(value[19:16], device_status[bridge], {where, " Device Status"});
      read_bridge(bridge, REG_COMMAND, value);
      compare(value[31:16] & STATUS_BITS, primary_status[bridge], {where, " Status"});
      read_bridge(bridge, REG_SECONDARY_STATUS, value);
      compare(value[31:16] & STATUS_BITS, secondary_status[bridge], {where, " Secondary Status"});

      // Log FIFO, emptied before the case
      read_bridge(bridge, REG_LOG_CTL, value);
      compare(value[2:0], records[bridge].size(), {where, " log records"});
      if (value[2:0] == 0 || records[bridge].size() == 0) continue;
      read_bridge(bridge, REG_LOG_INFO, value);
      compare(value[7:4], records[bridge][0].reason, {where, " log reason"});
      compare(value[10:8], records[bridge][0].source, {where, " log source port"});
      for (int i = 0; i < 4; i++) begin
        read_bridge(bridge, REG_LOG_HDR0 + 4 * i, value);
        compare(value, records[bridge][0].header[i], $sformatf("%s log header dword %0d", where, i));
      end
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
  endtask

  task end_case(string label);
    case_summary(label, compared - first_compared);
  endtask

  // The completion the switch gave to a request of the test
  function void check_answer(string label, bit [7:0] tag, bit [2:0] status, bit [15:0] completer);
    if (!answers.exists(int'(tag))) begin
      compared++;
      check(1'b0, $sformatf("%s: no completion", label));
      differences.push_back($sformatf("%s: no completion", label));
      return;
    end
    compare(answers[int'(tag)].status, status, {label, ": completion status"});
    compare(answers[int'(tag)].completer_id, completer, {label, ": Completer ID"});
  endfunction

  virtual task end_checks();
    note($sformatf("%0d cases, %0d values compared", cases, compared));
    check(cases > 0 && compared > 0, "no case was compared");
  endtask
endclass

// Errors of requests that the switch answers for a bridge other than the receiving one
class qps_test_error_kind_bridge extends qps_kinds_test;
  function new();
    super.new("error_kind_bridge");
  endfunction

  // Poisoned Type 1 write to the Cache Line Size of a downstream bridge
  task poisoned_write(int port);
    string label = $sformatf("poisoned Type 1 write to bridge %0d", port);
    bit [15:0] target = make_id(qps_address_map::internal_bus, port - 1, 0);
    bit [31:0] old_value;
    bit [31:0] new_value;
    qps_tlp tlp;
    read_bridge(port, 12'h00c, old_value);
    start_case(label);
    tlp = new_cfg(1'b1, 1'b1, target, 12'h00c, 4'hf, {old_value[31:8], ~old_value[7:0]}, requester,
                  take_tag());
    tlp.ep = 1'b1;
    expect_poisoned(0);
    expect_error(0, KIND_UNSUPPORTED);
    expect_record(0, REASON_POISONED, 0, tlp);
    void'(send(0, tlp));
    finish_case(label);
    check_answer(label, tlp.tag, CPL_UR, target);
    read_bridge(port, 12'h00c, new_value);
    compare(new_value, old_value, $sformatf("%s: register 0x00c", label));
    end_case(label);
  endtask

  // Type 1 read of device 1 on the secondary bus of a bridge without ARI Forwarding Enable
  task device_one_read(int port);
    string label = $sformatf("Type 1 read of device 1 below bridge %0d", port);
    qps_tlp tlp;
    start_case(label);
    tlp = new_cfg(1'b1, 1'b0, make_id(qps_address_map::secondary_bus(port), 1, 0), 12'h000, 4'hf,
                  32'h0, requester, take_tag());
    expect_error(0, KIND_UNSUPPORTED);
    void'(send(0, tlp));
    finish_case(label);
    check_answer(label, tlp.tag, CPL_UR, downstream_bridge(port));
    end_case(label);
  endtask

  virtual task body();
    bit [31:0] control;
    configure();
    for (int bridge = 0; bridge < NUM_PORTS; bridge++) program_bridge(bridge, 4'hf, 8'h00);
    for (int port = 1; port < NUM_PORTS; port++) begin
      read_bridge(port, pcie_cap[port] + 8'h28, control);
      check(!control[5], $sformatf("ARI Forwarding Enable of bridge %0d is set", port));
    end

    for (int port = 1; port < NUM_PORTS; port++) poisoned_write(port);
    for (int port = 1; port < NUM_PORTS; port++) device_one_read(port);
  endtask
endclass

// Poisoned TLPs dropped by routing and access control, and TLPs whose EP does not count
class qps_test_poisoned_drops extends qps_kinds_test;
  function new();
    super.new("poisoned_drops");
  endfunction

  function qps_tlp poisoned_write(int port, bit [63:0] address);
    qps_tlp tlp = new_mem_write(address, 16, (port == 0) ? requester : device(port));
    tlp.ep = 1'b1;
    return tlp;
  endfunction

  // Poisoned write to the own window of the port's bridge
  task own_window(int port);
    string label = $sformatf("poisoned write from port %0d to its own window", port);
    qps_tlp tlp = poisoned_write(port, address_in(port, 1'b0, 'h100));
    start_case(label);
    expect_poisoned(port);
    expect_error(port, KIND_UNSUPPORTED);
    expect_record(port, REASON_UNSUPPORTED, port, tlp);
    void'(send(port, tlp));
    finish_case(label);
    end_case(label);
  endtask

  // Poisoned write from the host to an address that no window claims
  task host_hole();
    string label = "poisoned write from the host to no window";
    qps_tlp tlp = poisoned_write(0, 64'h0000_0000_2000_0000);
    start_case(label);
    expect_poisoned(0);
    expect_error(0, KIND_UNSUPPORTED);
    expect_record(0, REASON_UNSUPPORTED, 0, tlp);
    void'(send(0, tlp));
    finish_case(label);
    end_case(label);
  endtask

  // Poisoned completion to the internal bus, which no downstream bridge holds
  task unexpected_completion(int port);
    string label = $sformatf("poisoned completion from port %0d to the internal bus", port);
    qps_tlp request = new_mem_read(64'h0, 16, make_id(qps_address_map::internal_bus, 16, 0),
                                   take_tag());
    qps_tlp tlp = new_completion(request, device(port), CPL_SC, 16, 7'h0, 4);
    tlp.fill_payload(4);
    tlp.ep = 1'b1;
    start_case(label);
    expect_poisoned(port);
    expect_error(port, KIND_UNEXPECTED_CPL);
    expect_record(port, REASON_UNEXPECTED_CPL, port, tlp);
    void'(send(port, tlp));
    finish_case(label);
    end_case(label);
  endtask

  // Poisoned ERR_NONFATAL with data while SERR# Enable of the bridge is clear
  task device_message(int port);
    string label = $sformatf("poisoned ERR_NONFATAL from port %0d", port);
    qps_tlp tlp = new_message(MSG_TO_RC, MSG_ERR_NONFATAL, device(port), 64'h0, 1);
    tlp.ep = 1'b1;
    start_case(label);
    expect_poisoned(port);
    secondary_status[port][SYSTEM_ERROR] = 1'b1;
    expect_record(port, REASON_ERROR_MSG, port, tlp);
    void'(send(port, tlp));
    finish_case(label);
    end_case(label);
  endtask

  // Poisoned peer write blocked by egress control
  task blocked_peer(int port);
    int target = (port % NUM_DOWN) + 1;
    string label = $sformatf("poisoned write from port %0d to the window of port %0d", port,
                             target);
    qps_tlp tlp = poisoned_write(port, address_in(target, 1'b0, 'h200));
    if (PEER_TO_PEER) write_bridge(port, REG_EGR_CTL_VEC, 32'h1 << target);
    start_case(label);
    expect_poisoned(port);
    expect_error(port, KIND_ACCESS);
    expect_record(port, REASON_ACCESS, port, tlp);
    void'(send(port, tlp));
    finish_case(label);
    end_case(label);
    if (PEER_TO_PEER) write_bridge(port, REG_EGR_CTL_VEC, 32'h0);
  endtask

  // A malformed TLP with EP set is dropped before the poisoned check
  task malformed(int port);
    string label = $sformatf("malformed poisoned write from port %0d", port);
    qps_tlp tlp = poisoned_write(port, qps_address_map::host_address(port));
    tlp.frame_extra = 1;
    start_case(label);
    expect_error(port, KIND_MALFORMED);
    expect_record(port, REASON_MALFORMED, port, tlp);
    void'(send(port, tlp));
    finish_case(label);
    end_case(label);
  endtask

  // EP on reads, which carry no data, changes nothing
  task poisoned_reads(int port);
    string label = $sformatf("reads with EP set from port %0d", port);
    qps_tlp forwarded = new_mem_read(qps_address_map::host_address(port), 16, device(port),
                                     take_tag());
    qps_tlp answered = new_mem_read(address_in(port, 1'b0, 'h300), 16, device(port), take_tag());
    forwarded.ep = 1'b1;
    answered.ep = 1'b1;
    start_case(label);
    expect_error(port, KIND_UNSUPPORTED);
    void'(send(port, forwarded));
    void'(send(port, answered));
    finish_case(label);
    end_case(label);
  endtask

  virtual task body();
    configure();

    // Keep the ports open whatever they receive
    for (int port = 1; port < NUM_PORTS; port++) write_bridge(port, REG_CTN_CTL, 32'h0000_0200);
    for (int bridge = 0; bridge < NUM_PORTS; bridge++) program_bridge(bridge, 4'hf, 8'h00);

    note("EP set where it does not count");
    for (int port = 1; port < NUM_PORTS; port++) begin
      malformed(port);
      poisoned_reads(port);
    end

    note("poisoned TLPs dropped after the poisoned check");
    host_hole();
    for (int port = 1; port < NUM_PORTS; port++) begin
      own_window(port);
      unexpected_completion(port);
      device_message(port);
      blocked_peer(port);
    end

    note("POISONED masked");
    for (int bridge = 0; bridge < NUM_PORTS; bridge++)
      program_bridge(bridge, 4'hf, 8'h01 << KIND_POISONED);
    host_hole();
    for (int port = 1; port < NUM_PORTS; port++) own_window(port);
  endtask
endclass

class qps_kinds_registry;
  static function qps_test create(string name);
    case (name)
      "error_kind_bridge": begin
        qps_test_error_kind_bridge selected = new();
        return selected;
      end
      "poisoned_drops": begin
        qps_test_poisoned_drops selected = new();
        return selected;
      end
      default: return null;
    endcase
  endfunction
endclass
