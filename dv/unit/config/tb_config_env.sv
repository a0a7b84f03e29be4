// Configuration unit test environment for one build

module qps_tb_config_env
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter string NAME = "storage",
    parameter int unsigned ACCESSES = 6000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);

  localparam int unsigned NPORTS = qps_num_ports(CFG);
  localparam int unsigned N = CFG.num_down;
  localparam int unsigned MAX_OUTSTANDING = QPS_NP_SLOTS_MAX;
  localparam int unsigned DWORDS = 1024;

  typedef enum int {
    C_READ,
    C_WRITE,
    C_REMOTE_READ,
    C_REMOTE_WRITE,
    C_BACKPRESSURE,
    C_FULL_QUEUE,
    C_LINK_EVENT,
    C_HOT_RESET,
    C_RESET,
    C_STATUS_EVENT,
    C_CONTAIN_EVENT,
    C_INTX_MESSAGE,
    C_MSI,
    C_BUS_CAPTURE,
    C_BUS_APART,
    C_COUNT
  } category_e;

  logic rst_n;
  logic bridge_reset;
  qps_cfg_req_t cfg_req;
  qps_gen_req_t gen_req;
  logic gen_req_ready;
  qps_snap_t snap;
  qps_reg_req_t reg_req;
  logic [31:0] reg_rdata;
  logic [NPORTS-1:0] link_up;
  logic [3:0] link_speed[NPORTS];
  logic [5:0] link_width[NPORTS];
  logic [NPORTS-1:0] port_open;
  logic [NPORTS-1:0] secondary_reset;
  logic [NPORTS-1:0] link_disable;
  qps_msg_req_t msg_req;
  logic msg_req_ready;
  logic [7:0] cfg_bus;
  logic [QPS_LINE_W:0] buffer_allocated;
  logic [NPORTS-1:0][4:0] report_enable;
  logic [NPORTS-1:0][7:0] bridge_bus;
  logic [NPORTS-1:0][9:0] status_event;
  qps_intx_evt_t intx_evt;
  logic [NPORTS-1:0] contained;

  qps_config #(
      .CFG(CFG)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .bridge_reset(bridge_reset),
      .cfg_req(cfg_req),
      .gen_req(gen_req),
      .gen_req_ready(gen_req_ready),
      .snap(snap),
      .reg_req(reg_req),
      .reg_rdata(reg_rdata),
      .link_up(link_up),
      .link_speed(link_speed),
      .link_width(link_width),
      .port_open(port_open),
      .secondary_reset(secondary_reset),
      .link_disable(link_disable),
      .msg_req(msg_req),
      .msg_req_ready(msg_req_ready),
      .bridge_bus(bridge_bus),
      .status_event(status_event),
      .intx_evt(intx_evt),
      .contained(contained),
      .report_enable(report_enable),
      .buffer_allocated(buffer_allocated)
  );

  // Reference register model
  logic [31:0] fixed[NPORTS][DWORDS];
  logic [31:0] rw[NPORTS][DWORDS];
  logic [31:0] w1c[NPORTS][DWORDS];
  logic [31:0] initial_value[NPORTS][DWORDS];
  logic [31:0] value[NPORTS][DWORDS];
  bit remote[DWORDS];
  bit cpl_ca[NPORTS];
  bit int_en[NPORTS];
  logic [7:0] bus_model[NPORTS];
  logic [3:0] wires_model[NPORTS];
  logic [3:0] sent_model;
  logic [3:0] upstream_model;
  int unsigned stable_cycles;
  qps_msg_req_t msi_expected[$];
  logic [7:0] outstanding_bus[$];
  logic [31:0] contain_regs[NPORTS][DWORDS];

  qps_cfg_req_t outstanding[$];
  bit remote_seen[$];
  logic [31:0] remote_data[$];
  int unsigned coverage[C_COUNT];
  int unsigned cycle;
  int unsigned seed;
  int unsigned entry;

  function automatic void field(int b, int offset, int lsb, int width, string access,
                                logic [31:0] reset);
    int dw = offset / 4;
    int shift = lsb + 8 * (offset % 4);
    logic [31:0] mask = 32'(((64'd1 << width) - 1) << shift);
    case (access)
      "RO": fixed[b][dw] |= (reset << shift) & mask;
      "RW": begin
        rw[b][dw] |= mask;
        initial_value[b][dw] |= (reset << shift) & mask;
      end
      "RW1C": w1c[b][dw] |= mask;
      default: ;
    endcase
  endfunction

  // Build the register tables of the interface specification
  function automatic void build_model();
    for (int b = 0; b < NPORTS; b++) begin
      bit down = b != 0;
      for (int dw = 0; dw < DWORDS; dw++) begin
        fixed[b][dw] = 0;
        rw[b][dw] = 0;
        w1c[b][dw] = 0;
        initial_value[b][dw] = 0;
      end

      // Type 1 header
      field(b, 'h00, 0, 16, "RO", 0);
      field(b, 'h02, 0, 16, "RO", down ? 'h5101 : 'h5100);
      field(b, 'h04, 1, 1, "RW", 0);
      field(b, 'h04, 2, 1, "RW", 0);
      field(b, 'h04, 6, 1, "RW", 0);
      field(b, 'h04, 8, 1, "RW", 0);
      field(b, 'h04, 10, 1, down ? "RW" : "RO", 0);
      field(b, 'h06, 4, 1, "RO", 1);
      field(b, 'h06, 11, 1, "RW1C", 0);
      field(b, 'h06, 14, 1, "RW1C", 0);
      field(b, 'h06, 15, 1, "RW1C", 0);
      field(b, 'h1e, 11, 1, "RW1C", 0);
      field(b, 'h1e, 14, 1, "RW1C", 0);
      field(b, 'h1e, 15, 1, "RW1C", 0);
      field(b, 'h4a, 0, 4, "RW1C", 0);
      field(b, 'h08, 8, 24, "RO", 'h060400);
      field(b, 'h0c, 0, 8, "RW", 0);
      field(b, 'h0e, 0, 8, "RO", 1);
      field(b, 'h18, 0, 8, "RW", 0);
      field(b, 'h19, 0, 8, "RW", 0);
      field(b, 'h1a, 0, 8, "RW", 0);
      field(b, 'h20, 4, 12, "RW", 'hfff);
      field(b, 'h22, 4, 12, "RW", 0);
      field(b, 'h24, 4, 12, "RW", 'hfff);
      field(b, 'h24, 0, 4, "RO", 1);
      field(b, 'h26, 4, 12, "RW", 0);
      field(b, 'h26, 0, 4, "RO", 1);
      field(b, 'h28, 0, 32, "RW", 'hffffffff);
      field(b, 'h2c, 0, 32, "RW", 0);
      field(b, 'h34, 0, 8, "RO", 'h40);
      field(b, 'h3c, 0, 8, "RW", 0);
      field(b, 'h3d, 0, 8, "RO", down ? 1 : 0);
      field(b, 'h3e, 0, 1, "RW", 0);
      field(b, 'h3e, 1, 1, "RW", 0);
      field(b, 'h3e, 6, 1, "RW", 0);

      // PCI Express capability
      field(b, 'h40, 0, 8, "RO", 'h10);
      field(b, 'h41, 0, 8, "RO", down ? 'h80 : 0);
      field(b, 'h42, 0, 4, "RO", 2);
      field(b, 'h42, 4, 4, "RO", down ? 6 : 5);
      field(b, 'h42, 8, 1, "RO", 32'(down));
      field(b, 'h44, 0, 3, "RO", 2);
      field(b, 'h44, 5, 1, "RO", 1);
      field(b, 'h44, 15, 1, "RO", 1);
      field(b, 'h48, 0, 4, "RW", 0);
      field(b, 'h48, 5, 3, "RW", 0);
      field(b, 'h48, 8, 1, "RW", 0);
      field(b, 'h4c, 0, 4, "RO", 5);
      field(b, 'h4c, 4, 6, "RO", down ? CFG.down_lanes : 8);
      field(b, 'h4c, 19, 1, "RO", 32'(down));
      field(b, 'h4c, 20, 1, "RO", 32'(down));
      field(b, 'h4c, 22, 1, "RO", 1);
      field(b, 'h4c, 24, 8, "RO", b);
      field(b, 'h50, 4, 1, down ? "RW" : "RO", 0);
      field(b, 'h50, 6, 1, "RW", 0);
      field(b, 'h50, 7, 1, "RW", 0);
      field(b, 'h54, 5, 1, "RO", 32'(down));
      field(b, 'h54, 6, 1, "RO", 32'(down));
      field(b, 'h54, 18, 1, "RO", 32'(down));
      field(b, 'h54, 19, 13, "RO", down ? b : 0);
      if (down) begin
        field(b, 'h58, 5, 1, "RW", 0);
        field(b, 'h58, 12, 1, "RW", 0);
        field(b, 'h5a, 8, 1, "RW1C", 0);
      end
      field(b, 'h64, 5, 1, "RO", 32'(down));
      field(b, 'h64, 6, 1, "RO", 1);
      field(b, 'h68, 5, 1, down ? "RW" : "RO", 0);
      field(b, 'h68, 8, 1, "RW", 0);
      field(b, 'h68, 9, 1, "RW", 0);
      field(b, 'h6c, 1, 7, "RO", 'h1f);
      field(b, 'h70, 0, 4, "RW", 5);

      // MSI capability
      if (down) begin
        field(b, 'h80, 0, 8, "RO", 5);
        field(b, 'h82, 0, 1, "RW", 0);
        field(b, 'h82, 4, 3, "RW", 0);
        field(b, 'h82, 7, 1, "RO", 1);
        field(b, 'h84, 2, 30, "RW", 0);
        field(b, 'h88, 0, 32, "RW", 0);
        field(b, 'h8c, 0, 16, "RW", 0);
      end

      // Vendor-specific capability, the part kept by the configuration unit
      field(b, 'h100, 0, 32, "RO", 'h0001000b);
      field(b, 'h104, 0, 32, "RO", 'h08810051);
      if (down) begin
        field(b, 'h138, 0, 1, "RW", 0);
        field(b, 'h138, 1, 1, "RW", 0);
        field(b, 'h148, 0, 32, "RW", 'h10000);
        for (int p = 1; p < NPORTS; p++) begin
          if (p != b) field(b, 'h13c, p, 1, CFG.p2p_enable ? "RW" : "RO", CFG.p2p_enable ? 0 : 1);
        end
      end
      for (int p = 0; p < NPORTS; p++) begin
        if (p != b && (p == 0 || b == 0 || CFG.p2p_enable)) field(b, 'h140 + p, 0, 8, "RW", 8);
      end
      field(b, 'h14c, 0, 16, "RO", CFG.rx_gap_limit);
      field(b, 'h150, 0, 3, "RO", b);
      field(b, 'h150, 4, 3, "RO", N);
      field(b, 'h150, 8, 1, "RO", 32'(CFG.p2p_enable));
    end

    for (int dw = 0; dw < DWORDS; dw++) begin
      remote[dw] = (dw >= 'h108 / 4 && dw <= 'h134 / 4) || (dw >= 'h160 / 4 && dw <= 'h184 / 4);
    end
  endfunction

  function automatic void reset_model();
    for (int b = 0; b < NPORTS; b++) begin
      for (int dw = 0; dw < DWORDS; dw++) value[b][dw] = initial_value[b][dw];
      cpl_ca[b] = b != 0;
      int_en[b] = 0;
      bus_model[b] = 0;
      wires_model[b] = 0;
    end
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] enables);
    logic [31:0] mask;
    for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{enables[i]}};
    return mask;
  endfunction

  // Interrupt events of a downstream bridge that are enabled and set
  function automatic bit event_level(int b);
    bit dll_changed = value[b]['h58/4][12] && value[b]['h58/4][5] && value[b]['h58/4][24];
    return b != 0 && (dll_changed || (int_en[b] && contained[b]));
  endfunction

  function automatic bit msi_enabled(int b);
    return b != 0 && value[b]['h80/4][16];
  endfunction

  // Upstream INTx wires from the swizzled port wires and each bridge's own INTA
  function automatic logic [3:0] upstream_wires();
    logic [3:0] wires = '0;
    for (int k = 1; k < NPORTS; k++) begin
      for (int i = 0; i < 4; i++) if (wires_model[k][i]) wires[(i+k-1)%4] = 1'b1;
      if (!msi_enabled(k) && !value[k][1][10] && event_level(k)) wires[(k-1)%4] = 1'b1;
    end
    return wires;
  endfunction

  // Expect one MSI of bridge b if both bridges may master
  function automatic void expect_msi(int b);
    qps_msg_req_t m = '0;
    if (!(value[b][1][2] && value[0][1][2])) return;
    m.valid = 1'b1;
    m.kind = QPS_MSG_MSI;
    m.port = QPS_PORT_W'(b);
    m.address = {value[b]['h88/4], value[b]['h84/4][31:2], 2'b00};
    m.data = {16'h0000, value[b]['h8c/4][15:0]};
    msi_expected.push_back(m);
  endfunction

  function automatic void check_message();
    if (msg_req.kind == QPS_MSG_ASSERT_INTX || msg_req.kind == QPS_MSG_DEASSERT_INTX) begin
      bit level = msg_req.kind == QPS_MSG_ASSERT_INTX;
      check(msg_req.port == 0, "INTx message not from the upstream bridge");
      check(sent_model[msg_req.intx] != level, $sformatf(
            "INTx messages of wire %0d do not alternate", msg_req.intx));
      sent_model[msg_req.intx] = level;
      coverage[C_INTX_MESSAGE]++;
    end else if (msg_req.kind == QPS_MSG_MSI && msi_expected.size() != 0) begin
      qps_msg_req_t m = msi_expected.pop_front();
      check(msg_req.port == m.port && msg_req.address == m.address && msg_req.data == m.data,
            $sformatf("MSI of bridge %0d", msg_req.port));
      coverage[C_MSI]++;
    end else begin
      check(0, $sformatf("unexpected message of kind %0d", msg_req.kind));
    end
  endfunction

  function automatic void reset_messages();
    sent_model = '0;
    upstream_model = '0;
    stable_cycles = 0;
    msi_expected.delete();
  endfunction

  function automatic logic [31:0] model_read(int b, int dw);
    logic [31:0] data = fixed[b][dw] | (value[b][dw] & (rw[b][dw] | w1c[b][dw]));
    bit down = b != 0;
    if (dw == 'h04 / 4 && down) data[19] = !value[b]['h80/4][16] && event_level(b);
    if (dw == 'h50 / 4) begin
      data[19:16] = link_speed[b];
      data[25:20] = link_width[b];
      data[29] = down && link_up[b];
    end
    if (dw == 'h58 / 4) data[22] = down && link_up[b];
    if (dw == 'h154 / 4 && !down) data = {5'd0, buffer_allocated, 5'd0, 11'd1024 - buffer_allocated};
    return data;
  endfunction

  function automatic void model_write(int b, int dw, logic [3:0] enables, logic [31:0] data);
    logic [31:0] mask = byte_mask(enables);
    value[b][dw] = (value[b][dw] & ~(rw[b][dw] & mask)) | (data & rw[b][dw] & mask);
    value[b][dw] &= ~(data & w1c[b][dw] & mask);
    if (b != 0 && dw == 'h108 / 4 && enables[1]) begin
      cpl_ca[b] = data[9];
      int_en[b] = data[10];
    end
  endfunction

  // Fields the snapshot must carry
  function automatic qps_bridge_snap_t model_snap(int b);
    qps_bridge_snap_t s = '0;
    logic [31:0] timeout;
    s.pri_bus = value[b][6][7:0];
    s.sec_bus = value[b][6][15:8];
    s.sub_bus = value[b][6][23:16];
    s.mem_base = value[b][8][15:4];
    s.mem_limit = value[b][8][31:20];
    s.pref_base = {value[b][10], value[b][9][15:4]};
    s.pref_limit = {value[b][11], value[b][9][31:20]};
    s.mem_enable = value[b][1][1];
    s.bus_master = value[b][1][2];
    s.serr_enable = value[b][15][17];
    s.ari_forward = model_read(b, 'h68 / 4) [5];
    s.ido_req_enable = value[b]['h68/4][8];
    s.ido_cpl_enable = value[b]['h68/4][9];
    s.max_payload = (value[b]['h48/4][7:5] > 2) ? 3'd2 : value[b]['h48/4][7:5];
    s.src_valid_enable = model_read(b, 'h138 / 4) [0];
    s.p2p_redirect = model_read(b, 'h138 / 4) [1];
    s.egress_block = model_read(b, 'h13c / 4) [QPS_MAX_PORTS-1:0];
    s.contain_cpl_ca = cpl_ca[b];
    timeout = model_read(b, 'h148 / 4);
    s.stall_timeout = (timeout > 32'hffffff) ? 24'hffffff : timeout[23:0];
    for (int p = 0; p < QPS_MAX_PORTS; p++) begin
      logic [7:0] weight = model_read(b, 'h140 / 4 + p / 4) [8*(p%4)+:8];
      bit source = p < NPORTS && p != b && (p == 0 || b == 0 || CFG.p2p_enable);
      s.arb_weight[p] = (source && weight == 0) ? 8'd1 : weight;
    end
    return s;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %s cycle %0d: %s", NAME, cycle, what);
    end
  endfunction

  function automatic void check_snapshot(string when);
    for (int b = 0; b < QPS_MAX_PORTS; b++) begin
      qps_bridge_snap_t expected = (b < NPORTS) ? model_snap(b) : '0;
      if (snap[b] === expected) passed++;
      else
        check(0, $sformatf("snapshot of bridge %0d %s: %p expected %p", b, when, snap[b], expected
              ));
    end
    for (int b = 0; b < NPORTS; b++) begin
      bit sbr = value[b][15][22] || (b != 0 && value[0][15][22]);
      if (secondary_reset[b] === sbr && link_disable[b] === (b != 0 && value[b][20][4])) passed++;
      else check(0, $sformatf("secondary_reset or link_disable of bridge %0d %s", b, when));
    end
  endfunction

  function automatic logic [9:0] random_dword();
    int choice = $urandom_range(0, 99);
    logic [9:0] interrupt_regs[7] = '{'h01, 'h16, 'h20, 'h21, 'h22, 'h23, 'h42};
    if (choice < 15) return interrupt_regs[$urandom_range(0, 6)];
    if (choice < 45) return 10'($urandom_range(0, 'h23));
    if (choice < 65) return 10'($urandom_range('h40, 'h61));
    if (choice < 80) return 10'($urandom_range('h10, 'h20));
    if (choice < 85) return 10'($urandom_range(6, 11));
    return 10'($urandom_range(0, DWORDS - 1));
  endfunction

  // Drain everything in flight, as a reset does
  function automatic void flush();
    outstanding.delete();
    outstanding_bus.delete();
    remote_seen.delete();
    remote_data.delete();
  endfunction

  // Drive one random access and remember it
  function automatic void issue_request();
    cfg_req = '0;
    cfg_req.valid = 1'b1;
    cfg_req.src = '0;
    cfg_req.entry = QPS_ENTRY_W'(entry);
    cfg_req.bridge = QPS_PORT_W'($urandom_range(0, NPORTS - 1));
    cfg_req.write = 1'($urandom_range(0, 1));
    cfg_req.reg_dw = random_dword();
    cfg_req.byte_enable = 4'($urandom);
    cfg_req.data = $urandom;
    if ($urandom_range(0, 3) == 0) cfg_req.data = '1;
    // Favour the enables that interrupts need
    if (cfg_req.write && $urandom_range(0, 1) == 0) begin
      cfg_req.byte_enable = 4'hf;
      case (cfg_req.reg_dw)
        'h01: cfg_req.data[2:1] = 2'b11;
        'h16: cfg_req.data[12] = 1'b1;
        'h20: cfg_req.data[16] = 1'($urandom_range(0, 1));
        default: ;
      endcase
      if (cfg_req.reg_dw == 'h16) cfg_req.data[5] = 1'b1;
      if (cfg_req.reg_dw == 'h01) cfg_req.data[10] = 1'($urandom_range(0, 1));
      if (cfg_req.reg_dw == 'h42) cfg_req.data[10] = 1'b1;
    end
    cfg_bus = 8'($urandom);

    // Write a Primary Bus Number to the upstream bridge that differs from the bus it is
    // addressed on, which it must keep as its own bus
    if ($urandom_range(0, 99) == 0) begin
      cfg_req.bridge = '0;
      cfg_req.write = 1'b1;
      cfg_req.reg_dw = 10'h006;
      cfg_req.byte_enable[0] = 1'b1;
      cfg_req.data[7:0] = cfg_bus ^ 8'($urandom_range(1, 255));
    end
    cfg_req.bus = cfg_bus;
    outstanding_bus.push_back(cfg_bus);
    entry++;
    outstanding.push_back(cfg_req);
    remote_seen.push_back(1'b0);
    remote_data.push_back('0);
  endfunction

  initial begin
    int unsigned completed;
    int unsigned ready_bias;
    int unsigned burst;
    bit pending_remote;
    logic [31:0] pending_remote_data;
    int unsigned hot_reset_at;
    int unsigned reset_at;
    int unsigned watchdog;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 2 + (CFG.p2p_enable ? 1 : 0)));
    done   = 1'b0;
    passed = 0;
    failed = 0;
    build_model();
    reset_model();
    for (int b = 0; b < NPORTS; b++)
    for (int dw = 0; dw < DWORDS; dw++) contain_regs[b][dw] = $urandom;

    rst_n = 1'b0;
    bridge_reset = 1'b0;
    cfg_req = '0;
    cfg_bus = '0;
    buffer_allocated = 11'($urandom_range(0, 1024));
    gen_req_ready = 1'b0;
    msg_req_ready = 1'b0;
    reg_rdata = '0;
    link_up = '0;
    port_open = '0;
    status_event = '0;
    intx_evt.valid = 1'b0;
    intx_evt.port = '0;
    intx_evt.intx = '0;
    intx_evt.level = 1'b0;
    contained = '0;
    reset_messages();
    for (int b = 0; b < NPORTS; b++) begin
      link_speed[b] = 4'd5;
      link_width[b] = (b == 0) ? 6'd8 : 6'(CFG.down_lanes);
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset values with every link down
    @(negedge clk);
    check_snapshot("after reset");

    // Downstream links and a status event before the upstream link is up are no hot reset
    link_up = '1;
    link_up[0] = 1'b0;
    for (int b = 1; b < NPORTS; b++) value[b]['h58/4][24] = 1'b1;
    begin
      int b = $urandom_range(0, NPORTS - 1);
      status_event[b][QPS_EV_UNSUPPORTED] = 1'b1;
      status_event[b][QPS_EV_NONFATAL] = 1'b1;
      value[b]['h48/4][16+QPS_EV_UNSUPPORTED] = 1'b1;
      value[b]['h48/4][16+QPS_EV_NONFATAL] = 1'b1;
    end
    @(negedge clk);
    status_event = '0;
    repeat (2) @(negedge clk);
    link_up[0] = 1'b1;
    @(negedge clk);

    completed = 0;
    entry = 0;
    ready_bias = 8;
    burst = 0;
    pending_remote = 1'b0;
    pending_remote_data = '0;
    hot_reset_at = ACCESSES / 3;
    reset_at = 2 * ACCESSES / 3;
    watchdog = 0;
    cycle = 0;

    // Read Device Status and Slot Status of every bridge first
    for (int b = 0; b < NPORTS; b++) begin
      for (int i = 0; i < 2; i++) begin
        issue_request();
        outstanding[$].bridge = QPS_PORT_W'(b);
        outstanding[$].write = 1'b0;
        outstanding[$].reg_dw = (i == 0) ? 10'h012 : 10'h016;
        cfg_req = outstanding[$];
        @(negedge clk);
      end
    end
    cfg_req = '0;

    while (completed < ACCESSES) begin
      bit accepted;
      cycle++;
      status_event = '0;
      intx_evt.valid = 1'b0;
      // Hold the watchdog while this testbench refuses a completion, because a ready bias of 0
      // can stall the reply for longer than the limit
      watchdog = (outstanding.size() == 0 || (gen_req.valid && !gen_req_ready)) ? 0 : watchdog + 1;
      if (watchdog > 2000) begin
        $display("FAIL %s: no completion for 2000 cycles", NAME);
        failed++;
        break;
      end

      // Upstream link-down in mid-traffic is a hot reset
      if (completed >= hot_reset_at && outstanding.size() > 2) begin
        hot_reset_at = completed + ACCESSES / 8;
        $display("config %s: hot reset with %0d accesses in flight", NAME, outstanding.size());
        link_up[0] = 1'b0;
        bridge_reset = 1'b1;
        gen_req_ready = 1'b0;
        cfg_req = '0;
        flush();
        reset_model();
        reset_messages();
        coverage[C_HOT_RESET]++;
        for (int i = 0; i < 3; i++) begin
          @(negedge clk);
          check(!gen_req.valid && !reg_req.valid && !msg_req.valid, "activity during a hot reset");
          check(bridge_bus == '0, "captured bus numbers after a hot reset");
          if (i > 0) check_snapshot("during a hot reset");
        end
        link_up[0] = 1'b1;
        bridge_reset = 1'b0;
        issue_request();
        @(negedge clk);
        cfg_req = '0;
        continue;
      end

      // rst_n in mid-traffic
      if (completed >= reset_at && outstanding.size() > 2) begin
        reset_at = ACCESSES + 1;
        $display("config %s: reset with %0d accesses in flight", NAME, outstanding.size());
        rst_n = 1'b0;
        gen_req_ready = 1'b0;
        cfg_req = '0;
        flush();
        reset_model();
        reset_messages();
        for (int b = 1; b < NPORTS; b++) if (link_up[b]) value[b]['h58/4][24] = 1'b1;
        coverage[C_RESET]++;
        @(negedge clk);
        rst_n = 1'b1;
        issue_request();
        @(negedge clk);
        cfg_req = '0;
        check(!gen_req.valid && !msg_req.valid, "completion or message after reset");
        check_snapshot("after a reset");
        continue;
      end

      // Answer a register read of the containment unit one cycle late
      reg_rdata = pending_remote ? pending_remote_data : 32'($urandom);
      pending_remote = 1'b0;
      if (reg_req.valid) begin
        qps_cfg_req_t head;
        check(outstanding.size() != 0, "register request without an access");
        if (outstanding.size() != 0) begin
          check(!remote_seen[0], "second register request for one access");
          head = outstanding[0];
          check(remote[head.reg_dw], $sformatf("local register %h forwarded", head.reg_dw));
          check(
              reg_req.write == head.write && reg_req.port == head.bridge
                && reg_req.reg_dw == head.reg_dw && reg_req.byte_enable == head.byte_enable
                && (!head.write || reg_req.data == head.data),
              "register request fields");
          remote_seen[0] = 1'b1;
          remote_data[0] = contain_regs[int'(reg_req.port)][reg_req.reg_dw];
          pending_remote = 1'b1;
          pending_remote_data = contain_regs[int'(reg_req.port)][reg_req.reg_dw];
          if (reg_req.write) begin
            logic [31:0] mask;
            mask = byte_mask(reg_req.byte_enable);
            contain_regs[int'(reg_req.port)][reg_req.reg_dw] =
                (contain_regs[int'(reg_req.port)][reg_req.reg_dw] & ~mask) | (reg_req.data & mask);
          end
        end
      end

      // Completion handshake with random backpressure
      if ($urandom_range(0, 199) == 0) ready_bias = $urandom_range(0, 10);
      gen_req_ready = $urandom_range(0, 9) < ready_bias;
      if (gen_req.valid && !gen_req_ready) coverage[C_BACKPRESSURE]++;
      accepted = gen_req.valid && gen_req_ready;
      if (gen_req.valid) begin
        check(outstanding.size() != 0, "completion without a request");
      end
      if (accepted && outstanding.size() != 0) begin
        qps_cfg_req_t head;
        logic [7:0] bus;
        bit seen;
        logic [31:0] data;
        int b;
        int dw;
        head = outstanding.pop_front();
        bus = outstanding_bus.pop_front();
        seen = remote_seen.pop_front();
        data = remote_data.pop_front();
        b = int'(head.bridge);
        dw = int'(head.reg_dw);
        watchdog = 0;
        check(
            gen_req.src == head.src && gen_req.entry == head.entry
              && gen_req.status == QPS_CPL_SC && gen_req.with_data == !head.write
              && gen_req.passes_posted == head.write && gen_req.bridge == head.bridge,
            $sformatf("completion fields for entry %0d", head.entry));
        check(seen == remote[dw], $sformatf("register %h forwarding", dw));
        if (head.write) begin
          model_write(b, dw, head.byte_enable, head.data);
          bus_model[b] = bus;
          check(bridge_bus[b] == bus, $sformatf("bus number captured by bridge %0d", b));
          coverage[C_BUS_CAPTURE]++;
          if (b == 0 && dw == 6 && head.byte_enable[0] && head.data[7:0] != bus)
            coverage[C_BUS_APART]++;
          coverage[remote[dw]?C_REMOTE_WRITE : C_WRITE]++;
        end else begin
          logic [31:0] expected;
          expected = remote[dw] ? data : model_read(b, dw);
          check(gen_req.data === expected, $sformatf(
                "read of bridge %0d dword %h: %h expected %h", b, dw, gen_req.data, expected));
          coverage[remote[dw]?C_REMOTE_READ : C_READ]++;
        end
        completed++;
      end

      // Snapshot after every completion and on idle cycles
      if (accepted || outstanding.size() == 0) check_snapshot("after an access");

      // Messages with random backpressure
      msg_req_ready = $urandom_range(0, 4) != 0;
      if (msg_req.valid && msg_req_ready) check_message();

      // Link, containment and status events while idle, one MSI at a time
      if (outstanding.size() == 0 && msi_expected.size() == 0 && $urandom_range(0, 19) == 0) begin
        int b;
        b = $urandom_range(1, NPORTS - 1);
        if (!value[b]['h58/4][24] && value[b]['h58/4][12] && value[b]['h58/4][5] && msi_enabled(b))
          expect_msi(b);
        link_up[b] = !link_up[b];
        link_speed[b] = 4'($urandom_range(1, 5));
        link_width[b] = 6'(1 << $urandom_range(0, 3));
        value[b]['h58/4][24] = 1'b1;
        coverage[C_LINK_EVENT]++;
      end else if (outstanding.size() == 0 && msi_expected.size() == 0 && $urandom_range(
              0, 29
          ) == 0) begin
        int b;
        b = $urandom_range(1, NPORTS - 1);
        contained[b] = !contained[b];
        if (contained[b] && int_en[b] && msi_enabled(b)) expect_msi(b);
        coverage[C_CONTAIN_EVENT]++;
      end else if (outstanding.size() == 0 && $urandom_range(0, 19) == 0) begin
        int b;
        int e;
        b = $urandom_range(0, NPORTS - 1);
        e = $urandom_range(0, 9);
        status_event[b][e] = 1'b1;
        case (e)
          0, 1, 2, 3: value[b]['h48/4][16+e] = 1'b1;
          4: value[b][1][27] = 1'b1;
          5: value[b][1][30] = 1'b1;
          6: value[b][1][31] = 1'b1;
          7: value[b][7][27] = 1'b1;
          8: value[b][7][30] = 1'b1;
          default: value[b][7][31] = 1'b1;
        endcase
        coverage[C_STATUS_EVENT]++;
      end

      // INTx wires of the downstream ports, clear while a port is closed
      if ($urandom_range(0, 63) == 0) begin
        for (int k = 0; k < NPORTS; k++) port_open[k] = $urandom_range(0, 6) != 0;
      end
      if ($urandom_range(0, 7) == 0) begin
        intx_evt.valid  = 1'b1;
        intx_evt.port   = QPS_PORT_W'($urandom_range(1, NPORTS - 1));
        intx_evt.intx   = 2'($urandom);
        intx_evt.level = 1'($urandom);
      end
      for (int k = 1; k < NPORTS; k++) begin
        if (!port_open[k]) wires_model[k] = '0;
        else if (intx_evt.valid && int'(intx_evt.port) == k) wires_model[k][intx_evt.intx] = intx_evt.level;
      end

      // Every wire change has been sent once the inputs are quiet
      if (upstream_wires() != upstream_model) stable_cycles = 0;
      else stable_cycles++;
      upstream_model = upstream_wires();
      if (stable_cycles >= 8 && outstanding.size() == 0 && !msg_req.valid) begin
        if (sent_model == upstream_model) passed++;
        else check(0, $sformatf("INTx wires sent %b, expected %b", sent_model, upstream_model));
      end

      // New request, never more than the NP entries of the upstream port
      if (burst == 0 && $urandom_range(0, 99) == 0) burst = $urandom_range(5, 30);
      cfg_req = '0;
      if (completed + outstanding.size() < ACCESSES && outstanding.size() < MAX_OUTSTANDING
          && msi_expected.size() == 0
          && (burst != 0 || $urandom_range(
              0, 9
          ) == 0)) begin
        if (burst != 0) burst--;
        issue_request();
        if (outstanding.size() == MAX_OUTSTANDING) coverage[C_FULL_QUEUE]++;
      end

      @(negedge clk);
    end

    cfg_req = '0;
    $display("config %s: %0d accesses, %0d reads, %0d writes, %0d remote reads, %0d remote writes",
             NAME, completed, coverage[C_READ], coverage[C_WRITE], coverage[C_REMOTE_READ],
             coverage[C_REMOTE_WRITE]);
    $display(
        "config %s: %0d backpressure cycles, %0d full queues, %0d link events, %0d hot resets, %0d resets",
        NAME, coverage[C_BACKPRESSURE], coverage[C_FULL_QUEUE], coverage[C_LINK_EVENT],
        coverage[C_HOT_RESET], coverage[C_RESET]);
    $display(
        "config %s: %0d status events, %0d containment events, %0d INTx messages, %0d MSIs, %0d bus captures",
        NAME, coverage[C_STATUS_EVENT], coverage[C_CONTAIN_EVENT], coverage[C_INTX_MESSAGE],
        coverage[C_MSI], coverage[C_BUS_CAPTURE]);
    $display("config %s: %0d Primary Bus Numbers written apart from the captured bus", NAME,
             coverage[C_BUS_APART]);
    for (int c = 0; c < C_COUNT; c++) begin
      if (coverage[c] == 0) begin
        failed++;
        $display("FAIL %s: case %0d never exercised", NAME, c);
      end
    end
    done = 1'b1;
  end

endmodule
