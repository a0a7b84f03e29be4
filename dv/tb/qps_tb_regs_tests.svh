// Register access and routing closure tests

// Writable, read-only and write-1-to-clear bits of every bridge under partial byte enables
class qps_test_regs_byte_enables extends qps_directed_test;
  qps_reg_spec spec[NUM_PORTS];
  int compared;
  int queued_answers;

  function new();
    super.new("regs_byte_enables");
  endfunction

  // Once a check has failed, the register reads that the model could not match stay expected, so
  // every later settle would wait its full limit. Settles are cut short then, and the body stops
  // at its next step.
  function bit failing();
    return qps_report::failed > 0;
  endfunction

  task settle(int limit = 50000, int idle_cycles = 100);
    super.settle(failing() ? 2000 : limit, idle_cycles);
  endtask

  virtual function void on_delivered(int port, qps_tlp tlp);
    super.on_delivered(port, tlp);
    if (port == 0 && tlp.is_cpl() && tlp.requester_id == local_requester &&
        tlp.tag >= 8'h80 && tlp.tag < 8'h86)
      queued_answers++;
  endfunction

  // Bits a read can be compared on: neither port inputs nor bits that hardware sets
  function bit [31:0] stable_bits(int port, int offset);
    int index = offset / 4;
    bit [31:0] bits = ~spec[port].input_mask(offset);
    if (spec[port].image.w1c_mask.exists(index)) bits &= ~spec[port].image.w1c_mask[index];
    if (offset >= REG_LOG_CTL && offset <= REG_LOG_FULL_DROPS) bits = 32'h0;
    if (offset >= REG_REASON_COUNT0) bits = 32'h0;
    if (offset == REG_BUF_STATUS) bits = 32'h0;
    return bits;
  endfunction

  function bit [31:0] writable(int port, int offset);
    int index = offset / 4;
    return spec[port].image.rw_mask.exists(index) ? spec[port].image.rw_mask[index] : 32'h0;
  endfunction

  task compare(int port, int offset, string when);
    bit [31:0] value;
    bit [31:0] mask = stable_bits(port, offset);
    bit [31:0] expected = spec[port].image.read(offset);
    read_bridge(port, offset, value);
    compared++;
    check((value & mask) == (expected & mask), $sformatf(
          "%s: port %0d offset %03h reads %08h, the specification gives %08h under mask %08h",
          when,
          port,
          offset,
          value,
          expected & mask,
          mask
          ));
  endtask

  task apply(int port, int offset, bit [31:0] data, bit [3:0] be, string what);
    write_bridge(port, offset, data, be);
    spec[port].image.write(offset, data, be);
    compare(port, offset, $sformatf("after %s (%08h, byte enables %b)", what, data, be));
  endtask

  // A known pattern, its complement through one partial lane set, and the reset value back
  task sweep(int port);
    bit [3:0] shapes[14] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0011, 4'b0110, 4'b1100,
                             4'b1001, 4'b0101, 4'b1010, 4'b0111, 4'b1110, 4'b1101, 4'b1011};
    int turn = port;
    for (int offset = 0; offset < 12'h188; offset += 4) begin
      bit [31:0] unsafe = spec[port].unsafe(offset);
      bit [31:0] keep = spec[port].image.read(offset) & unsafe & writable(port, offset);
      bit [31:0] pattern = $urandom();
      bit [31:0] restore = 32'h0;
      bit [3:0] shape = shapes[turn%14];
      if (spec[port].image.reset_value.exists(offset / 4))
        restore = spec[port].image.reset_value[offset/4] & writable(port, offset) & ~unsafe;
      if (writable(port, offset) == 32'h0) begin
        // Read-only dwords ignore a write of ones through any lanes
        if (offset % 16 == 0) apply(port, offset, 32'hffff_ffff & ~unsafe, shape, "ones to RO");
        turn++;
        continue;
      end
      apply(port, offset, (pattern & ~unsafe) | keep, 4'hf, "a pattern");
      apply(port, offset, (~pattern & ~unsafe) | keep, shape, "its complement");
      apply(port, offset, (pattern & ~unsafe) | keep, ~shape, "the pattern to the other lanes");
      apply(port, offset, restore | keep, 4'hf, "the reset value");
      turn++;
    end
  endtask

  // Raise status bits of a bridge with a UR answer, a poisoned write, a CA answer and an error
  // message, with SERR# Enable set so that the bridge signals a system error
  task raise_status(int port);
    bit [15:0] requester = (port == 0) ? local_requester : device(port);
    bit [63:0] nowhere = (port == 0) ? 64'h2000_0000 : qps_address_map::memory_base(port);
    qps_tlp poisoned;
    write_bridge(port, REG_COMMAND, 32'h0000_0106);
    void'(send(port, new_mem_read(nowhere, 4, requester, 8'h61)));
    poisoned = (port == 0) ? new_mem_write(qps_address_map::memory_base(1), 4, requester) :
        new_mem_write(qps_address_map::host_address(port), 4, requester);
    poisoned.ep = 1'b1;
    void'(send(port, poisoned));
    if (port != 0) begin
      write_bridge(port, REG_ACC_CTL, 32'h1);
      void'(send(port, new_mem_read(qps_address_map::host_address(port), 4, make_id(0, 1, 0),
                                    8'h62)));
      void'(send(port, new_message(MSG_TO_RC, MSG_ERR_NONFATAL, requester)));
    end
    settle();
    if (port != 0) begin
      write_bridge(port, REG_ACC_CTL, 32'h0);
      contain_and_abort(port);
    end
    write_bridge(port, REG_COMMAND, 32'h0000_0006, 4'b0011);
  endtask

  // Contain a port with a malformed write, so that a read from port 0 toward it is answered CA
  // by its bridge with the requester on the primary side, then release the port
  task contain_and_abort(int port);
    qps_tlp bad = new_mem_write(qps_address_map::host_address(port) + 64'h200, 64, device(port));
    int waited = 0;
    bad.frame_extra = 1;
    void'(send(port, bad));
    while (env.dll[port].link_up && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(!env.dll[port].link_up, $sformatf("port %0d: the link stayed up after a malformed TLP",
                                            port));
    void'(send(0, new_mem_read(qps_address_map::memory_base(port) + 64'h40, 4, local_requester,
                               8'h63)));
    settle();
    write_bridge(port, REG_CTN_STS, 32'h1);
    env.wait_links_up(20000);
    settle();
  endtask

  // Configuration requests still queued when the upstream link goes down get no completion
  task hot_reset_queue();
    qps_rx_item reads[6];
    note("upstream link-down with configuration requests queued");

    // Hold the upstream transmit so that no completion can leave
    env.dll[0].tx.stall = 1'b1;
    queued_answers = 0;
    foreach (reads[i])
      reads[i] = send(0, new_cfg(1'b0, 1'b0, make_id(qps_address_map::primary_bus, 0, 0), 4 * i,
                                 4'hf, 0, local_requester, 8'(8'h80 + i)));
    foreach (reads[i]) env.wait_sent(reads[i], 2000);
    env.wait_cycles(20);
    foreach (reads[i])
      check(reads[i].sent && !reads[i].aborted, $sformatf(
            "configuration read %0d was not taken before the link-down", i));

    // Take the link down with the reads queued, then bring it back
    env.dll[0].enable_link = 1'b0;
    while (env.dll[0].link_up) env.wait_cycles(1);
    env.dll[0].tx.stall = 1'b0;
    env.flush_traffic();
    env.wait_cycles(50);
    env.dll[0].enable_link = 1'b1;
    env.wait_links_up(20000);
    configure();
    settle();
    note($sformatf("%0d completions seen for the 6 queued reads", queued_answers));
    check(queued_answers == 0, $sformatf(
          "%0d of the 6 configuration reads queued at the link-down were answered",
          queued_answers));
  endtask

  // Write-1-to-clear bits keep their value when their lane is off or they are written 0
  task w1c_lanes(int port);
    int offsets[$] = '{12'h004, 12'h01c, 12'h048, 12'h110};
    int exercised = 0;
    if (port != 0) offsets.push_back(12'h058);
    raise_status(port);
    foreach (offsets[i]) begin
      int offset = offsets[i];
      bit [31:0] value;
      bit [31:0] set_bits;
      bit [31:0] kept;
      bit [3:0] lanes = 4'h0;
      read_bridge(port, offset, value);
      set_bits = value & spec[port].image.w1c_mask[offset/4];
      kept = value & writable(port, offset);
      for (int b = 0; b < 4; b++) lanes[b] = set_bits[8*b+:8] != 8'h0;
      if (set_bits == 32'h0) continue;
      exercised++;

      // Ones through the other lanes, zeros through its lanes, then ones through its lanes
      write_bridge(port, offset, set_bits | kept, ~lanes);
      read_expect(port, offset, set_bits, set_bits, $sformatf(
                  "offset %03h after ones through the other lanes", offset));
      write_bridge(port, offset, kept, lanes);
      read_expect(port, offset, set_bits, set_bits, $sformatf(
                  "offset %03h after zeros through its lanes", offset));
      write_bridge(port, offset, set_bits | kept, lanes);
      read_expect(port, offset, set_bits, 32'h0, $sformatf(
                  "offset %03h after ones through its lanes", offset));
    end
    note($sformatf("bridge %0d: %0d dwords with write-1-to-clear bits set", port, exercised));
    check(exercised >= 3, $sformatf(
          "bridge %0d: the events set write-1-to-clear bits in %0d dwords, expected at least 3",
          port, exercised));
  endtask

  // Special values: a weight of 0, Max_Payload_Size above 512 bytes and a long stall timeout
  task special_values();
    note("arbitration weights of 0, Max_Payload_Size codes above 512 bytes, long stall timeout");
    for (int port = 0; port < NUM_PORTS; port++) begin
      write_bridge(port, REG_ARB_WEIGHT0, 32'h0);
      write_bridge(port, REG_ARB_WEIGHT1, 32'h0);
      if (port != 0) write_bridge(port, REG_STALL_TIMEOUT, 32'h0100_0000);
      write_bridge(port, REG_DEVICE_CONTROL, 32'h0000_00e0, 4'b0001);
    end
    for (int port = 1; port < NUM_PORTS; port++) begin
      void'(send(0, new_mem_write(address_in(port, 1'b0, 32'h100), 512, root())));
      void'(send(port, new_mem_write(qps_address_map::host_address(port), 512, device(port))));
      void'(send(port, new_mem_read(qps_address_map::host_address(port), 64, device(port), 8'h70)));
    end
    settle();
    for (int port = 0; port < NUM_PORTS; port++) begin
      read_expect(port, REG_ARB_WEIGHT0, 32'hffff_ffff, 32'h0, "weights after writing 0");
      read_expect(port, REG_DEVICE_CONTROL, 32'h0000_00e0, 32'h0000_00e0,
                  "Max_Payload_Size code 7");
      if (port != 0)
        read_expect(port, REG_STALL_TIMEOUT, 32'hffff_ffff, 32'h0100_0000, "long stall timeout");
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      qps_reg_spec reset_spec = new(port);
      write_bridge(port, REG_ARB_WEIGHT0, reset_spec.image.reset_value[REG_ARB_WEIGHT0/4]);
      write_bridge(port, REG_ARB_WEIGHT1, reset_spec.image.reset_value[REG_ARB_WEIGHT1/4]);
      if (port != 0) write_bridge(port, REG_STALL_TIMEOUT, 32'h0001_0000);
      set_max_payload(port);
    end
  endtask

  virtual task body();
    configure();

    // Run the link-down ahead of the register steps, which can stop the test early
    hot_reset_queue();
    if (failing()) return;
    special_values();

    // Start from the specification's reset values and the bus numbers that configure wrote
    for (int port = 0; port < NUM_PORTS; port++) spec[port] = new(port);
    spec[0].image.value[REG_BUS/4] = {
      8'h0,
      8'(qps_address_map::last_bus()),
      8'(qps_address_map::internal_bus),
      8'(qps_address_map::primary_bus)
    };
    for (int port = 0; port < NUM_PORTS; port++) begin
      note($sformatf("write-1-to-clear bits of bridge %0d", port));
      w1c_lanes(port);
      if (failing()) begin
        note("stopping after the first failure");
        return;
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      note($sformatf("byte-enable sweep of bridge %0d", port));
      sweep(port);
      if (failing()) begin
        note("stopping after the first failure");
        return;
      end
    end
    settle();
    note($sformatf("%0d register reads compared with the specification", compared));
    check(compared > 100, "too few register reads were compared");
  endtask
endclass

// Tests of this file and of the routing file
class qps_regs_registry;
  static function qps_test create(string name);
    case (name)
      "route_windows": begin
        qps_test_route_windows selected = new();
        return selected;
      end
      "route_ids": begin
        qps_test_route_ids selected = new();
        return selected;
      end
      "route_access": begin
        qps_test_route_access selected = new();
        return selected;
      end
      "route_bridge_id": begin
        qps_test_route_bridge_id selected = new();
        return selected;
      end
      "regs_byte_enables": begin
        qps_test_regs_byte_enables selected = new();
        return selected;
      end
      default: return null;
    endcase
  endfunction
endclass
