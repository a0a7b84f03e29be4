// Receive triggers of one port in one cycle

// A sop fails an open write on a drive, and its own one-beat TLP carries a second receive trigger
class qps_test_trigger_with_failing_sop extends qps_contain_test;
  localparam int CASE_OVERFLOW = 0;
  localparam int CASE_POISONED = 2;
  localparam int NUM_CASES = 3;
  localparam int WRITE_DWORDS = 32;
  localparam int HOST_READS = 48;
  localparam int FIRST_TAG = 'h40;
  localparam int READY_RETURN = 42;
  localparam int RECEIVE_TAKE = 6;
  localparam bit [31:0] CONTROL_RESET = 32'h0000_021f;

  string case_labels[NUM_CASES] = '{
      "overflowing read",
      "overflowing read, MALFORMED_EN clear",
      "poisoned write, POISON_ARM set"
  };
  string case_keys[NUM_CASES] = '{"overflow", "overflow_alone", "poisoned"};
  bit [31:0] controls[NUM_CASES] = '{CONTROL_RESET, 32'h0000_0217, 32'h0000_031f};
  string selected_case;
  int rounds;
  bit stopped;

  // Close of the first round of each port, as offsets from T
  bit first_closed[NUM_PORTS];
  longint first_disable[NUM_PORTS];
  longint first_valid[NUM_PORTS];

  function new();
    super.new("trigger_with_failing_sop");
    if (!$value$plusargs("trigger_case=%s", selected_case)) selected_case = "all";
  endfunction

  // Short credit round trips keep the host's reads crossing the drive's port at the trigger
  virtual function void prepare();
    for (int p = 0; p < NUM_PORTS; p++) env.dll[p].tx.round_trip = 20;
  endfunction

  // Host memory below 4 GB, reached with a 3-dword header
  function bit [63:0] host_low(int index);
    return 64'h1000_0000 + 64'(index) * 64'h1000;
  endfunction

  // Outcome by the receive rules. Overflow (rule 4) is checked ahead of the containment of a TLP
  // open at T (rule 5), and the poisoned write (rule 6) after it. The TLP of the failing sop is
  // open at T.
  function void predict(int which, bit [31:0] control, output bit [4:0] triggers,
                        output bit [7:0] kinds, output int cutting_reason);
    bit malformed_on = control[TRIGGER_MALFORMED];
    triggers = 5'h0;
    kinds = 8'h0;
    kinds[KIND_MALFORMED] = 1'b1;
    if (malformed_on) triggers[TRIGGER_MALFORMED] = 1'b1;
    if (which != CASE_POISONED) begin
      cutting_reason = REASON_OVERFLOW;
      kinds[KIND_OVERFLOW] = 1'b1;
      if (control[TRIGGER_OVERFLOW]) triggers[TRIGGER_OVERFLOW] = 1'b1;
    end else if (malformed_on) begin
      cutting_reason = REASON_CONTAINED;
    end else begin
      cutting_reason = REASON_POISONED;
      kinds[KIND_POISONED] = 1'b1;
      if (control[TRIGGER_POISON] && control[8]) triggers[TRIGGER_POISON] = 1'b1;
    end
  endfunction

  function bit wanted(int which);
    return selected_case == "all" || selected_case == case_keys[which];
  endfunction

  task record_count(int port, int reason, output int count);
    bit [31:0] value;
    read_bridge(port, REG_REASON_COUNT0 + 4 * reason, value);
    count = int'(value);
  endtask

  task empty_log(int port);
    bit [31:0] value;
    read_bridge(port, REG_LOG_CTL, value);
    repeat (int'(value[2:0])) write_bridge(port, REG_LOG_CTL, 32'h100, 4'b0010);
  endtask

  // Read a register and compare it with the model, which must know the needed bits
  task compare_model(int port, int offset, bit [31:0] needed, string what, output bit [31:0] value,
                     output bit [31:0] predicted);
    bit [31:0] known = env.model.known_bits(port, offset);
    predicted = env.model.read_register(port, offset);
    read_bridge(port, offset, value);
    check((known & needed) == needed, $sformatf(
          "%s: the model cannot predict bits %08h", what, needed & ~known));
    check((value & known) == (predicted & known), $sformatf(
          "%s reads %08h, the model predicts %08h under mask %08h",
          what,
          value,
          predicted & known,
          known
          ));
  endtask

  // The difference has been reported. Retire the expected completions of register reads that
  // were answered otherwise, so that later waits for a quiet switch do not run to their limit.
  function void retire_answered_reads(string label);
    for (int i = env.sb.pending.size() - 1; i >= 0; i--) begin
      qps_expect item = env.sb.pending[i];
      if (item.ingress == null || !item.ingress.is_cfg() || item.ingress.has_data() ||
          item.ingress.requester_id != env.cfg.requester_id ||
          env.cfg.outstanding.exists(
              int'(item.ingress.tag)
          ))
        continue;
      note($sformatf("%s: retiring the expected answer of %s", label, item.ingress.sprint()));
      item.resolved = 1'b1;
      env.sb.pending.delete(i);
    end
  endfunction

  function bit same_header(bit [31:0] header[4], qps_tlp tlp);
    byte_q_t bytes = tlp.to_bytes();
    int dwords = tlp.header_dwords();
    for (int i = 0; i < 4; i++) begin
      bit [31:0] expected = 32'h0;
      if (i < dwords) expected = {bytes[4*i], bytes[4*i+1], bytes[4*i+2], bytes[4*i+3]};
      if (header[i] != expected) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Both records are written when the receive checks end in the same cycle, so either order is
  // correct. Each record is removed once read.
  task expect_records(int port, qps_tlp write, qps_tlp cutting, int cutting_reason, string label);
    bit [31:0] value;
    bit [31:0] header[4];
    bit found_write = 1'b0;
    bit found_cutting = 1'b0;
    int count;
    read_bridge(port, REG_LOG_CTL, value);
    count = int'(value[2:0]);
    check(count == 2, $sformatf("%s: %0d log records, expected 2", label, count));
    repeat (count) begin
      int reason;
      int source;
      read_bridge(port, REG_LOG_INFO, value);
      reason = int'(value[7:4]);
      source = int'(value[10:8]);
      for (int i = 0; i < 4; i++) read_bridge(port, REG_LOG_HDR0 + 4 * i, header[i]);
      note($sformatf(
           "%s: log record reason %0d, source port %0d, header %08h %08h %08h %08h",
           label,
           reason,
           source,
           header[0],
           header[1],
           header[2],
           header[3]
           ));
      if (source == port && reason == REASON_MALFORMED && same_header(header, write))
        found_write = 1'b1;
      else if (source == port && reason == cutting_reason && same_header(header, cutting))
        found_cutting = 1'b1;
      else
        check(1'b0, $sformatf(
              "%s: log record of reason %0d from port %0d not expected", label, reason, source));
      write_bridge(port, REG_LOG_CTL, 32'h100, 4'b0010);
    end
    check(found_write, $sformatf("%s: no MALFORMED record with the header of the write", label));
    check(found_cutting, $sformatf(
          "%s: no record of reason %0d with the header of the cutting TLP", label, cutting_reason));
  endtask

  task round(int port, int which);
    string label = $sformatf("port %0d, %s", port, case_labels[which]);
    bit [31:0] control = controls[which];
    int credits = initial_header_credits(port, CLASS_NP);
    int beat_dwords = env.dll[port].width_bytes / 4;
    int write_beats = (3 + WRITE_DWORDS + beat_dwords - 1) / beat_dwords;
    int reasons[4] = '{REASON_MALFORMED, REASON_OVERFLOW, REASON_CONTAINED, REASON_POISONED};
    int counts_before[4];
    int wanted_added[4];
    int base = 64 * rounds;
    bit [4:0] triggers;
    bit [7:0] kinds;
    int cutting_reason;
    qps_tlp open_tlp;
    qps_tlp cutting_tlp;
    qps_rx_item read;
    qps_rx_item write;
    qps_rx_item cutting;
    qps_rx_item last_host_read;
    longint t;
    longint seen;
    longint trigger;
    bit [31:0] value;
    bit [31:0] predicted;

    rounds++;
    predict(which, control, triggers, kinds, cutting_reason);
    note($sformatf(
         "%s: QPS_CTN_CTL %03h, expected TRIGGER %05b, error kinds %02h, cutting TLP dropped as reason %0d",
         label,
         control,
         triggers,
         kinds,
         cutting_reason
         ));

    // Forget the host reads of the last round
    for (int tag = FIRST_TAG; tag < FIRST_TAG + HOST_READS; tag++) begin
      forwarded_cycle.delete(tag);
      answer_cycle.delete(tag);
      answer_status.delete(tag);
      answer_count.delete(tag);
    end

    // Set the enables and start from an empty log
    write_bridge(port, REG_CTN_CTL, control);
    empty_log(port);
    foreach (reasons[i]) record_count(port, reasons[i], counts_before[i]);

    // The host takes nothing and answers nothing, and the drive leaves the host's reads open
    env.endpoint[0].auto_complete = 1'b0;
    env.endpoint[port].auto_complete = 1'b0;
    env.dll[0].tx.stall = 1'b1;

    // Use every non-posted header credit of the drive
    for (int i = 0; i < credits; i++)
      read = send(port, new_mem_read(host_low(base + i), 4, device(port), 8'(i)));
    env.wait_sent(read, 2000);
    check(env.dll[port].rx.advertised_header_room(CLASS_NP) == 0, $sformatf(
          "%s: %0d non-posted header credits left after %0d reads",
          label,
          env.dll[port].rx.advertised_header_room(
              CLASS_NP
          ),
          credits
          ));

    // Start the host's reads toward the port, so that they cross it at the trigger
    send_reads(port, HOST_READS, FIRST_TAG, 64, last_host_read);
    env.wait_cycles(20);

    // Queue the write and the TLP whose sop fails it
    open_tlp = new_mem_write(host_low(base + 32), 4 * WRITE_DWORDS, device(port));
    check(open_tlp.header_dwords() == 3 && open_tlp.to_beats(env.dll[port].width_bytes
          ).size() == write_beats, $sformatf(
          "%s: the write has a %0d-dword header and %0d beats, expected 3 and %0d",
          label,
          open_tlp.header_dwords(),
          open_tlp.to_beats(
              env.dll[port].width_bytes
          ).size(),
          write_beats
          ));
    if (which == CASE_POISONED) begin
      cutting_tlp = new_mem_write(host_low(base + 33), 4, device(port));
      cutting_tlp.ep = 1'b1;
      cutting = new(cutting_tlp);
    end else begin
      cutting_tlp = new_mem_read(host_low(base + 33), 4, device(port), 8'(credits));
      cutting = new(cutting_tlp);
      cutting.overflow = 1'b1;
    end
    write = new(open_tlp);
    write.cut_beats = 2;
    write.cut_delay = 1;
    env.send_item(port, write);
    env.send_item(port, cutting);
    env.wait_sent(cutting, 2000);
    t = write.start_cycle;

    // The port model judges the credits of a sop at the next edge
    env.wait_cycles(2);

    // Confirm the placement
    check(
        write.cut && write.beat_cycles.size() == 2, $sformatf(
        "%s: the write was sent with %0d beats, cut %0d", label, write.beat_cycles.size(), write.cut
        ));
    if (write.beat_cycles.size() == 2)
      check(write.beat_cycles[1] == t + 1, $sformatf(
            "%s: second beat of the write in cycle %0d, sop in %0d", label, write.beat_cycles[1], t
            ));
    check(cutting.start_cycle == t + 2 && cutting.end_cycle == t + 2 && !cutting.aborted, $sformatf(
          "%s: the cutting TLP ran from cycle %0d to %0d, the write started in %0d",
          label,
          cutting.start_cycle,
          cutting.end_cycle,
          t
          ));
    check(cutting.over_credit == (which != CASE_POISONED), $sformatf(
          "%s: the cutting TLP was %sbeyond the advertised credits",
          label,
          cutting.over_credit ? "" : "not "
          ));
    note($sformatf(
         "%s: write sop in cycle %0d (%0d of %0d beats), cutting %s in cycle %0d",
         label,
         t,
         write.beat_cycles.size(),
         write_beats,
         cutting_tlp.kind_name(),
         cutting.start_cycle
         ));

    // Give port 0 its transmit ready back
    while (qps_report::cycle < t + READY_RETURN) env.wait_cycles(1);
    env.dll[0].tx.stall = 1'b0;

    // The model places T at the cutting sop
    wait_contained(port, trigger);
    seen = cutting.end_cycle + 1;
    check(trigger == cutting.end_cycle, $sformatf(
          "%s: the model places the trigger in cycle %0d, the cutting sop is in cycle %0d",
          label,
          trigger,
          cutting.end_cycle
          ));

    // Close bounds, counted from the switch's sampling edge of the cutting sop
    wait_answers(FIRST_TAG, HOST_READS);
    env.wait_cycles(300);
    report_figures(label, port, trigger, FIRST_TAG, HOST_READS, t);
    note($sformatf(
         "%s: T in cycle %0d, link_disable rose in %0d (T + %0d), fc_valid fell in %0d (T + %0d), last transmit beat in %0d (T + %0d)",
         label,
         seen,
         disable_rise[port],
         disable_rise[port] - seen,
         valid_fall[port],
         valid_fall[port] - seen,
         last_accept[port],
         last_accept[port] - seen
         ));
    check(disable_rise[port] >= seen + RECEIVE_TAKE, $sformatf(
          "%s: link_disable rose in cycle %0d, before T + %0d",
          label,
          disable_rise[port],
          RECEIVE_TAKE
          ));
    check(
        valid_fall[port] >= seen + RECEIVE_TAKE && valid_fall[port] <= seen + 16, $sformatf(
        "%s: fc_valid fell in cycle %0d, T + %0d", label, valid_fall[port], valid_fall[port] - seen
        ));

    // Every round takes effect in T + 6, so each must close the port as the first round did
    if (which == CASE_OVERFLOW) begin
      first_closed[port]  = 1'b1;
      first_disable[port] = disable_rise[port] - seen;
      first_valid[port]   = valid_fall[port] - seen;
    end else if (first_closed[port]) begin
      check(
          disable_rise[port] - seen == first_disable[port] &&
          valid_fall[port] - seen == first_valid[port],
          $sformatf(
          "%s: link_disable rose in T + %0d and fc_valid fell in T + %0d, in T + %0d and T + %0d with both triggers",
          label,
          disable_rise[port] - seen,
          valid_fall[port] - seen,
          first_disable[port],
          first_valid[port]
          ));
    end else begin
      note($sformatf(
           "%s: close cycle not compared, because the round with both triggers did not run", label
           ));
    end
    settle();

    // Containment status, error kinds and records
    compare_model(port, REG_CTN_STS, 32'h0000_013f, {label, ": QPS_CTN_STS"}, value, predicted);
    note($sformatf(
         "%s: QPS_CTN_STS reads %03h, the model predicts %03h (HOLDING not predicted)",
         label,
         value[9:0],
         predicted[9:0]
         ));
    check(predicted[0] && predicted[8] && predicted[5:1] == triggers, $sformatf(
          "%s: the model predicts QPS_CTN_STS %03h, the specification CONTAINED, CLOSED and TRIGGER %05b",
          label,
          predicted[9:0],
          triggers
          ));
    check(value[5:1] == triggers, $sformatf(
          "%s: TRIGGER reads %05b, expected %05b", label, value[5:1], triggers));
    compare_model(port, REG_ERR_STS, 32'h0000_00ff, {label, ": QPS_ERR_STS"}, value, predicted);
    check(predicted[7:0] == kinds, $sformatf(
          "%s: the model predicts error kinds %02h, the specification %02h",
          label,
          predicted[7:0],
          kinds
          ));
    foreach (reasons[i]) begin
      int count;
      int model_count = env.sb.record_count(port, reasons[i]);
      record_count(port, reasons[i], count);
      wanted_added[i] = (reasons[i] == REASON_MALFORMED || reasons[i] == cutting_reason) ? 1 : 0;
      check(count - counts_before[i] == wanted_added[i], $sformatf(
            "%s: %0d records of reason %0d, expected %0d",
            label,
            count - counts_before[i],
            reasons[i],
            wanted_added[i]
            ));
      check(model_count == count, $sformatf(
            "%s: QPS_REASON_COUNT%0d reads %0d, the model counts %0d",
            label,
            reasons[i],
            count,
            model_count
            ));
    end
    expect_records(port, open_tlp, cutting_tlp, cutting_reason, label);

    // A read that disagreed with the model leaves its expected completion pending
    if (env.sb.outstanding() > 0) retire_answered_reads(label);
    if (env.sb.outstanding() > 0) begin
      note(
          $sformatf(
          "stopping after %s, which left %0d expected TLPs undelivered", label, env.sb.outstanding()
          ));
      stopped = 1'b1;
      return;
    end

    // Release the port and use it again
    write_bridge(port, REG_ERR_STS, 32'h0000_00ff);
    write_bridge(port, pcie_cap[port] + 8, 32'h000f_0000, 4'b1100);
    env.endpoint[0].auto_complete = 1'b1;
    env.endpoint[port].auto_complete = 1'b1;
    release_port(port);
    write_bridge(port, REG_CTN_CTL, CONTROL_RESET);
    exercise(port, 'hf0);
    note($sformatf("%s: released and used again", label));
  endtask

  virtual task body();
    configure();
    start_watch();
    note($sformatf("case %s on every downstream port", selected_case));
    for (int port = 1; port < NUM_PORTS && !stopped; port++)
      for (int which = 0; which < NUM_CASES && !stopped; which++)
        if (wanted(which)) round(port, which);
    note($sformatf("%0d rounds", rounds));
    if (!stopped) check_buffer(1'b1, "after the rounds");
  endtask

  virtual task end_checks();
    check(rounds > 0, $sformatf("no round ran for case %s", selected_case));
  endtask
endclass

class qps_trigger_registry;
  static function qps_test create(string name);
    case (name)
      "trigger_with_failing_sop": begin
        qps_test_trigger_with_failing_sop selected = new();
        return selected;
      end
      default: return null;
    endcase
  endfunction
endclass
