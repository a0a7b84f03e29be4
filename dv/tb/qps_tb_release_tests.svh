// Release tests

// Release of a contained drive while the host accepts no transmit beat
class qps_test_release_host_held extends qps_reopen_test;
  localparam int HOLD_CYCLES = 3000;

  // Every second stream TLP is a read, so at most 14 reads keep a non-posted header credit of
  // port 0 until their answers have left. The release write then always finds one of the 16.
  localparam int STREAM_TLPS = 28;

  // Posted writes of the drive that wait at port 0 in the second round
  localparam int DRIVE_WRITES = 4;

  longint config_cpl_cycle;
  longint drive_write_cycle;
  int drive_writes_seen;

  function new();
    super.new("release_host_held");
    config_cpl_cycle  = -1;
    drive_write_cycle = -1;
  endfunction

  virtual function void on_delivered(int at, qps_tlp tlp);
    super.on_delivered(at, tlp);
    if (at != 0) return;
    if (tlp.is_cpl() && tlp.requester_id == env.cfg.requester_id && config_cpl_cycle < 0)
      config_cpl_cycle = qps_report::cycle;
    if (tlp.is_mem_write() && tlp.requester_id == device(port)) begin
      drive_write_cycle = qps_report::cycle;
      drive_writes_seen++;
    end
  endfunction

  // Answers the scoreboard still expects at port 0
  function int owed_to_host();
    int count = 0;
    foreach (env.sb.pending[i])
    foreach (env.sb.pending[i].alts[a])
    if (env.sb.pending[i].alts[a].kind == OUT_ANSWER && env.sb.pending[i].alts[a].port == 0) begin
      count++;
      break;
    end
    return count;
  endfunction

  // Send the release without waiting for its completion
  function void start_release();
    reopens_before = env.model.reopen_count[port];
    release_sent = qps_report::cycle;
    release_done = -1;
    config_cpl_cycle = -1;
    env.dll[port].enable_link = 1'b1;
    fork
      begin
        write_bridge(port, REG_CTN_STS, 32'h1);
        release_done = qps_report::cycle;
      end
    join_none
  endfunction

  // Let the host take beats again, and check the reopen bound from the completion of the release
  // and, where the drive's writes wait at port 0, the last of them
  task let_go(bit drive_writes_held, string label);
    longint latest;
    longint limit = qps_model::REOPEN_BOUND + qps_model::REOPEN_MARGIN;
    int waited = 0;
    note($sformatf("%s: host transmit taken up again, %0d answers owed to port 0", label,
                   owed_to_host()));
    env.dll[0].tx.stall = 1'b0;
    while ((config_cpl_cycle < 0 || (drive_writes_held && drive_writes_seen < DRIVE_WRITES)) &&
           waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(config_cpl_cycle >= 0, $sformatf("%s: the release write got no completion", label));
    if (drive_writes_held)
      check(drive_writes_seen == DRIVE_WRITES, $sformatf(
            "%s: %0d of %0d drive writes reached the host", label, drive_writes_seen, DRIVE_WRITES));
    latest = (drive_writes_held && drive_write_cycle > config_cpl_cycle) ? drive_write_cycle :
        config_cpl_cycle;
    while (qps_report::cycle <= latest + limit && valid_rise[port] < release_sent) env.wait_cycles(1);
    check(valid_rise[port] >= release_sent && disable_fall[port] >= release_sent &&
          valid_rise[port] <= latest + limit, $sformatf(
          "%s: dn_fc_valid of port %0d rose at %0d and dn_link_disable fell at %0d, the reopen bound ends at %0d",
          label, port, valid_rise[port], disable_fall[port], latest + limit));
    if (valid_rise[port] < latest)
      $display("MEASURED %s %s: dn_fc_valid rose at %0d, %0d cycles before the release completion left at %0d",
               name, label, valid_rise[port], config_cpl_cycle - valid_rise[port], config_cpl_cycle);
    else
      $display("MEASURED %s %s: dn_fc_valid rose %0d cycles after the last event the reopen waits for, at %0d (target at most %0d)",
               name, label, valid_rise[port] - latest, latest, qps_model::REOPEN_BOUND);
  endtask

  // The port is released, not contained again, and no stall has been seen
  task check_released(string label);
    bit [31:0] status;
    read_bridge(port, REG_CTN_STS, status);
    note($sformatf("%s: QPS_CTN_STS %08h", label, status));
    check(status[9:0] == 10'h0, $sformatf(
          "%s: port %0d reads QPS_CTN_STS %08h, expected released, open and idle", label, port,
          status));
    read_bridge(port, REG_ERR_STS, status);
    check(status[7] == 1'b0, $sformatf("%s: STALL set in QPS_ERR_STS (%08h)", label, status));
  endtask

  virtual task body();
    longint trigger;
    longint held_from;
    int waited = 0;
    configure();
    start_watch();
    write_bridge(port, REG_STALL_TIMEOUT, 32'h1);

    // Round 1: stale backlog toward the drive, release sent as the host stops taking beats
    note("round 1: stale stream, host transmit held from the release write on");
    contain(trigger);
    stream_limit = STREAM_TLPS;
    start_stream();
    env.wait_cycles(20);
    env.dll[port].train_min = 40;
    env.dll[port].train_max = 40;
    held_from = qps_report::cycle;
    env.dll[0].tx.stall = 1'b1;
    start_release();
    note($sformatf("release sent at %0d with the host transmit held, %0d answers owed to port 0",
                   release_sent, owed_to_host()));

    // Stop the stream when dn_fc_valid rises, 40 cycles before the link-up
    while (valid_rise[port] < release_sent && waited < HOLD_CYCLES) begin
      env.wait_cycles(1);
      waited++;
    end
    abandon_stream();
    if (valid_rise[port] >= release_sent)
      $display("MEASURED release_host_held round 1: dn_fc_valid rose %0d cycles into the hold, before the release completion could leave",
               valid_rise[port] - held_from);
    else
      $display("MEASURED release_host_held round 1: dn_fc_valid still low %0d cycles into the hold",
               waited);
    while (qps_report::cycle < held_from + HOLD_CYCLES) env.wait_cycles(1);
    note($sformatf("held %0d cycles, %0d answers owed to port 0, %0d stale TLPs owed toward port %0d",
                   HOLD_CYCLES, owed_to_host(), pending_toward(port), port));
    let_go(1'b0, "round 1");
    wait_link(port, 1'b1, 3000);
    opened = link_up_cycle[port];
    report_reopen("release_host_held round 1");
    env.dll[port].train_min = 4;
    env.dll[port].train_max = 24;
    settle_stream();
    env.wait_cycles(200);
    check(env.dll[port].link_up && link_fall[port] < opened, $sformatf(
          "port %0d went down at %0d after its reopen at %0d", port, link_fall[port], opened));
    foreach (stream_items[i])
    if (stream_items[i].sent && stream_items[i].start_cycle > opened)
      check(1'b0, $sformatf("stream TLP sent at %0d after the link-up", stream_items[i].start_cycle));
    judge_stream("release_host_held", 1'b1, 1'b1, 1'b0);
    check_released("round 1");

    // Round 2: writes of the drive wait at port 0, so the released port holds them
    note("round 2: drive writes held at port 0 through the close and the release");
    env.dll[0].tx.stall = 1'b1;
    held_from = qps_report::cycle;
    drive_writes_seen = 0;
    drive_write_cycle = -1;
    for (int i = 0; i < DRIVE_WRITES; i++)
      void'(send(port, new_mem_write(qps_address_map::host_address(port) + 64'(128 * i), 128,
                                     device(port))));
    contain(trigger);
    start_release();
    env.wait_cycles(HOLD_CYCLES);
    check(valid_rise[port] < release_sent && vifs[port].fc_valid !== 1'b1 &&
          vifs[port].link_disable === 1'b1, $sformatf(
          "port %0d reopened at %0d while %0d of its writes could not leave port 0", port,
          valid_rise[port], DRIVE_WRITES - drive_writes_seen));
    let_go(1'b1, "round 2");
    check(valid_rise[port] > drive_write_cycle, $sformatf(
          "dn_fc_valid of port %0d rose at %0d, before the last drive write left at %0d", port,
          valid_rise[port], drive_write_cycle));
    wait_link(port, 1'b1, 3000);
    report_reopen("release_host_held round 2");
    settle();
    check_released("round 2");
    write_bridge(port, REG_STALL_TIMEOUT, 32'h0001_0000);
    exercise(port, 8'h40);
  endtask
endclass

class qps_release_registry;
  static function qps_test create(string name);
    case (name)
      "release_host_held": begin
        qps_test_release_host_held selected = new();
        return selected;
      end
      default: return null;
    endcase
  endfunction
endclass
