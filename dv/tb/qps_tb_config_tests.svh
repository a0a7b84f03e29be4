// Configuration, access control and interrupt tests

// Reset values and access types of every bridge register, and the register header
class qps_test_register_reset extends qps_directed_test;
  qps_reg_spec spec[NUM_PORTS];
  int compared;

  function new();
    super.new("register_reset");
  endfunction

  // Every macro of the header has a value in the specification table, and they agree
  function void check_header();
    longint expected[string];
    int count = qps_header_count();
    qps_reg_spec::header_expectations(expected);
    note($sformatf("%0d header macros against %0d specification values", count, expected.size()));
    for (int i = 0; i < count; i++) begin
      string macro_name = qps_header_name(i);
      longint value;
      if (!expected.exists(macro_name)) begin
        check(1'b0, $sformatf("header macro %s has no value in the specification table",
                              macro_name));
        continue;
      end
      void'(qps_header_value(macro_name, value));
      check(value == expected[macro_name], $sformatf(
            "header macro %s is %0h, the specification gives %0h",
            macro_name,
            value,
            expected[macro_name]
            ));
    end
    foreach (expected[name_in_table]) begin
      longint value;
      check(qps_header_value(name_in_table, value) != 0, $sformatf(
            "the header lacks %s", name_in_table));
    end
  endfunction

  function bit [31:0] expected_value(int port, int offset);
    bit [31:0] value = spec[port].image.read(offset);
    bit [31:0] inputs = spec[port].input_mask(offset);
    qps_dll link = env.dll[port];
    bit open_port = link.link_up && (link.vif.fc_valid === 1'b1);
    int lanes = int'(link.vif.link_width);
    int rate = int'(link.vif.link_speed);
    return (value & ~inputs) |
        (spec[port].input_value(offset, link.link_up, open_port, rate, lanes) & inputs);
  endfunction

  task compare(int port, int offset, string when);
    bit [31:0] value;
    bit [31:0] expected;
    read_bridge(port, offset, value);
    expected = expected_value(port, offset);
    compared++;
    check(value == expected, $sformatf(
          "%s: port %0d offset %03h reads %08h, the specification gives %08h (bits %08h differ)",
          when,
          port,
          offset,
          value,
          expected,
          value ^ expected
          ));
  endtask

  // Read the implemented range and a sample of the reserved space above it
  task read_space(int port, string when);
    int sample[$] = '{12'h190, 12'h1fc, 12'h200, 12'h400, 12'h7fc, 12'h800, 12'hffc};
    for (int offset = 0; offset < 12'h190; offset += 4) compare(port, offset, when);
    repeat (8) sample.push_back(4 * $urandom_range(12'h3ff, 12'h064));
    foreach (sample[i]) compare(port, sample[i], when);
  endtask

  function bit [31:0] writable(int port, int offset);
    int index = offset / 4;
    if (!spec[port].image.rw_mask.exists(index)) return 32'h0;
    return spec[port].image.rw_mask[index];
  endfunction

  task apply(int port, int offset, bit [31:0] data, bit [3:0] be, string what);
    write_bridge(port, offset, data, be);
    spec[port].image.write(offset, data, be);
    compare(port, offset, $sformatf("after writing %s (%08h, byte enables %b)", what, data, be));
  endtask

  // Write ones, random bytes and the reset value into every dword of a bridge
  task write_sweep(int port);
    for (int offset = 0; offset < 12'h188; offset += 4) begin
      bit [31:0] unsafe = spec[port].unsafe(offset);
      bit [31:0] keep = expected_value(port, offset) & unsafe & writable(port, offset);
      bit [31:0] pattern = ($urandom() & ~unsafe) | keep;
      bit [31:0] restore = 32'h0;
      bit [3:0] be = 4'($urandom_range(15, 1));
      if (spec[port].image.reset_value.exists(offset / 4))
        restore = spec[port].image.reset_value[offset/4] & writable(port, offset) & ~unsafe;
      apply(port, offset, ~unsafe | keep, 4'hf, "ones");
      apply(port, offset, pattern, be, "random bytes");
      apply(port, offset, restore | keep, 4'hf, "the reset value");
    end
  endtask

  // Write-1-to-clear bits clear only where 1 is written
  task w1c_checks();
    note("write-1-to-clear bits of Slot Status, Device Status and QPS_ERR_STS");
    for (int port = 1; port < NUM_PORTS; port++) begin
      apply(port, 12'h058, 32'h0000_0000, 4'b1100, "0 to Slot Status");
      apply(port, 12'h058, 32'hfeff_0000, 4'b1100, "1 to every Slot Status bit but DLL State Changed");
      apply(port, 12'h058, 32'h0100_0000, 4'b1100, "1 to DLL State Changed");
    end

    // Raise UNSUPPORTED on the upstream bridge and on bridge 1 with UR answers
    void'(send(0, new_mem_read(64'h8000_0000, 4, local_requester, 8'h40)));
    void'(send(1, new_mem_read(qps_address_map::host_address(0), 4, device(1), 8'h41)));
    settle();
    for (int port = 0; port < 2; port++) begin
      spec[port].image.set(12'h048, 17, 1, 1);
      spec[port].image.set(12'h048, 19, 1, 1);
      spec[port].image.set(12'h110, KIND_UNSUPPORTED, 1, 1);
      compare(port, 12'h048, "after a UR answer");
      compare(port, 12'h110, "after a UR answer");
      apply(port, 12'h048, 32'h0008_0000, 4'b1100, "1 to Unsupported Request Detected");
      apply(port, 12'h048, 32'h0002_0000, 4'b1100, "1 to Non-Fatal Error Detected");
      apply(port, 12'h110, 32'h0000_00fb, 4'hf, "1 to every other error kind");
      apply(port, 12'h110, 32'h0000_0004, 4'hf, "1 to UNSUPPORTED");
    end
  endtask

  virtual task body();
    bit [31:0] buses = {
      8'h0,
      8'(qps_address_map::last_bus()),
      8'(qps_address_map::internal_bus),
      8'(qps_address_map::primary_bus)
    };
    check_header();
    for (int port = 0; port < NUM_PORTS; port++) spec[port] = new(port);

    note("reset values of the upstream bridge");
    read_space(0, "after reset");

    // Give the upstream bridge bus numbers so that the downstream bridges can be reached
    env.cfg.primary_bus  = qps_address_map::primary_bus;
    env.cfg.internal_bus = qps_address_map::internal_bus;
    apply(0, REG_BUS, buses, 4'hf, "the bus numbers");
    for (int port = 1; port < NUM_PORTS; port++) begin
      note($sformatf("reset values of the bridge of port %0d", port));
      spec[port].image.set(12'h058, 24, 1, 1);
      read_space(port, "after reset and link-up");
    end

    w1c_checks();
    for (int port = 0; port < NUM_PORTS; port++) begin
      note($sformatf("write sweep of the bridge of port %0d", port));
      write_sweep(port);
    end
    for (int port = 0; port < NUM_PORTS; port++) read_space(port, "after the write sweep");
    note($sformatf("%0d register reads compared with the specification", compared));
  endtask
endclass

// Bus numbers and memory windows reprogrammed while TLPs keep arriving at the upstream port.
// The moves take the traffic from one port to another, and from a port to nowhere and back.
class qps_test_bus_reprogram extends qps_directed_test;
  localparam int READ = 0;
  localparam int COMPLETION = 1;

  // Where a TLP ends: a downstream port, answered with UR, or dropped
  localparam int ANSWERED = 0;
  localparam int DROPPED = -1;

  // One configuration write, the cycles that bound its uncertain interval, and where the reads
  // and completions of the traffic go once it has taken effect
  typedef struct {
    longint header_cycle;
    longint done_cycle;
    int read_to;
    int completion_to;
  } change_t;

  change_t changes[$];
  qps_rx_item items[int];
  int kinds[int];
  int arrived[int];
  int duplicates;
  bit stop;
  bit running;
  bit [7:0] write_tag;
  longint write_done;
  int next_key;
  bit [63:0] target;

  function new();
    super.new("bus_reprogram");
  endfunction

  function int read_key(qps_tlp tlp);
    return {16'(READ), tlp.requester_id[7:0], tlp.tag};
  endfunction

  function int completion_key(qps_tlp tlp);
    return {16'(COMPLETION), tlp.requester_id[7:0], tlp.tag};
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    int key = -1;
    super.on_delivered(port, tlp);
    if (port == 0 && tlp.is_cpl() && tlp.requester_id == local_requester && tlp.tag == write_tag)
      write_done = qps_report::cycle;

    // Note a read answered with UR
    if (port == 0 && tlp.is_cpl() && tlp.status == CPL_UR && tlp.requester_id[15:8] == 8'h00)
      key = read_key(tlp);
    if (port == 0 && key >= 0 && items.exists(key)) begin
      if (arrived.exists(key)) duplicates++;
      arrived[key] = ANSWERED;
    end
    if (port == 0) return;
    if (tlp.is_mem_read() && tlp.requester_id[15:8] == 8'h00) key = read_key(tlp);
    if (tlp.is_cpl() && tlp.requester_id[15:8] == 8'(qps_address_map::secondary_bus(2)))
      key = completion_key(tlp);
    if (key < 0 || !items.exists(key)) return;
    if (arrived.exists(key)) duplicates++;
    arrived[key] = port;
  endfunction

  // Single-beat reads toward the moving window and completions toward the moving bus range
  task traffic();
    running = 1'b1;
    while (!stop) begin
      qps_tlp tlp;
      int key;
      bit [15:0] id = {8'h00, 5'(8 + (next_key >> 11)), 3'(next_key >> 8)};
      if ($urandom_range(1, 0) == 0) begin
        tlp = new_mem_read(target + 64'(4 * (next_key % 64)), 4, id, 8'(next_key));
        key = read_key(tlp);
        kinds[key] = READ;
      end else begin
        qps_tlp request = new_mem_read(64'h0, 4, {
          8'(qps_address_map::secondary_bus(2)), id[7:0]}, 8'(next_key));
        tlp = new_completion(request, root(), CPL_SC, 4, 7'h0, 0);
        key = completion_key(tlp);
        kinds[key] = COMPLETION;
      end
      items[key] = send(0, tlp);
      next_key++;
      env.wait_cycles($urandom_range(6, 2));

      // Keep the backlog at the upstream port short, so that the writes are not queued behind it
      while (env.dll[0].rx.pending.size() > 4 && !stop) env.wait_cycles(1);
    end
    running = 1'b0;
  endtask

  task reprogram(int bridge, int offset, bit [31:0] data, int read_to, int completion_to,
                 string what);
    qps_tlp tlp = local_cfg(1'b1, 1'b1, downstream_bridge(bridge), offset, 4'hf, data);
    qps_rx_item item;
    change_t change;
    int waited = 0;
    write_tag  = tlp.tag;
    write_done = -1;
    item = send(0, tlp);
    while (write_done < 0 && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(write_done >= 0, $sformatf("no completion for the write of %s", what));
    change.header_cycle = item.start_cycle;
    change.done_cycle = write_done;
    change.read_to = read_to;
    change.completion_to = completion_to;
    changes.push_back(change);
    note($sformatf("%s: write header at %0d, completion at %0d", what, change.header_cycle,
                   change.done_cycle));
  endtask

  function int port_for(int kind, int read_to, int completion_to);
    return (kind == READ) ? read_to : completion_to;
  endfunction

  function string where(int to);
    if (to == ANSWERED) return "answered";
    if (to == DROPPED) return "dropped";
    return $sformatf("port %0d", to);
  endfunction

  function bit allows(int allowed[$], int port);
    foreach (allowed[i]) if (allowed[i] == port) return 1'b1;
    return 1'b0;
  endfunction

  // Check every TLP against the value in force when its header arrived
  function void evaluate();
    int ahead = 0;
    int between = 0;
    int behind = 0;
    int moved_after = 0;
    int outcomes[int];
    int between_outcomes[int];
    foreach (items[key]) begin
      longint start = items[key].start_cycle;
      int read_to = 2;
      int completion_to = 2;
      int allowed[$];
      int seen_at;
      bit uncertain = 1'b0;
      foreach (changes[i]) begin
        if (changes[i].done_cycle < 0) continue;
        if (start > changes[i].done_cycle) begin
          read_to = changes[i].read_to;
          completion_to = changes[i].completion_to;
        end else if (start >= changes[i].header_cycle) begin
          uncertain = 1'b1;
          allowed.push_back(port_for(kinds[key], changes[i].read_to, changes[i].completion_to));
        end
      end
      allowed.push_back(port_for(kinds[key], read_to, completion_to));
      if (uncertain) between++;
      else if (start < changes[0].header_cycle) ahead++;
      else behind++;
      if (!uncertain && allowed[0] != 2) moved_after++;
      seen_at = arrived.exists(key) ? arrived[key] : DROPPED;
      if (!outcomes.exists(seen_at)) outcomes[seen_at] = 0;
      outcomes[seen_at]++;
      if (uncertain) begin
        if (!between_outcomes.exists(seen_at)) between_outcomes[seen_at] = 0;
        between_outcomes[seen_at]++;
      end
      check(allows(allowed, seen_at), $sformatf("TLP %0h with its header at %0d was %s, allowed %p",
                                                key, start, where(seen_at), allowed));
    end
    note($sformatf(
         "%0d TLPs before the first write, %0d between a write and its completion, %0d after",
         ahead,
         between,
         behind
         ));
    foreach (outcomes[to])
      note($sformatf("%0d TLPs %s, %0d of them between a write and its completion", outcomes[to],
                     where(to), between_outcomes.exists(to) ? between_outcomes[to] : 0));
    check(between > 0, "no TLP arrived between a write and its completion");
    check(moved_after > 0, "no TLP was routed by a moved window or bus range");
    check(outcomes.exists(ANSWERED) && outcomes.exists(DROPPED) && outcomes.exists(1),
          "the traffic did not reach port 1, UR answers and drops");
    check(duplicates == 0, $sformatf("%0d TLPs arrived twice", duplicates));
  endfunction

  virtual task body();
    bit [31:0] wide_window = {
      qps_address_map::memory_limit(2)[31:20],
      4'h0,
      qps_address_map::memory_base(1)[31:20],
      4'h0
    };
    bit [31:0] own_window = {
      qps_address_map::memory_limit(1)[31:20],
      4'h0,
      qps_address_map::memory_base(1)[31:20],
      4'h0
    };
    bit [31:0] wide_buses = {
      8'h0,
      8'(qps_address_map::subordinate_bus(2)),
      8'(qps_address_map::secondary_bus(1)),
      8'(qps_address_map::internal_bus)
    };
    bit [31:0] own_buses = {
      8'h0,
      8'(qps_address_map::subordinate_bus(1)),
      8'(qps_address_map::secondary_bus(1)),
      8'(qps_address_map::internal_bus)
    };
    bit [31:0] second_window = {
      qps_address_map::memory_limit(2)[31:20],
      4'h0,
      qps_address_map::memory_base(2)[31:20],
      4'h0
    };
    bit [31:0] second_buses = {
      8'h0,
      8'(qps_address_map::subordinate_bus(2)),
      8'(qps_address_map::secondary_bus(2)),
      8'(qps_address_map::internal_bus)
    };

    // A base above the limit closes the window, and a bus above every range claims nothing
    bit [31:0] closed_window = 32'h0000_fff0;
    bit [31:0] far_buses = {8'h0, 8'hf0, 8'hf0, 8'(qps_address_map::internal_bus)};
    configure();
    target = address_in(2, 1'b0, 64'h1000);
    next_key = 0;
    stop = 1'b0;
    fork
      traffic();
    join_none
    env.wait_cycles(300);

    // Move the window, then the bus range, of bridge 2 to bridge 1
    reprogram(1, REG_MEMORY, wide_window, 1, 2, "memory window of bridge 1 over port 2");
    env.wait_cycles(300);
    reprogram(1, REG_MEMORY, own_window, 2, 2, "memory window of bridge 1 restored");
    env.wait_cycles(300);
    reprogram(1, REG_BUS, wide_buses, 2, 1, "subordinate bus of bridge 1 over port 2");
    env.wait_cycles(300);
    reprogram(1, REG_BUS, own_buses, 2, 2, "bus numbers of bridge 1 restored");
    env.wait_cycles(300);

    // Take the window, then the bus range, away from bridge 2 and give them back
    reprogram(2, REG_MEMORY, closed_window, ANSWERED, 2, "memory window of bridge 2 closed");
    env.wait_cycles(300);
    reprogram(2, REG_MEMORY, second_window, 2, 2, "memory window of bridge 2 restored");
    env.wait_cycles(300);
    reprogram(2, REG_BUS, far_buses, 2, DROPPED, "bus numbers of bridge 2 moved away");
    env.wait_cycles(300);
    reprogram(2, REG_BUS, second_buses, 2, 2, "bus numbers of bridge 2 restored");
    env.wait_cycles(300);

    stop = 1'b1;
    while (running) env.wait_cycles(1);
    settle();
    evaluate();
  endtask
endclass

// Source validation, peer-to-peer redirect and egress control
class qps_test_access_control extends qps_directed_test;
  bit [2:0] status[int];
  bit [15:0] completer[int];
  int answers[int];
  int answer_bytes[int];
  int writes_at[bit [63:0]];
  int write_ports[bit [63:0]];
  int messages_at[NUM_PORTS];
  int completions_at[NUM_PORTS];
  int access_records;
  int unsupported_records;

  function new();
    super.new("access_control");
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (tlp.is_cpl() && tlp.tag >= 8'h10 && tlp.tag < 8'h30) begin
      int key = int'(tlp.tag);
      if (port == 1) begin
        if (!answers.exists(key)) begin
          answers[key] = 0;
          answer_bytes[key] = 0;
        end
        answers[key]++;
        answer_bytes[key] += tlp.payload.size();
        status[key] = tlp.status;
        completer[key] = tlp.completer_id;
      end else if (tlp.tag == 8'h2f) completions_at[port]++;
    end
    if (tlp.is_mem_write()) begin
      if (!writes_at.exists(tlp.address)) writes_at[tlp.address] = 0;
      writes_at[tlp.address]++;
      write_ports[tlp.address] = port;
    end
    if (tlp.is_msg() && tlp.msg_code == MSG_VENDOR_1) messages_at[port]++;
  endfunction

  function bit [63:0] marker(bit [63:0] base, int index);
    return base + 64'h9000 + 64'(64 * index);
  endfunction

  task expect_answer(bit [7:0] tag, bit [2:0] expected_status, bit [15:0] expected_completer,
                     int bytes, string what);
    int key = int'(tag);
    check(answers.exists(key) && answers[key] == 1, $sformatf(
          "%s: %0d completions, expected exactly 1", what, answers.exists(key) ? answers[key] : 0));
    if (!answers.exists(key)) return;
    check(status[key] == expected_status && completer[key] == expected_completer &&
          answer_bytes[key] == bytes, $sformatf(
          "%s: status %0d completer %04h %0d bytes, expected status %0d completer %04h %0d bytes",
          what,
          status[key],
          completer[key],
          answer_bytes[key],
          expected_status,
          expected_completer,
          bytes
          ));
  endtask

  task expect_write(bit [63:0] address, int port, string what);
    int count = writes_at.exists(address) ? writes_at[address] : 0;
    if (port < 0) check(count == 0, $sformatf("%s: delivered %0d times, expected dropped", what, count));
    else
      check(count == 1 && write_ports[address] == port, $sformatf(
            "%s: delivered %0d times at port %0d, expected once at port %0d",
            what,
            count,
            count > 0 ? write_ports[address] : -1,
            port
            ));
  endtask

  task expect_records(string when);
    read_expect(1, REG_REASON_COUNT0 + 4 * REASON_ACCESS, 32'hffff_ffff, access_records,
                {"ACCESS record count ", when});
    read_expect(1, REG_REASON_COUNT0 + 4 * REASON_UNSUPPORTED, 32'hffff_ffff,
                unsupported_records, {"UNSUPPORTED record count ", when});
  endtask

  // Log head and status bits of bridge 1 after its first access violation
  task expect_first_violation(qps_tlp first);
    byte_q_t bytes = first.to_bytes();
    bit [31:0] header[3];
    for (int i = 0; i < 3; i++) header[i] = {bytes[4*i], bytes[4*i+1], bytes[4*i+2], bytes[4*i+3]};
    read_expect(1, REG_LOG_INFO, 32'h0000_07f1, {21'h0, 3'd1, 4'(REASON_ACCESS), 3'h0, 1'b1},
                "log head of the first violation");
    for (int i = 0; i < 3; i++)
      read_expect(1, REG_LOG_HDR0 + 4 * i, 32'hffff_ffff, header[i], $sformatf(
                  "logged header dword %0d", i));
    read_expect(1, REG_ERR_STS, 32'h0000_0010, 32'h0000_0010, "ACCESS error status");
    read_expect(1, REG_SECONDARY_STATUS, 32'h0800_0000, 32'h0800_0000,
                "Signaled Target Abort in Secondary Status");
    read_expect(1, REG_DEVICE_CONTROL, 32'h0002_0000, 32'h0002_0000, "Non-Fatal Error Detected");
  endtask

  task source_validation();
    bit [15:0] outside = make_id(qps_address_map::secondary_bus(2), 0, 0);
    bit [15:0] below = make_id(qps_address_map::internal_bus, 5, 0);
    bit [63:0] host = qps_address_map::host_address(1);
    qps_tlp first;
    qps_tlp request;
    qps_tlp cpl;

    note("source validation on port 1");
    write_bridge(1, REG_ACC_CTL, 32'h1);
    first = new_mem_write(marker(host, 0), 64, outside);
    void'(send(1, first));
    void'(send(1, new_mem_write(marker(host, 1), 64, below)));
    void'(send(1, new_mem_read(marker(host, 2), 64, outside, 8'h10)));
    request = new_mem_read(64'h0, 4, root(), 8'h44);
    cpl = new_completion(request, outside, CPL_SC, 4, 7'h0, 1);
    cpl.fill_payload(1);
    void'(send(1, cpl));
    void'(send(1, new_message(MSG_TO_RC, MSG_VENDOR_1, outside)));
    void'(send(1, new_mem_write(marker(host, 3), 64, device(1))));
    void'(send(1, new_mem_read(marker(host, 4), 64, device(1), 8'h11)));
    access_records += 4;
    settle();

    expect_write(marker(host, 0), -1, "write with a requester bus above the range");
    expect_write(marker(host, 1), -1, "write with a requester bus below the range");
    expect_answer(8'h10, CPL_CA, downstream_bridge(1), 0, "read with a requester outside");
    expect_write(marker(host, 3), 0, "write from the port's own bus");
    expect_answer(8'h11, CPL_SC, root(), 64, "read from the port's own bus");
    check(messages_at[0] == 0, $sformatf("%0d messages with a bad requester passed",
                                         messages_at[0]));
    expect_records("after source validation");
    expect_first_violation(first);

    // Clear the log and the status bits for the next steps
    for (int i = 0; i < 4; i++) write_bridge(1, REG_LOG_CTL, 32'h0000_0100);
    write_bridge(1, REG_ERR_STS, 32'h0000_00ff);
    write_bridge(1, REG_SECONDARY_STATUS, 32'hffff_0000, 4'b1100);
    write_bridge(1, REG_ACC_CTL, 32'h0);
  endtask

  task peer_requests(bit blocked, string when);
    bit [63:0] window = address_in(2, 1'b0, 64'h10000);
    bit [63:0] peer_id = {8'(qps_address_map::secondary_bus(2)), 56'h0};
    int earlier = messages_at[2];
    bit [7:0] tag = blocked ? 8'h20 : 8'h21;
    note($sformatf("peer requests from port 1 to port 2, %s", when));
    void'(send(1, new_mem_write(marker(window, int'(tag)), 64, device(1))));
    void'(send(1, new_mem_read(window, 64, device(1), tag)));
    void'(send(1, new_message(MSG_BY_ID, MSG_VENDOR_1, device(1), peer_id)));
    if (blocked) access_records += 2;
    settle();
    expect_write(marker(window, int'(tag)), blocked ? -1 : 2, {"peer write, ", when});
    if (blocked) expect_answer(tag, CPL_CA, downstream_bridge(1), 0, {"peer read, ", when});
    else expect_answer(tag, CPL_SC, device(2), 64, {"peer read, ", when});
    check(messages_at[2] - earlier == (blocked ? 0 : 1), $sformatf(
          "peer message, %s: %0d delivered at port 2", when, messages_at[2] - earlier));
    expect_records(when);
  endtask

  task redirect();
    bit [63:0] window = address_in(2, 1'b0, 64'h20000);
    bit [63:0] peer_id = {8'(qps_address_map::secondary_bus(2)), 56'h0};
    int earlier = messages_at[0];

    note("peer requests of port 1 redirected upstream");
    write_bridge(1, REG_ACC_CTL, 32'h2);
    void'(send(1, new_mem_write(marker(window, 0), 64, device(1))));
    void'(send(1, new_mem_read(window, 64, device(1), 8'h22)));
    void'(send(1, new_message(MSG_BY_ID, MSG_VENDOR_1, device(1), peer_id)));
    settle();
    expect_write(marker(window, 0), 0, "redirected peer write");
    expect_answer(8'h22, CPL_SC, root(), 64, "redirected peer read");
    check(messages_at[0] - earlier == 1, $sformatf(
          "redirected peer message: %0d delivered at port 0", messages_at[0] - earlier));

    note("redirect with Bus Master Enable of the upstream bridge clear");
    write_bridge(0, REG_COMMAND, 32'h0000_0002);
    void'(send(1, new_mem_write(marker(window, 1), 64, device(1))));
    void'(send(1, new_mem_read(window, 64, device(1), 8'h23)));
    unsupported_records++;
    settle();
    expect_write(marker(window, 1), -1, "redirected peer write without Bus Master Enable");
    expect_answer(8'h23, CPL_UR, downstream_bridge(1), 0,
                  "redirected peer read without Bus Master Enable");
    expect_records("after the redirect");
    write_bridge(0, REG_COMMAND, 32'h0000_0006);
    write_bridge(1, REG_ACC_CTL, 32'h0);
  endtask

  // A peer completion is not subject to egress control
  task peer_completion();
    qps_tlp request = new_mem_read(address_in(1, 1'b0, 0), 4, device(2), 8'h2f);
    qps_tlp cpl = new_completion(request, device(1), CPL_SC, 4, 7'h0, 1);
    cpl.fill_payload(1);
    void'(send(1, cpl));
    settle();
    check(completions_at[2] == 1, $sformatf(
          "peer completion under egress control: %0d delivered at port 2", completions_at[2]));
  endtask

  virtual task body();
    configure();
    source_validation();
    if (PEER_TO_PEER) begin
      peer_requests(1'b0, "no egress control");
      note("egress control of port 1 blocks port 2");
      write_bridge(1, REG_EGR_CTL_VEC, 32'h0000_0004);
      peer_requests(1'b1, "blocked by egress control");
      peer_completion();
      write_bridge(1, REG_EGR_CTL_VEC, 32'h0);
    end else begin
      note("the storage build blocks peer-to-peer whatever is written");
      write_bridge(1, REG_EGR_CTL_VEC, 32'h0);
      peer_requests(1'b1, "blocked by the build");
    end
    redirect();
  endtask
endclass

// Upstream INTx wires seen in Assert_INTx and Deassert_INTx messages
virtual class qps_intx_test extends qps_directed_test;
  bit [3:0] seen;
  bit [3:0] port_wires[NUM_PORTS];
  bit own_inta[NUM_PORTS];
  int asserts[4];
  int deasserts[4];
  longint last_message_cycle[4];

  function new(string name);
    super.new(name);
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (port != 0 || !tlp.is_msg() || tlp.msg_routing() != MSG_LOCAL) return;
    if (tlp.msg_code < MSG_ASSERT_INTA || tlp.msg_code > MSG_DEASSERT_INTA + 3) return;
    begin
      int line = int'(tlp.msg_code[1:0]);
      bit level = tlp.msg_code < MSG_DEASSERT_INTA;
      check(tlp.requester_id == upstream_bridge(), $sformatf(
            "INTx message with requester %04h, expected the upstream bridge %04h",
            tlp.requester_id,
            upstream_bridge()
            ));
      check(level != seen[line], $sformatf(
            "%s of wire %0d while the wire is already %s",
            level ? "Assert" : "Deassert",
            line,
            level ? "asserted" : "deasserted"
            ));
      seen[line] = level;
      last_message_cycle[line] = qps_report::cycle;
      if (level) asserts[line]++;
      else deasserts[line]++;
    end
  endfunction

  // Wire i of port k drives upstream wire (i + k - 1) mod 4, and bridge k adds its own INTA
  function bit [3:0] expected_wires();
    bit [3:0] wires = 4'h0;
    for (int k = 1; k < NUM_PORTS; k++) begin
      for (int i = 0; i < 4; i++) if (port_wires[k][i]) wires[(i+k-1)%4] = 1'b1;
      if (own_inta[k]) wires[(k-1)%4] = 1'b1;
    end
    return wires;
  endfunction

  function qps_tlp intx_message(int port, int line, bit level);
    return new_message(MSG_LOCAL, 8'(level ? MSG_ASSERT_INTA + line : MSG_DEASSERT_INTA + line),
                       device(port));
  endfunction

  // Compare the upstream wires with the expected ones after the switch has settled
  task expect_wires(bit [3:0] previous, string when);
    settle(5000);
    check(seen == expected_wires(), $sformatf(
          "%s: upstream wires %04b, expected %04b", when, seen, expected_wires()));
    if (previous == expected_wires())
      check(seen == previous, $sformatf("%s: a message was sent although no upstream wire changed",
                                        when));
  endtask

  task intx(int port, int line, bit level);
    bit [3:0] previous = seen;
    void'(send(port, intx_message(port, line, level)));
    port_wires[port][line] = level;
    expect_wires(previous, $sformatf(
                 "port %0d %s INT%c", port, level ? "asserts" : "deasserts", 8'h41 + 8'(line)));
  endtask

  // A configuration write that changes the own INTA of a bridge
  task own_write(int port, int offset, bit [31:0] data, bit [3:0] be, bit own, string what);
    bit [3:0] previous = seen;
    write_bridge(port, offset, data, be);
    own_inta[port] = own;
    expect_wires(previous, $sformatf("bridge %0d %s", port, what));
  endtask

  // Interrupt Status of a bridge
  task expect_interrupt_status(int port, bit expected, string when);
    read_expect(port, REG_COMMAND, 32'h0008_0000, {12'h0, expected, 19'h0}, {
                "Interrupt Status ", when});
  endtask

  task link_down_clears(int port, string how, bit [3:0] previous);
    port_wires[port] = 4'h0;
    expect_wires(previous, $sformatf("after %s of port %0d", how, port));
  endtask

  task release_port(int port);
    write_bridge(port, REG_CTN_STS, 32'h1);
    wait_link(port, 1'b1);
    settle();
  endtask
endclass

// Aggregation and swizzling of the INTx wires of several devices and the bridges
class qps_test_intx_aggregate extends qps_intx_test;
  bit write_done;

  function new();
    super.new("intx_aggregate");
  endfunction

  // Own INTA of bridge 2 on wire B, shared with INTB of the device on port 1
  task own_inta_shared();
    bit [31:0] slot;
    note("own INTA of bridge 2 and INTB of port 1 on upstream wire B");
    read_bridge(2, REG_SLOT_CONTROL, slot);
    check(slot[24], "Data Link Layer State Changed of bridge 2 is clear after its link came up");
    own_write(2, REG_SLOT_CONTROL, 32'h0000_1020, 4'b0011, 1'b1, "enables its link event");
    expect_interrupt_status(2, 1'b1, "with the link event enabled and set");
    intx(1, 1, 1'b1);
    own_write(2, REG_COMMAND, 32'h0000_0406, 4'b0011, 1'b0, "sets Interrupt Disable");
    expect_interrupt_status(2, 1'b1, "with Interrupt Disable set");
    intx(1, 1, 1'b0);
    own_write(2, REG_COMMAND, 32'h0000_0006, 4'b0011, 1'b1, "clears Interrupt Disable");
    intx(1, 1, 1'b1);
    own_write(2, REG_SLOT_CONTROL, 32'h0100_0000, 4'b1000, 1'b0, "clears its link event");
    expect_interrupt_status(2, 1'b0, "after the link event was cleared");
    intx(1, 1, 1'b0);
    own_write(2, REG_SLOT_CONTROL, 32'h0000_0000, 4'b0011, 1'b0, "disables its link event");
    check(asserts[1] == 2 && deasserts[1] == 2, $sformatf(
          "wire B: %0d asserts and %0d deasserts, expected 2 and 2", asserts[1], deasserts[1]));
  endtask

  virtual task body();
    bit [3:0] previous;
    configure();

    note("two devices on one upstream wire");
    intx(1, 0, 1'b1);
    intx(2, 3, 1'b1);
    intx(1, 0, 1'b0);
    intx(2, 3, 1'b0);
    check(asserts[0] == 1 && deasserts[0] == 1, $sformatf(
          "wire A: %0d asserts and %0d deasserts, expected 1 and 1", asserts[0], deasserts[0]));

    own_inta_shared();

    note("INTA of every port, and INTC of port 1");
    for (int port = 1; port < NUM_PORTS; port++) intx(port, 0, 1'b1);
    intx(1, 2, 1'b1);

    note("Link Disable of port 2 clears its wires");
    previous = seen;
    write_bridge(2, REG_LINK_CONTROL, 32'h0000_0010, 4'h1);
    wait_link(2, 1'b0);
    link_down_clears(2, "Link Disable", previous);
    write_bridge(2, REG_LINK_CONTROL, 32'h0, 4'h1);
    wait_link(2, 1'b1);
    expect_wires(seen, "after port 2 came back");

    // The link change left Data Link Layer State Changed set in bridge 2
    note("Secondary Bus Reset of bridge 2 clears its wires but not the own INTA of the bridge");
    own_write(2, REG_SLOT_CONTROL, 32'h0000_1020, 4'b0011, 1'b1, "enables its link event");
    intx(2, 2, 1'b1);
    previous = seen;
    write_bridge(2, REG_BRIDGE_CONTROL, 32'h0040_0000, 4'b0100);
    wait_link(2, 1'b0);
    link_down_clears(2, "Secondary Bus Reset", previous);
    write_bridge(2, REG_BRIDGE_CONTROL, 32'h0, 4'b0100);
    wait_link(2, 1'b1);
    expect_wires(seen, "after the Secondary Bus Reset of port 2 ended");
    own_write(2, REG_SLOT_CONTROL, 32'h0000_0000, 4'b0011, 1'b0, "disables its link event");
    write_bridge(2, REG_SLOT_CONTROL, 32'h0100_0000, 4'b1000);

    note("plain link-down of port 2 with the surprise trigger disabled clears its wires");
    intx(2, 0, 1'b1);
    write_bridge(2, REG_CTN_CTL, 32'h0000_021e);
    previous = seen;
    env.dll[2].enable_link = 1'b0;
    wait_link(2, 1'b0);
    link_down_clears(2, "a link-down", previous);
    env.dll[2].enable_link = 1'b1;
    wait_link(2, 1'b1);
    expect_wires(seen, "after the link of port 2 came back");
    write_bridge(2, REG_CTN_CTL, 32'h0000_021f);

    note("containment of port 1 clears its wires");
    previous = seen;
    void'(send(1, new_mem_write(
               {qps_address_map::host_address(5)[63:12], 12'hfc0}, 128, device(1))));
    wait_link(1, 1'b0);
    link_down_clears(1, "containment", previous);
    release_port(1);
    expect_wires(seen, "after port 1 was released");

    note("every remaining wire deasserted");
    for (int port = 1; port < NUM_PORTS; port++)
    for (int line = 0; line < 4; line++) if (port_wires[port][line]) intx(port, line, 1'b0);
    check(seen == 4'h0, $sformatf("upstream wires %04b after the deasserts", seen));
    events_inside_writes();
    late_message();
    hot_reset();
  endtask

  // Send a write to bridge 2 and change the link of port 2 once the model holds the write and
  // before its completion arrives. Returns whether the link changed inside that interval.
  task write_around_link(int offset, bit [31:0] data, bit own, bit up, string what,
                         output bit during);
    bit [3:0] previous = seen;
    int waited = 0;

    // Start the write with the host stalled. The stall holds back its completion, because a link-up
    // takes up to 24 training cycles and could otherwise land after it.
    env.dll[0].tx.stall = 1'b1;
    write_done = 1'b0;
    fork
      begin
        write_bridge(2, offset, data, 4'b0011);
        write_done = 1'b1;
      end
    join_none

    // Wait for its header
    while (!env.model.interrupt_write_pending() && !write_done && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end

    // Change the link
    env.dll[2].enable_link = up;
    waited = 0;
    while (env.dll[2].link_up != up && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    during = env.model.interrupt_write_pending() && !write_done;
    check(env.dll[2].link_up == up, $sformatf("port 2 link still %s", up ? "down" : "up"));
    note($sformatf("link of port 2 %s %s the write that %s", up ? "up" : "down",
                   during ? "inside" : "outside", what));

    // Let the write complete
    env.dll[0].tx.stall = 1'b0;
    waited = 0;
    while (!write_done && waited < 40000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(write_done, $sformatf("no completion for the write that %s", what));
    own_inta[2] = own;
    if (!up) port_wires[2] = 4'h0;
    expect_wires(previous, $sformatf("link %s inside the write that %s", up ? "up" : "down", what));
  endtask

  // Link changes of port 2 while a write to an interrupt enable of bridge 2 waits for its
  // completion. Data Link Layer State Changed is cleared ahead of each change, so the change sets
  // it and the old and new enables give different own INTA levels.
  task events_inside_writes();
    bit during[4];
    int count = 0;
    note("link changes of port 2 inside writes to the interrupt enables of bridge 2");

    // Disable the surprise-down trigger
    write_bridge(2, REG_CTN_CTL, 32'h0000_021e);

    // Slot Control disables the event across a link-down
    write_bridge(2, REG_SLOT_CONTROL, 32'h0100_0000, 4'b1000);
    own_write(2, REG_SLOT_CONTROL, 32'h0000_1020, 4'b0011, 1'b0, "enables its link event");
    write_around_link(REG_SLOT_CONTROL, 32'h0000_0000, 1'b0, 1'b0, "disables the link event",
                      during[0]);

    // Slot Control enables the event across a link-up
    own_write(2, REG_SLOT_CONTROL, 32'h0100_0000, 4'b1000, 1'b0, "clears its link event");
    write_around_link(REG_SLOT_CONTROL, 32'h0000_1020, 1'b1, 1'b1, "enables the link event",
                      during[1]);

    // Interrupt Disable set across a link-down
    own_write(2, REG_SLOT_CONTROL, 32'h0100_0000, 4'b1000, 1'b0, "clears its link event");
    write_around_link(REG_COMMAND, 32'h0000_0406, 1'b0, 1'b0, "sets Interrupt Disable",
                      during[2]);

    // Interrupt Disable cleared across a link-up
    own_write(2, REG_SLOT_CONTROL, 32'h0100_0000, 4'b1000, 1'b0, "clears its link event");
    write_around_link(REG_COMMAND, 32'h0000_0006, 1'b1, 1'b1, "clears Interrupt Disable",
                      during[3]);

    // Restore bridge 2
    own_write(2, REG_SLOT_CONTROL, 32'h0100_0000, 4'b1000, 1'b0, "clears its link event");
    own_write(2, REG_SLOT_CONTROL, 32'h0000_0000, 4'b0011, 1'b0, "disables its link event");
    write_bridge(2, REG_CTN_CTL, 32'h0000_021f);

    foreach (during[i]) count += during[i];
    $display("MEASURED intx_aggregate: %0d of 4 link changes of port 2 inside a write to an interrupt enable of bridge 2",
             count);
    check(count == 4, $sformatf("%0d of 4 link changes fell inside their write", count));
  endtask

  // Link Disable clears the wires at the link-down it causes, so a message consumed after the
  // write and before the link falls still asserts its wire
  task late_message();
    bit [3:0] previous = seen;
    int asserts_before = asserts[1];
    int deasserts_before = deasserts[1];
    int waited = 0;
    note("INTA of port 2 between its Link Disable write and the link-down");
    env.dll[2].down_delay = 400;
    write_bridge(2, REG_LINK_CONTROL, 32'h0000_0010, 4'h1);
    check(env.dll[2].link_up, "the link of port 2 fell before the completion of its Link Disable write");
    void'(send(2, intx_message(2, 0, 1'b1)));
    while (asserts[1] == asserts_before && env.dll[2].link_up && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(asserts[1] == asserts_before + 1, "no Assert_INTB before the link of port 2 fell");
    wait_link(2, 1'b0);
    link_down_clears(2, "Link Disable after INTA", previous);
    check(deasserts[1] == deasserts_before + 1, $sformatf(
          "%0d Deassert_INTB messages at the link-down of port 2, expected 1",
          deasserts[1] - deasserts_before));
    env.dll[2].down_delay = 0;
    write_bridge(2, REG_LINK_CONTROL, 32'h0, 4'h1);
    wait_link(2, 1'b1);
    expect_wires(seen, "after the link of port 2 came back");
  endtask

  // A hot reset forgets the wires and their sent state without sending Deassert_INTx
  task hot_reset();
    int earlier_deasserts;
    int earlier_asserts = asserts[0];
    note("hot reset of the switch with wires A and B asserted");
    intx(1, 0, 1'b1);
    intx(NUM_DOWN, (6 - NUM_DOWN) % 4, 1'b1);
    earlier_deasserts = deasserts.sum();
    env.dll[0].enable_link = 1'b0;
    while (env.dll[0].link_up) env.wait_cycles(1);
    env.flush_traffic();
    env.wait_cycles(300);
    env.flush_traffic();
    env.dll[0].enable_link = 1'b1;
    env.wait_links_up();

    // The host forgets its wires with the reset
    seen = 4'h0;
    foreach (port_wires[p]) port_wires[p] = 4'h0;
    env.cfg.primary_bus  = 0;
    env.cfg.internal_bus = 0;
    configure();
    settle();
    check(deasserts.sum() == earlier_deasserts, $sformatf(
          "%0d Deassert_INTx messages after the hot reset", deasserts.sum() - earlier_deasserts));
    intx(1, 0, 1'b1);
    check(asserts[0] == earlier_asserts + 2, $sformatf(
          "wire A asserted %0d times across the hot reset, expected 2", asserts[0] - earlier_asserts));
    intx(1, 0, 1'b0);
  endtask
endclass

// INTx messages behind posted writes that wait for host credits
class qps_test_intx_behind_credits extends qps_intx_test;
  localparam int HOST_DATA_CREDITS = 64;
  int host_writes;
  longint last_write_cycle;

  function new();
    super.new("intx_behind_credits");
  endfunction

  // The host advertises few posted data credits, so 64-byte writes stall while header credits remain
  virtual function void prepare();
    env.dll[0].tx.init_d[CLASS_P] = HOST_DATA_CREDITS;
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (port == 0 && tlp.is_mem_write() && tlp.requester_id == device(1)) begin
      host_writes++;
      last_write_cycle = qps_report::cycle;
    end
  endfunction

  function int host_free_header();
    return (env.dll[0].tx.limit_h[CLASS_P] - env.dll[0].tx.consumed_h[CLASS_P]) & 8'hff;
  endfunction

  function int host_free_data();
    return (env.dll[0].tx.limit_d[CLASS_P] - env.dll[0].tx.consumed_d[CLASS_P]) & 12'hfff;
  endfunction

  // Posted header credits of port 1 that its partner holds
  function int port_free_header(int port);
    return (env.dll[port].rx.adv_h[CLASS_P] - env.dll[port].rx.consumed_h[CLASS_P]) & 8'hff;
  endfunction

  task send_writes(int count, int bytes, int first);
    for (int i = 0; i < count; i++)
      void'(send(1, new_mem_write(qps_address_map::host_address(first + i), bytes, device(1))));
  endtask

  task wait_writes(int count, int limit = 20000);
    int waited = 0;
    while (host_writes < count && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
  endtask

  // An Assert_INTA takes effect only after the writes ahead of it have left
  task behind_stalled_writes();
    int fit;
    int total;
    qps_rx_item last_item;
    env.dll[0].tx.hold_class[CLASS_P] = 1'b1;
    fit = host_free_data() / 4;
    total = fit + 4;
    note($sformatf("%0d writes of 64 bytes and an INTA from port 1, the host has data for %0d",
                   total, fit));
    send_writes(total, 64, 0);
    last_item = send(1, intx_message(1, 0, 1'b1));
    env.wait_sent(last_item);
    env.wait_cycles(400);
    check(host_writes == fit, $sformatf("%0d writes left before the host returned credits, expected %0d",
                                        host_writes, fit));
    check(asserts[0] == 0, "Assert_INTA left while earlier writes of port 1 were still queued");
    env.dll[0].tx.hold_class[CLASS_P] = 1'b0;
    port_wires[1][0] = 1'b1;
    expect_wires(4'h0, "port 1 asserted INTA behind its writes");
    check(host_writes == total, $sformatf("%0d of %0d writes delivered", host_writes, total));
    check(asserts[0] == 1 && last_message_cycle[0] > last_write_cycle, $sformatf(
          "Assert_INTA at cycle %0d, last write of port 1 at %0d", last_message_cycle[0],
          last_write_cycle));
  endtask

  // A message at the head of the path is consumed while the host has no posted header credit
  task consumed_without_credits();
    int fit;
    int written = host_writes;
    env.wait_cycles(400);
    env.dll[0].tx.hold_class[CLASS_P] = 1'b1;
    fit = host_free_header();
    check(fit <= host_free_data(), $sformatf("the host has %0d posted header and %0d data credits",
                                             fit, host_free_data()));
    note($sformatf("%0d writes of 4 bytes use every posted header credit of the host, then a Deassert_INTA",
                   fit));
    send_writes(fit, 4, 100);
    void'(send(1, intx_message(1, 0, 1'b0)));
    wait_writes(written + fit);
    env.wait_cycles(600);
    check(host_free_header() == 0, $sformatf("the host still has %0d posted header credits",
                                             host_free_header()));
    check(deasserts[0] == 0, "Deassert_INTA left without a posted header credit at the host");
    check(port_free_header(1) == initial_header_credits(1, CLASS_P), $sformatf(
          "port 1 holds %0d of %0d posted header credits, so the Deassert_INTA was not consumed",
          port_free_header(1), initial_header_credits(1, CLASS_P)));
    env.dll[0].tx.hold_class[CLASS_P] = 1'b0;
    port_wires[1][0] = 1'b0;
    expect_wires(4'h1, "host credits returned");
  endtask

  // Writes and an Assert_INTA queued behind a host short of credits, then the link of port 1 fails
  task queued_across_link_down();
    int fit;
    int total;
    int written = host_writes;
    qps_rx_item last_item;
    intx(1, 1, 1'b1);
    env.wait_cycles(400);
    env.dll[0].tx.hold_class[CLASS_P] = 1'b1;
    fit = host_free_data() / 4;
    total = fit + 4;
    note($sformatf("%0d writes and an INTA queued behind a host short of credits, then port 1 fails",
                   total));
    send_writes(total, 64, 200);
    last_item = send(1, intx_message(1, 0, 1'b1));
    env.wait_sent(last_item);
    env.wait_cycles(200);
    check(host_writes - written < total, "every write left, so the INTA was not queued behind them");

    env.dll[1].enable_link = 1'b0;
    wait_link(1, 1'b0);
    env.wait_cycles(100);
    env.dll[0].tx.hold_class[CLASS_P] = 1'b0;
    link_down_clears(1, "the link failure", 4'h2);
    check(host_writes - written == total, $sformatf("%0d of %0d writes delivered",
                                                    host_writes - written, total));
    check(asserts[0] == 1 && seen == 4'h0, $sformatf(
          "the INTA of the failed port reached the host: %0d asserts of wire A, wires %04b",
          asserts[0], seen));
  endtask

  virtual task body();
    configure();
    behind_stalled_writes();
    consumed_without_credits();
    queued_across_link_down();

    note("port 1 back with its wires clear, then port 2 uses the same upstream wire");
    env.dll[1].enable_link = 1'b1;
    release_port(1);
    expect_wires(seen, "after port 1 was released");
    intx(2, 3, 1'b1);
    intx(2, 3, 1'b0);
    check(asserts[0] == 2 && deasserts[0] == 2 && seen == 4'h0, $sformatf(
          "wire A after port 2 alone: %0d asserts, %0d deasserts, wires %04b",
          asserts[0],
          deasserts[0],
          seen
          ));
  endtask
endclass

// MSI writes of downstream bridges on link and containment events
class qps_test_msi_events extends qps_directed_test;
  bit [63:0] msi_address[NUM_PORTS];
  bit [15:0] msi_data[NUM_PORTS];
  int msi_count[NUM_PORTS];
  int expected[NUM_PORTS];

  function new();
    super.new("msi_events");
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (port != 0 || !tlp.is_mem_write()) return;
    for (int k = 1; k < NUM_PORTS; k++) begin
      bit format_ok;
      if (msi_address[k] == 0 || tlp.address != msi_address[k]) continue;
      format_ok = tlp.payload.size() == 4 && tlp.payload[0] == msi_data[k][7:0] &&
          tlp.payload[1] == msi_data[k][15:8] && tlp.payload[2] == 8'h00 &&
          tlp.payload[3] == 8'h00 && tlp.first_be == 4'hf && tlp.last_be == 4'h0 &&
          tlp.tc == 0 && tlp.tag == 0 && tlp.requester_id == downstream_bridge(k) &&
          (tlp.fmt == (msi_address[k][63:32] == 0 ? FMT_3DW_DATA : FMT_4DW_DATA));
      check(format_ok, $sformatf("MSI write of bridge %0d has wrong fields: %s", k, tlp.sprint()));
      msi_count[k]++;
    end
  endfunction

  task expect_msi(int port, int added, string when);
    expected[port] += added;
    check(msi_count[port] == expected[port], $sformatf(
          "bridge %0d %s: %0d MSI writes, expected %0d", port, when, msi_count[port], expected[port]
          ));
  endtask

  task link_cycle(int port);
    write_bridge(port, REG_LINK_CONTROL, 32'h0000_0010, 4'h1);
    wait_link(port, 1'b0);
    env.wait_cycles(100);
    write_bridge(port, REG_LINK_CONTROL, 32'h0, 4'h1);
    wait_link(port, 1'b1);
    settle();
  endtask

  task clear_link_event(int port);
    write_bridge(port, REG_SLOT_CONTROL, 32'h0100_0000, 4'b1000);
  endtask

  task slot_enables(int port, bit hot_plug, bit link_event);
    write_bridge(port, REG_SLOT_CONTROL, {19'h0, link_event, 6'h0, hot_plug, 5'h0}, 4'b0011);
  endtask

  task contain(int port);
    void'(send(port, new_mem_write(
               {qps_address_map::host_address(7)[63:12], 12'hfc0}, 128, device(port))));
    wait_link(port, 1'b0);
    settle();
  endtask

  task release_port(int port);
    write_bridge(port, REG_CTN_STS, 32'h1);
    wait_link(port, 1'b1);
    settle();
  endtask

  task events_of(int port);
    note($sformatf("bridge %0d: MSI to %016h", port, msi_address[port]));
    write_bridge(port, REG_MSI_ADDRESS, msi_address[port][31:0]);
    write_bridge(port, REG_MSI_UPPER, msi_address[port][63:32]);
    write_bridge(port, REG_MSI_DATA, {16'h0, msi_data[port]});
    write_bridge(port, REG_MSI_CONTROL, 32'h0001_0000, 4'b0100);
    clear_link_event(port);

    note("link change with the event disabled");
    link_cycle(port);
    expect_msi(port, 0, "after a link change with the event disabled");
    slot_enables(port, 1'b1, 1'b1);
    settle();
    expect_msi(port, 0, "after enabling the event while its status was already set");

    note("link change with the event enabled");
    clear_link_event(port);
    link_cycle(port);
    expect_msi(port, 1, "after a link change with the event enabled");
    clear_link_event(port);
    link_cycle(port);
    expect_msi(port, 1, "after clearing the status and a second link change");

    note("link change with only Data Link Layer State Changed Enable");
    slot_enables(port, 1'b0, 1'b1);
    clear_link_event(port);
    link_cycle(port);
    expect_msi(port, 0, "with Hot-Plug Interrupt Enable clear");

    note("link change with Bus Master Enable of the bridge clear");
    slot_enables(port, 1'b1, 1'b1);
    write_bridge(port, REG_COMMAND, 32'h0000_0002);
    clear_link_event(port);
    link_cycle(port);
    expect_msi(port, 0, "with Bus Master Enable clear");
    write_bridge(port, REG_COMMAND, 32'h0000_0006);

    note("link change with Bus Master Enable of the upstream bridge clear");
    write_bridge(0, REG_COMMAND, 32'h0000_0002);
    clear_link_event(port);
    link_cycle(port);
    expect_msi(port, 0, "with Bus Master Enable of the upstream bridge clear");
    write_bridge(0, REG_COMMAND, 32'h0000_0006);
    slot_enables(port, 1'b0, 1'b0);
    clear_link_event(port);
    settle();
    expect_msi(port, 0, "after Bus Master Enable was set again");

    note("containment with INT_EN set");
    write_bridge(port, REG_CTN_CTL, 32'h0000_061f);
    contain(port);
    expect_msi(port, 1, "after containment with INT_EN set");
    release_port(port);
    expect_msi(port, 0, "after the release");

    note("containment with INT_EN clear");
    write_bridge(port, REG_CTN_CTL, 32'h0000_021f);
    contain(port);
    expect_msi(port, 0, "after containment with INT_EN clear");
    release_port(port);
    clear_link_event(port);
    write_bridge(port, REG_MSI_CONTROL, 32'h0, 4'b0100);
    settle();
  endtask

  virtual task body();
    configure();
    msi_address[1] = 64'h0000_0000_fee0_1000;
    msi_data[1] = 16'h4321;
    msi_address[NUM_DOWN] = 64'h0000_0001_fee0_2000;
    msi_data[NUM_DOWN] = 16'h8765;
    events_of(1);
    events_of(NUM_DOWN);
  endtask
endclass
