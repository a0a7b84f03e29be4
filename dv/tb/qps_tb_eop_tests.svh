// Eop dwords field tests

// Eop beats whose dwords field is 0 or above W/32, on every port
class qps_test_eop_dwords_field extends qps_contain_test;
  localparam int SHAPE_ZERO_AFTER_FULL = 0;
  localparam int SHAPE_ABOVE_WIDTH = 1;
  localparam int SHAPE_ONE_BEAT_ZERO = 2;
  localparam int SHAPE_ONE_BEAT_ABOVE = 3;
  localparam int NUM_SHAPES = 4;

  // Write deliveries by address, at any port
  int delivered_at[bit [63:0]];
  int next_index;
  int bad_sent;

  // Cases and shapes to run, all by default
  string selected_case;
  int selected_shape;

  function new();
    super.new("eop_dwords_field");
    if (!$value$plusargs("eop_case=%s", selected_case)) selected_case = "all";
    if (!$value$plusargs("eop_shape=%d", selected_shape)) selected_shape = -1;
  endfunction

  function bit wanted(string label, int shape = -1);
    return (selected_case == "all" || selected_case == label) &&
        (selected_shape < 0 || shape < 0 || selected_shape == shape);
  endfunction

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (!tlp.is_mem_write()) return;
    if (!delivered_at.exists(tlp.address)) delivered_at[tlp.address] = 0;
    delivered_at[tlp.address]++;
  endfunction

  function int deliveries(qps_tlp tlp);
    return delivered_at.exists(tlp.address) ? delivered_at[tlp.address] : 0;
  endfunction

  function int beat_dwords(int port);
    return env.dll[port].width_bytes / 4;
  endfunction

  function string shape_name(int shape);
    case (shape)
      SHAPE_ZERO_AFTER_FULL: return "field 0 after full beats";
      SHAPE_ABOVE_WIDTH: return "field W/32 + 1 after full beats";
      SHAPE_ONE_BEAT_ZERO: return "one beat with field 0";
      default: return "one beat with field W/32 + 1";
    endcase
  endfunction

  // Write with a 3-dword header: a drive writes to host memory, the host to drive 1
  function qps_tlp write_of(int port, int length);
    bit [63:0] address;
    next_index++;
    if (port == 0) address = address_in(1, 1'b0, 'h10_0000 + 'h1000 * next_index);
    else address = 64'h1000_0000 + 64'(next_index) * 64'h1000;
    return new_mem_write(address, 4 * length, (port == 0) ? root() : device(port));
  endfunction

  // Bad TLP of a shape, sized so that the dwords the fields count match its header
  function qps_rx_item bad_item(int port, int shape);
    int width = beat_dwords(port);
    qps_rx_item item;
    case (shape)
      SHAPE_ZERO_AFTER_FULL: begin
        item = new(write_of(port, 13));
        item.eop_field = 0;
        item.eop_beats = 16 / width + 1;
      end
      SHAPE_ABOVE_WIDTH: begin
        item = new(write_of(port, 16 + width + 1 - 3));
        item.eop_field = width + 1;
        item.eop_beats = 16 / width + 1;
      end
      SHAPE_ONE_BEAT_ZERO: begin
        item = new(write_of(port, 4));
        item.eop_field = 0;
        item.eop_beats = 1;
      end
      default: begin
        item = new(write_of(port, width + 1 - 3));
        item.eop_field = width + 1;
        item.eop_beats = 1;
      end
    endcase
    return item;
  endfunction

  // Header as received: dword 0 reads as 0 for a one-beat TLP with a field of 0
  function void received_header(int port, qps_rx_item item, output bit [31:0] header[4]);
    byte_q_t bytes = item.received_bytes(env.dll[port].width_bytes);
    int dwords = (bytes.size() > 0 && bytes[0][5]) ? 4 : 3;
    header = '{default: 32'h0};
    for (int i = 0; i < dwords; i++)
    if (4 * i + 3 < bytes.size())
      header[i] = {bytes[4*i], bytes[4*i+1], bytes[4*i+2], bytes[4*i+3]};
  endfunction

  // Read a register and compare it with the model, which must predict the bits of the mask
  task read_model(int port, int offset, bit [31:0] mask, output bit [31:0] value,
                  input string what);
    bit [31:0] predicted = env.model.read_register(port, offset);
    bit [31:0] known = env.model.known_bits(port, offset);
    read_bridge(port, offset, value);
    check((known & mask) == mask, $sformatf(
          "%s: the model cannot predict bits %08h of %03h in bridge %0d", what, mask & ~known,
          offset, port));
    check(((value ^ predicted) & known & mask) == 0, $sformatf(
          "%s: register %03h of bridge %0d reads %08h, the model predicts %08h under mask %08h",
          what, offset, port, value, predicted, known & mask));
  endtask

  task record_count(int port, int reason, output int count);
    bit [31:0] value;
    read_model(port, REG_REASON_COUNT0 + 4 * reason, 32'hffff_ffff, value,
               $sformatf("reason %0d count", reason));
    count = int'(value);
  endtask

  // Clear the counters, then pop every record. The model keeps the FIFO contents exact across a
  // pop only while the log has taken at most four records since the last CLEAR.
  task empty_log(int port);
    bit [31:0] value;
    write_bridge(port, REG_LOG_CTL, 32'h200);
    read_bridge(port, REG_LOG_CTL, value);
    repeat (int'(value[2:0])) write_bridge(port, REG_LOG_CTL, 32'h100);
  endtask

  // The new records of a reason, counted by the bridge and by the model
  task expect_records(int port, int reason, int count_before, int added, string what);
    int count;
    record_count(port, reason, count);
    check(count - count_before == added, $sformatf(
          "%s: %0d new records of reason %0d in bridge %0d, expected %0d", what,
          count - count_before, reason, port, added));
  endtask

  // The head record of the log is the bad TLP's, MALFORMED with its header as received
  task expect_head_record(int port, qps_rx_item bad, int records, string what);
    bit [31:0] header[4];
    bit [31:0] value;
    received_header(port, bad, header);
    read_model(port, REG_LOG_CTL, 32'h7, value, {what, ", QPS_LOG_CTL"});
    check(int'(value[2:0]) == records, $sformatf(
          "%s: %0d records in the log of bridge %0d, expected %0d", what, value[2:0], port,
          records));
    read_model(port, REG_LOG_INFO, 32'h7f1, value, {what, ", QPS_LOG_INFO"});
    check((value & 32'h7f1) == {21'h0, 3'(port), 4'(REASON_MALFORMED), 4'h1}, $sformatf(
          "%s: QPS_LOG_INFO of bridge %0d reads %08h", what, port, value));
    for (int i = 0; i < 4; i++) begin
      read_model(port, REG_LOG_HDR0 + 4 * i, 32'hffff_ffff, value, $sformatf(
                 "%s, QPS_LOG_HDR%0d", what, i));
      check(value == header[i], $sformatf(
            "%s: QPS_LOG_HDR%0d of bridge %0d reads %08h, received %08h", what, i, port, value,
            header[i]));
    end
  endtask

  // Error status: MALFORMED set, OVERFLOW as given, then cleared for the next case
  task expect_error_status(int port, bit overflow, string what);
    bit [31:0] value;
    read_model(port, REG_ERR_STS, 32'hff, value, {what, ", QPS_ERR_STS"});
    check(value[KIND_MALFORMED] && value[KIND_OVERFLOW] == overflow, $sformatf(
          "%s: QPS_ERR_STS of bridge %0d reads %02h", what, port, value[7:0]));
    write_bridge(port, REG_ERR_STS, 32'hff);
  endtask

  task expect_open(int port, string what);
    bit [31:0] value;
    if (port == 0) return;
    read_model(port, REG_CTN_STS, 32'h13f, value, {what, ", QPS_CTN_STS"});
    check(value[0] == 1'b0 && env.dll[port].link_up, $sformatf(
          "%s: port %0d contained (QPS_CTN_STS %03h, link %0d) with MALFORMED_EN clear", what,
          port, value[9:0], env.dll[port].link_up));
  endtask

  // The bad TLP reached no port, and the good one behind it exactly one
  function void expect_deliveries(qps_rx_item bad, qps_tlp good, string what);
    check(deliveries(bad.tlp) == 0, $sformatf(
          "%s: the bad TLP was delivered %0d times", what, deliveries(bad.tlp)));
    if (good != null)
      check(deliveries(good) == 1, $sformatf(
            "%s: the good TLP behind it was delivered %0d times", what, deliveries(good)));
  endfunction

  // Send a bad TLP and a good one right behind it
  task send_pair(int port, qps_rx_item bad, qps_tlp good, output qps_rx_item follow,
                 input string what);
    env.send_item(port, bad);
    follow = send(port, good);
    env.wait_sent(follow, 5000);
    bad_sent++;
    check(bad.sent && !bad.aborted && bad.beat_cycles.size() == bad.eop_beats, $sformatf(
          "%s: the port model sent %0d of %0d beats", what, bad.beat_cycles.size(),
          bad.eop_beats));
    check(follow.start_cycle == bad.end_cycle + 1, $sformatf(
          "%s: the good TLP started %0d cycles after the bad eop", what,
          follow.start_cycle - bad.end_cycle));
    note($sformatf("%s: %0d beats from %0d, eop field %0d at %0d, good sop at %0d", what,
                   bad.beat_cycles.size(), bad.start_cycle, bad.eop_field, bad.end_cycle,
                   follow.start_cycle));
  endtask

  // MALFORMED_EN clear: the bad TLP is dropped and the good one forwarded
  task open_case(int port, int shape);
    string what = $sformatf("port %0d, %s", port, shape_name(shape));
    qps_rx_item bad = bad_item(port, shape);
    qps_tlp good = write_of(port, 4);
    qps_rx_item follow;
    int malformed_before;
    empty_log(port);
    record_count(port, REASON_MALFORMED, malformed_before);

    send_pair(port, bad, good, follow, what);
    settle(20000, 100);

    expect_records(port, REASON_MALFORMED, malformed_before, 1, what);
    expect_head_record(port, bad, 1, what);
    expect_deliveries(bad, good, what);
    expect_error_status(port, 1'b0, what);
    expect_open(port, what);
  endtask

  // A long write held before its eop beat, so that the egress can start it cut-through
  task cut_through_case(int port, bit must_start);
    int egress = (port == 0) ? 1 : 0;
    int width = beat_dwords(port);
    string what = $sformatf("port %0d, cut-through to port %0d", port, egress);
    qps_rx_item bad = new(write_of(port, 125));
    qps_tlp good = write_of(port, 4);
    qps_rx_item follow;
    int nullified_before = env.dll[egress].tx.nullified_count;
    int nullified;
    int malformed_before;
    bad.eop_field = 0;
    bad.eop_beats = 128 / width + 1;
    bad.stall_before_last = 40;
    empty_log(port);
    record_count(port, REASON_MALFORMED, malformed_before);

    send_pair(port, bad, good, follow, what);
    settle(20000, 100);

    nullified = env.dll[egress].tx.nullified_count - nullified_before;
    if (must_start)
      check(nullified == 1 && last_nullify[egress] > bad.end_cycle, $sformatf(
            "%s: %0d nullified endings at port %0d, expected 1 after the eop at %0d", what,
            nullified, egress, bad.end_cycle));
    else
      check(nullified <= 1, $sformatf(
            "%s: %0d nullified endings at port %0d", what, nullified, egress));
    note($sformatf("%s: %0d nullified endings at port %0d%s", what, nullified, egress,
                   (nullified > 0) ? $sformatf(", %0d cycles after the eop",
                                               last_nullify[egress] - bad.end_cycle) : ""));
    expect_records(port, REASON_MALFORMED, malformed_before, 1, what);
    expect_head_record(port, bad, 1, what);
    expect_deliveries(bad, good, what);
    expect_error_status(port, 1'b0, what);
    expect_open(port, what);
  endtask

  // The bad TLP also goes past the advertised posted header credits, with OVERFLOW_EN set
  task overflow_case(int port);
    int target = (port == 0) ? 1 : 0;
    string what = $sformatf("port %0d, past the credits", port);
    qps_rx_item bad = bad_item(port, SHAPE_ABOVE_WIDTH);
    qps_dll_rx rx = env.dll[port].rx;
    int fillers = 0;
    int waited = 0;
    bit queued = 1'b0;
    int malformed_before;
    int overflow_before;
    empty_log(port);
    record_count(port, REASON_MALFORMED, malformed_before);
    record_count(port, REASON_OVERFLOW, overflow_before);

    // Hold the target so that no posted credit comes back, use up the rest, then send past them
    bad.overflow = 1'b1;
    env.dll[target].tx.stall = 1'b1;
    while (!bad.sent && waited < 5000) begin
      if (rx.idle() && !queued) begin
        if (rx.advertised_header_room(CLASS_P) > 0) begin
          void'(send(port, write_of(port, 1)));
          fillers++;
        end else begin
          env.send_item(port, bad);
          queued = 1'b1;
        end
      end
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(50);
    bad_sent++;
    note($sformatf("%s: %0d writes in credit, then %s at %0d, over credit %0d", what, fillers,
                   shape_name(SHAPE_ABOVE_WIDTH), bad.end_cycle, bad.over_credit));
    check(bad.sent && bad.over_credit, $sformatf(
          "%s: the bad TLP did not go past the credits (%s)", what, rx.credit_state()));
    env.dll[target].tx.stall = 1'b0;
    settle(20000, 100);

    expect_records(port, REASON_MALFORMED, malformed_before, 1, what);
    expect_records(port, REASON_OVERFLOW, overflow_before, 0, what);
    expect_head_record(port, bad, 1, what);
    expect_deliveries(bad, null, what);
    expect_error_status(port, 1'b0, what);
    expect_open(port, what);
  endtask

  // MALFORMED_EN set: containment from the bad eop beat, then the release
  task contained_case(int port, int shape, int first_tag);
    string what = $sformatf("port %0d contained, %s", port, shape_name(shape));
    qps_rx_item bad = bad_item(port, shape);
    qps_tlp good = write_of(port, 4);
    qps_tlp after = write_of(port, 4);
    qps_rx_item follow;
    bit [31:0] value;
    longint trigger;
    longint seen;
    int malformed_before;
    int contained_before;
    write_bridge(port, REG_CTN_CTL, 32'h0000_021f);
    empty_log(port);
    record_count(port, REASON_MALFORMED, malformed_before);
    record_count(port, REASON_CONTAINED, contained_before);

    send_pair(port, bad, good, follow, what);
    wait_contained(port, trigger);
    check(trigger == bad.end_cycle, $sformatf(
          "%s: trigger at %0d, the bad eop beat at %0d", what, trigger, bad.end_cycle));
    env.wait_cycles(300);

    // The switch sees the eop beat one cycle after the port model drives it
    seen = trigger + 1;
    report_figures(what, port, trigger, 0, 0);
    note($sformatf("%s: dn_link_disable rose %0d cycles after T", what, disable_rise[port] - seen));
    check(disable_rise[port] - seen >= 6, $sformatf(
          "%s: dn_link_disable rose %0d cycles after T, before the trigger took effect in T + 6",
          what, disable_rise[port] - seen));
    read_model(port, REG_CTN_STS, 32'h13f, value, {what, ", QPS_CTN_STS"});
    check((value & 32'h13f) == 32'h111, $sformatf(
          "%s: QPS_CTN_STS reads %03h, expected CONTAINED, TRIGGER MALFORMED and CLOSED", what,
          value[9:0]));
    settle(20000, 100);

    expect_records(port, REASON_MALFORMED, malformed_before, 1, what);
    expect_records(port, REASON_CONTAINED, contained_before, 1, what);
    expect_head_record(port, bad, 2, what);
    expect_deliveries(bad, null, what);
    check(deliveries(good) == 0, $sformatf(
          "%s: the TLP whose sop followed the bad eop was delivered %0d times", what,
          deliveries(good)));
    expect_error_status(port, 1'b0, what);

    // Release, then traffic on the new link
    release_port(port);
    void'(send(port, after));
    exercise(port, first_tag);
    check(deliveries(after) == 1, $sformatf(
          "%s: a write after the release was delivered %0d times", what, deliveries(after)));
    read_model(port, REG_CTN_STS, 32'h13f, value, {what, ", QPS_CTN_STS after the release"});
  endtask

  virtual task body();
    configure();
    start_watch();

    // Every port with MALFORMED_EN clear, the upstream port last
    for (int step = 1; step <= NUM_PORTS; step++) begin
      int port = step % NUM_PORTS;
      note($sformatf("port %0d: x%0d, W/32 = %0d, MALFORMED_EN clear", port,
                     env.dll[port].lanes, beat_dwords(port)));
      if (port != 0) write_bridge(port, REG_CTN_CTL, 32'h0000_0217);
      for (int shape = 0; shape < NUM_SHAPES; shape++)
        if (wanted("open", shape)) open_case(port, shape);
      if (wanted("cut_through")) cut_through_case(port, port == 0 || DOWN_LANES == 8);
      if (wanted("overflow")) overflow_case(port);

      // Wait out the credit round trip of the register accesses before the idle check
      settle(20000, 300);
      env.dll[port].rx.check_idle();
    end

    // Containment from the eop beat on every drive port
    for (int port = 1; port < NUM_PORTS; port++)
      for (int shape = 0; shape < NUM_SHAPES; shape++)
        if (wanted("contained", shape)) contained_case(port, shape, 'h40 + 16 * (port - 1) + 4 * shape);
    note($sformatf("%0d TLPs with a bad eop dwords field sent, case %s, shape %0d", bad_sent,
                   selected_case, selected_shape));
    check_buffer(1'b1, "after the bad eop beats");
  endtask
endclass

class qps_eop_registry;
  static function qps_test create(string name);
    case (name)
      "eop_dwords_field": begin
        qps_test_eop_dwords_field selected = new();
        return selected;
      end
      default: return null;
    endcase
  endfunction
endclass
