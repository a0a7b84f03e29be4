// Routing unit testbench

module qps_tb_route;

  import qps_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned HISTORY = 8;
  localparam int unsigned STORAGE_PORTS = qps_num_ports(QPS_CFG_STORAGE);
  localparam int unsigned ACCEL_PORTS = qps_num_ports(QPS_CFG_ACCEL);
  localparam int unsigned BUILDS = 2;

  // Header codes
  localparam logic [4:0] T_MEM = 5'b00000;
  localparam logic [4:0] T_MEM_LOCKED = 5'b00001;
  localparam logic [4:0] T_IO = 5'b00010;
  localparam logic [4:0] T_CFG0 = 5'b00100;
  localparam logic [4:0] T_CFG1 = 5'b00101;
  localparam logic [4:0] T_CPL = 5'b01010;
  localparam logic [4:0] T_CPL_LOCKED = 5'b01011;
  localparam logic [4:0] T_FETCH_ADD = 5'b01100;
  localparam logic [4:0] T_SWAP = 5'b01101;
  localparam logic [4:0] T_CAS = 5'b01110;

  // Outcome categories counted for coverage
  typedef enum int {
    C_EGRESS_DOWN,
    C_EGRESS_UP,
    C_EGRESS_PEER,
    C_BROADCAST,
    C_CONVERT,
    C_CONFIG_UP,
    C_CONFIG_DOWN,
    C_UR,
    C_UR_OTHER_BRIDGE,
    C_CA,
    C_DROP_UNSUPPORTED,
    C_DROP_CPL,
    C_DROP_ACCESS,
    C_DROP_ERROR_MSG,
    C_CONSUME,
    C_LOCAL_UPSTREAM_ID,
    C_PRIMARY_BUS_ID,
    C_UR_POISONED_CONFIG,
    C_COUNT
  } category_e;

  logic clk;
  logic rst_n;
  qps_snap_t snap;
  logic [7:0] upstream_bus;
  logic [STORAGE_PORTS-1:0] port_open;
  qps_route_req_t route_req;
  qps_route_rsp_t storage_rsp[STORAGE_PORTS];
  qps_route_rsp_t accel_rsp[ACCEL_PORTS];
  logic [STORAGE_PORTS-1:0] storage_system_error;
  logic [ACCEL_PORTS-1:0] accel_system_error;
  int unsigned system_errors;

  int unsigned passed;
  int unsigned failed;
  int unsigned seed;
  int unsigned cycle;
  int unsigned coverage[BUILDS][C_COUNT];

  qps_route_req_t req_history[HISTORY];
  qps_snap_t snap_history[HISTORY];
  logic [7:0] upstream_bus_history[HISTORY];
  logic [STORAGE_PORTS-1:0] open_history[HISTORY];

  // Devices under test
  for (genvar p = 0; p < STORAGE_PORTS; p++) begin : g_storage
    qps_route #(
        .CFG (QPS_CFG_STORAGE),
        .PORT(p)
    ) u_route (
        .clk(clk),
        .rst_n(rst_n),
        .snap(snap),
        .upstream_bus(upstream_bus),
        .port_open(port_open),
        .route_req(route_req),
        .route_rsp(storage_rsp[p]),
        .system_error(storage_system_error[p])
    );
  end

  for (genvar p = 0; p < ACCEL_PORTS; p++) begin : g_accel
    qps_route #(
        .CFG (QPS_CFG_ACCEL),
        .PORT(p)
    ) u_route (
        .clk(clk),
        .rst_n(rst_n),
        .snap(snap),
        .upstream_bus(upstream_bus),
        .port_open(port_open[ACCEL_PORTS-1:0]),
        .route_req(route_req),
        .route_rsp(accel_rsp[p]),
        .system_error(accel_system_error[p])
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference routing function

  function automatic logic [31:0] header_dw(logic [127:0] hdr, int i);
    logic [31:0] dw;
    for (int b = 0; b < 4; b++) dw[31-8*b-:8] = hdr[32*i+8*b+:8];
    return dw;
  endfunction

  // Outcome of the routing rules before it is turned into a response
  typedef enum int {
    O_PORT,
    O_UNSUPPORTED,
    O_VIOLATION,
    O_LOCAL,
    O_CONFIG,
    O_BROADCAST,
    O_ERROR_MSG
  } outcome_e;

  function automatic bit window_claims(qps_bridge_snap_t b, logic [63:0] addr);
    bit in_mem = addr[63:32] == 0 && addr[31:20] >= b.mem_base && addr[31:20] <= b.mem_limit;
    bit in_pref = addr[63:20] >= b.pref_base && addr[63:20] <= b.pref_limit;
    return in_mem || in_pref;
  endfunction

  function automatic bit in_bus_range(qps_bridge_snap_t b, logic [7:0] bus);
    return bus >= b.sec_bus && bus <= b.sub_bus;
  endfunction

  // The upstream bridge answers to the bus captured from its last Type 0 write (own_bus), which
  // need not equal its Primary Bus Number register
  function automatic qps_route_rsp_t ref_route(qps_cfg_t cfg, int port, logic [127:0] hdr,
                                               qps_snap_t s, logic [7:0] own_bus,
                                               logic [4:0] open);
    qps_route_rsp_t r;
    logic [31:0] dw[4];
    logic [2:0] fmt;
    logic [4:0] typ;
    logic [63:0] addr;
    logic [7:0] bus;
    logic [4:0] dev;
    logic [2:0] fn;
    logic [7:0] code;
    logic [7:0] src_bus;
    bit posted;
    bit completion;
    bit by_address;
    bit known;
    bit poisoned_write;
    bit peer;
    bit peer_cpl;
    int n;
    int dst;
    outcome_e outcome;

    for (int i = 0; i < 4; i++) dw[i] = header_dw(hdr, i);
    fmt = dw[0][31:29];
    typ = dw[0][28:24];
    code = dw[1][7:0];
    src_bus = dw[1][31:24];
    bus = dw[2][31:24];
    dev = dw[2][23:19];
    fn = dw[2][18:16];
    addr = fmt[0] ? {dw[2], dw[3][31:2], 2'b00} : {32'h0, dw[2][31:2], 2'b00};
    n = int'(cfg.num_down);

    completion = typ == T_CPL || typ == T_CPL_LOCKED;
    posted = typ[4:3] == 2'b10 || (typ == T_MEM && fmt[1]);
    by_address = !fmt[2] && (typ == T_MEM || typ == 5'b10001
                             || (fmt[1] && typ inside {T_FETCH_ADD, T_SWAP, T_CAS}));
    known = !fmt[2] && (by_address || completion || typ[4:3] == 2'b10
                        || typ inside {T_MEM_LOCKED, T_IO, T_CFG0, T_CFG1});
    poisoned_write = dw[0][14] && fmt[1];

    r = '0;
    r.valid = 1'b1;
    r.bridge = QPS_PORT_W'(port);
    dst = -1;
    peer = 1'b0;
    peer_cpl = 1'b0;
    outcome = O_UNSUPPORTED;

    // Source validation comes before routing
    if (port != 0 && s[port].src_valid_enable && !in_bus_range(s[port], src_bus)) begin
      outcome = O_VIOLATION;

    end else if (!known || typ == T_MEM_LOCKED || typ == T_IO) begin
      outcome = O_UNSUPPORTED;

    end else if (by_address && port == 0) begin
      if (s[0].mem_enable && window_claims(s[0], addr)) begin
        for (int k = n; k >= 1; k--) if (s[k].mem_enable && window_claims(s[k], addr)) dst = k;
      end
      if (dst >= 0) outcome = O_PORT;

    end else if (by_address) begin
      for (int k = n; k >= 1; k--)
      if (k != port && s[k].mem_enable && window_claims(s[k], addr)) dst = k;
      if (window_claims(s[port], addr) || !s[port].bus_master) begin
        outcome = O_UNSUPPORTED;
      end else if (dst >= 0) begin
        peer = 1'b1;
      end else if (window_claims(s[0], addr) || !s[0].bus_master) begin
        outcome = O_UNSUPPORTED;
      end else begin
        dst = 0;
        outcome = O_PORT;
      end

    end else if (typ == T_CFG0) begin
      if (port == 0 && dev == 0 && fn == 0 && !poisoned_write) begin
        outcome  = O_CONFIG;
        r.bridge = 0;
      end

    end else if (typ == T_CFG1) begin
      if (port != 0) begin
        outcome = O_UNSUPPORTED;
      end else if (bus == s[0].sec_bus) begin
        if (int'(dev) < n && fn == 0) begin
          r.bridge = QPS_PORT_W'(dev + 1);
          if (!poisoned_write) outcome = O_CONFIG;
        end
      end else begin
        for (int k = n; k >= 1; k--) if (bus == s[k].sec_bus) dst = k;
        if (dst >= 0) begin
          if (dev == 0 || s[dst].ari_forward) begin
            outcome = O_PORT;
            r.convert_type0 = 1'b1;
          end else begin
            r.bridge = QPS_PORT_W'(dst);
          end
        end else begin
          for (int k = n; k >= 1; k--) if (bus > s[k].sec_bus && bus <= s[k].sub_bus) dst = k;
          if (dst >= 0) outcome = O_PORT;
        end
      end

    end else if (completion) begin
      if (port == 0) begin
        for (int k = n; k >= 1; k--) if (in_bus_range(s[k], bus)) dst = k;
        if (dst >= 0) outcome = O_PORT;
      end else begin
        if (!in_bus_range(s[0], bus)) begin
          dst = 0;
          outcome = O_PORT;
        end else begin
          for (int k = n; k >= 1; k--) if (k != port && in_bus_range(s[k], bus)) dst = k;
          if (dst >= 0) peer_cpl = 1'b1;
        end
      end

    end else if (typ[2:0] == 3'b010) begin
      // Messages routed by ID
      if (port == 0) begin
        for (int k = n; k >= 1; k--) if (in_bus_range(s[k], bus)) dst = k;
        if (dst >= 0) outcome = O_PORT;
        else if (bus == s[0].sec_bus || (bus == own_bus && dev == 0 && fn == 0))
          outcome = O_LOCAL;
      end else if (bus == s[0].sec_bus) begin
        outcome = O_LOCAL;
      end else begin
        if (!in_bus_range(s[0], bus)) begin
          dst = 0;
          outcome = O_PORT;
        end else begin
          for (int k = n; k >= 1; k--) if (k != port && in_bus_range(s[k], bus)) dst = k;
          if (dst >= 0) peer = 1'b1;
        end
      end

    end else begin
      // Other messages
      case (typ[2:0])
        3'b000, 3'b101: begin
          if (port != 0) begin
            if (typ[2:0] == 3'b000 && code inside {8'h30, 8'h31, 8'h33} && !s[port].serr_enable)
              outcome = O_ERROR_MSG;
            else begin
              dst = 0;
              outcome = O_PORT;
            end
          end
        end
        3'b011:  if (port == 0) outcome = O_BROADCAST;
        3'b100:  outcome = O_LOCAL;
        default: outcome = O_UNSUPPORTED;
      endcase
    end

    // Local messages with their exceptions
    if (outcome == O_LOCAL) begin
      if (code == 8'h7e) outcome = O_UNSUPPORTED;
      else if (port != 0 && code >= 8'h20 && code <= 8'h27) begin
        dst = 0;
        outcome = O_PORT;
        r.intx = 1'b1;
      end
    end

    // Peer traffic under redirect and egress control
    if (peer) begin
      if (s[port].p2p_redirect) begin
        if (s[0].bus_master) begin
          dst = 0;
          outcome = O_PORT;
        end else outcome = O_UNSUPPORTED;
      end else if (!cfg.p2p_enable || s[port].egress_block[dst]) begin
        outcome = O_VIOLATION;
      end else begin
        outcome = O_PORT;
      end
    end
    if (peer_cpl) outcome = cfg.p2p_enable ? O_PORT : O_VIOLATION;

    case (outcome)
      O_PORT: begin
        r.target = QPS_TGT_EGRESS;
        r.egress_mask = QPS_MAX_PORTS'(1) << dst;
      end
      O_CONFIG: r.target = QPS_TGT_CONFIG;
      O_LOCAL:  r.target = QPS_TGT_CONSUME;
      O_BROADCAST: begin
        for (int k = 1; k <= n; k++) r.egress_mask[k] = open[k];
        r.broadcast = 1'b1;
        r.target = (r.egress_mask != '0) ? QPS_TGT_EGRESS : QPS_TGT_CONSUME;
      end
      O_ERROR_MSG: begin
        r.target = QPS_TGT_DROP;
        r.reason = QPS_RSN_ERROR_MSG;
      end
      O_VIOLATION: begin
        r.target = (posted || completion) ? QPS_TGT_DROP : QPS_TGT_UR;
        r.reason = QPS_RSN_ACCESS;
      end
      default: begin
        r.target = (posted || completion) ? QPS_TGT_DROP : QPS_TGT_UR;
        r.reason = completion ? QPS_RSN_UNEXPECTED_CPL : QPS_RSN_UNSUPPORTED;
      end
    endcase
    return r;
  endfunction

  // Random stimulus

  function automatic qps_snap_t random_snap();
    qps_snap_t s;
    int next_bus;
    logic [11:0] mem_next;
    logic [43:0] pref_next;

    s = '0;
    s[0].pri_bus = 8'($urandom);
    s[0].sec_bus = 8'($urandom_range(0, 200));
    s[0].sub_bus = 8'(int'(s[0].sec_bus) + $urandom_range(4, 50));
    next_bus = int'(s[0].sec_bus) + 1;
    mem_next = 12'($urandom_range(16, 1024));
    pref_next = 44'($urandom_range(0, 3) == 0 ? $urandom_range(16, 1024) :
                    32'h1000 * $urandom_range(1, 1000));
    for (int k = 1; k < QPS_MAX_PORTS; k++) begin
      s[k].pri_bus = s[0].sec_bus;
      s[k].sec_bus = 8'(next_bus);
      s[k].sub_bus = 8'(next_bus + $urandom_range(0, 4));
      if ($urandom_range(0, 15) == 0) s[k].sub_bus = 8'(next_bus - 1);
      next_bus = int'(s[k].sub_bus) + 1 + $urandom_range(0, 2);
      if ($urandom_range(0, 15) == 0) begin
        s[k].sec_bus = 8'($urandom);
        s[k].sub_bus = 8'($urandom);
      end

      s[k].mem_base = mem_next;
      s[k].mem_limit = mem_next + 12'($urandom_range(0, 64));
      mem_next = s[k].mem_limit + 12'($urandom_range(1, 16));
      if ($urandom_range(0, 7) == 0) begin
        s[k].mem_base  = 12'hfff;
        s[k].mem_limit = 12'h000;
      end
      s[k].pref_base = pref_next;
      s[k].pref_limit = pref_next + 44'($urandom_range(0, 256));
      pref_next = s[k].pref_limit + 44'($urandom_range(1, 64));
      if ($urandom_range(0, 7) == 0) begin
        s[k].pref_base  = '1;
        s[k].pref_limit = '0;
      end
      if ($urandom_range(0, 15) == 0) begin
        s[k].mem_base  = s[1].mem_base;
        s[k].mem_limit = s[1].mem_limit + 12'($urandom_range(0, 8));
      end
    end

    // Give the upstream bridge windows that span the downstream ones, or not
    s[0].mem_base   = s[1].mem_base;
    s[0].mem_limit  = mem_next;
    s[0].pref_base  = s[1].pref_base;
    s[0].pref_limit = pref_next;
    if ($urandom_range(0, 3) == 0) begin
      s[0].mem_base  = 12'($urandom);
      s[0].mem_limit = 12'($urandom);
    end

    for (int k = 0; k < QPS_MAX_PORTS; k++) begin
      s[k].mem_enable = $urandom_range(0, 9) != 0;
      s[k].bus_master = $urandom_range(0, 9) != 0;
      s[k].serr_enable = $urandom_range(0, 3) != 0;
      s[k].ari_forward = $urandom_range(0, 3) == 0;
      s[k].ido_req_enable = 1'($urandom);
      s[k].ido_cpl_enable = 1'($urandom);
      s[k].max_payload = 3'($urandom);
      s[k].src_valid_enable = $urandom_range(0, 3) == 0;
      s[k].p2p_redirect = $urandom_range(0, 3) == 0;
      for (int j = 0; j < QPS_MAX_PORTS; j++) s[k].egress_block[j] = $urandom_range(0, 5) == 0;
      s[k].contain_cpl_ca = 1'($urandom);
      s[k].stall_timeout = 24'($urandom);
      s[k].arb_weight = {QPS_MAX_SRC{8'($urandom)}};
    end
    return s;
  endfunction

  // Keep the captured bus apart from the Primary Bus Number most of the time
  function automatic logic [7:0] random_upstream_bus(qps_snap_t s);
    if ($urandom_range(0, 3) == 0) return s[0].pri_bus;
    return 8'($urandom);
  endfunction

  // Pick an address inside a window of a random bridge, or anywhere
  function automatic logic [63:0] random_address(qps_snap_t s, bit wide);
    int k = $urandom_range(0, QPS_MAX_PORTS - 1);
    logic [63:0] addr = {$urandom, $urandom};
    int choice = $urandom_range(0, 9);
    if (choice < 4) begin
      addr[63:32] = 0;
      addr[31:20] = s[k].mem_base + 12'($urandom_range(0, 64));
      if ($urandom_range(0, 3) == 0) addr[31:20] = s[k].mem_limit + 12'($urandom_range(0, 1));
    end else if (choice < 8) begin
      addr[63:20] = s[k].pref_base + 44'($urandom_range(0, 256));
      if ($urandom_range(0, 3) == 0) addr[63:20] = s[k].pref_limit + 44'($urandom_range(0, 1));
    end
    if (!wide) addr[63:32] = 0;
    return addr;
  endfunction

  function automatic logic [7:0] random_bus(qps_snap_t s, logic [7:0] own_bus);
    int k = $urandom_range(0, QPS_MAX_PORTS - 1);
    case ($urandom_range(
        0, 6
    ))
      0, 1: return s[k].sec_bus;
      2: return s[k].sub_bus;
      3: return s[k].sec_bus + 8'($urandom_range(0, 3));
      4: return s[k].pri_bus;
      5: return own_bus;
      default: return 8'($urandom);
    endcase
  endfunction

  function automatic logic [127:0] pack_header(logic [31:0] dw[4]);
    logic [127:0] hdr;
    for (int i = 0; i < 4; i++) for (int b = 0; b < 4; b++) hdr[32*i+8*b+:8] = dw[i][31-8*b-:8];
    return hdr;
  endfunction

  function automatic logic [127:0] random_header(qps_snap_t s, logic [7:0] own_bus);
    logic [31:0] dw[4];
    logic [2:0] fmt;
    logic [4:0] typ;
    logic [63:0] addr;
    logic [7:0] code;
    int choice;

    for (int i = 0; i < 4; i++) dw[i] = $urandom;
    fmt = 3'($urandom_range(0, 3));
    choice = $urandom_range(0, 99);
    if (choice < 30) typ = T_MEM;
    else if (choice < 34) typ = 5'($urandom_range(12, 14));
    else if (choice < 37) typ = 5'($urandom_range(1, 2));
    else if (choice < 42) typ = T_CFG0;
    else if (choice < 55) typ = T_CFG1;
    else if (choice < 68) typ = T_CPL;
    else if (choice < 70) typ = T_CPL_LOCKED;
    else if (choice < 97) typ = {2'b10, 3'($urandom)};
    else begin
      typ = 5'($urandom);
      fmt = 3'($urandom);
    end
    if (typ[4:3] == 2'b10) fmt[0] = 1'b1;
    if (typ inside {T_CFG0, T_CFG1}) fmt[0] = 1'b0;

    // Message codes of interest
    case ($urandom_range(
        0, 9
    ))
      0, 1: code = 8'($urandom_range(8'h20, 8'h27));
      2, 3: code = 8'($urandom_range(8'h30, 8'h33));
      4: code = 8'h7e;
      5: code = 8'h7f;
      6: code = 8'h18;
      7: code = 8'h19;
      default: code = 8'($urandom);
    endcase

    dw[0][31:29] = fmt;
    dw[0][28:24] = typ;
    dw[1][7:0] = code;
    dw[1][31:24] = random_bus(s, own_bus);
    addr = random_address(s, fmt[0]);
    if (fmt[0]) begin
      dw[2] = addr[63:32];
      dw[3][31:2] = addr[31:2];
    end else begin
      dw[2][31:2] = addr[31:2];
    end
    if (typ inside {T_CFG0, T_CFG1, T_CPL, T_CPL_LOCKED} || (typ[4:3] == 2'b10 && typ[2:0] == 3'b010))
    begin
      dw[2][31:24] = random_bus(s, own_bus);
      if ($urandom_range(0, 1) == 0) dw[2][23:19] = '0;
      else if ($urandom_range(0, 1) == 0) dw[2][23:19] = 5'($urandom_range(0, 5));
      if ($urandom_range(0, 3) != 0) dw[2][18:16] = '0;
    end
    return pack_header(dw);
  endfunction

  // Record what a response covers
  function automatic void count_category(int build, int port, qps_route_rsp_t r);
    category_e c;
    case (r.target)
      QPS_TGT_EGRESS: begin
        if (r.broadcast) c = C_BROADCAST;
        else if (r.convert_type0) c = C_CONVERT;
        else if (port == 0) c = C_EGRESS_DOWN;
        else if (r.egress_mask[0]) c = C_EGRESS_UP;
        else c = C_EGRESS_PEER;
      end
      QPS_TGT_CONFIG:  c = (r.bridge == 0) ? C_CONFIG_UP : C_CONFIG_DOWN;
      QPS_TGT_UR: begin
        if (r.reason == QPS_RSN_ACCESS) c = C_CA;
        else if (32'(r.bridge) != port) c = C_UR_OTHER_BRIDGE;
        else c = C_UR;
      end
      QPS_TGT_CONSUME: c = C_CONSUME;
      default: begin
        case (r.reason)
          QPS_RSN_UNEXPECTED_CPL: c = C_DROP_CPL;
          QPS_RSN_ACCESS: c = C_DROP_ACCESS;
          QPS_RSN_ERROR_MSG: c = C_DROP_ERROR_MSG;
          default: c = C_DROP_UNSUPPORTED;
        endcase
      end
    endcase
    coverage[build][c]++;
  endfunction

  // Count the ID and poisoned configuration cases that the main categories lump together
  function automatic void count_special(int build, int port, logic [127:0] hdr, qps_snap_t s,
                                        logic [7:0] own_bus, qps_route_rsp_t r);
    logic [31:0] dw0 = header_dw(hdr, 0);
    logic [31:0] dw2 = header_dw(hdr, 2);
    bit upstream_id = port == 0 && !dw0[31] && dw0[28:24] == 5'b10010 && dw2[23:16] == 8'h00
        && dw2[31:24] != s[0].sec_bus;
    if (upstream_id && dw2[31:24] == own_bus && dw2[31:24] != s[0].pri_bus
        && r.target == QPS_TGT_CONSUME)
      coverage[build][C_LOCAL_UPSTREAM_ID]++;
    if (upstream_id && dw2[31:24] == s[0].pri_bus && dw2[31:24] != own_bus
        && r.target == QPS_TGT_DROP)
      coverage[build][C_PRIMARY_BUS_ID]++;
    if (dw0[28:24] == T_CFG1 && dw0[30] && dw0[14] && r.target == QPS_TGT_UR && r.bridge != 0
        && dw2[31:24] == s[0].sec_bus)
      coverage[build][C_UR_POISONED_CONFIG]++;
  endfunction

  // ERR_NONFATAL or ERR_FATAL routed to the root complex from a downstream port
  function automatic bit ref_system_error(int port, qps_route_req_t req);
    logic [31:0] dw0 = header_dw(req.hdr, 0);
    logic [31:0] dw1 = header_dw(req.hdr, 1);
    return req.valid && port != 0 && dw0[31:29] inside {3'b001, 3'b011} && dw0[28:24] == 5'b10000
        && dw1[7:0] inside {8'h31, 8'h33};
  endfunction

  function automatic void check_system_error(string name, int port, logic actual,
                                             qps_route_req_t req);
    bit expected = ref_system_error(port, req);
    if (actual === expected) passed++;
    else begin
      failed++;
      if (failed <= 20)
        $display("FAIL %s port %0d cycle %0d: system_error %b, expected %b, hdr %h", name, port,
                 cycle, actual, expected, req.hdr);
    end
    if (expected) system_errors++;
  endfunction

  function automatic void check_one(string name, int build, qps_cfg_t cfg, int port,
                                    qps_route_rsp_t actual, qps_route_req_t req, qps_snap_t s,
                                    logic [7:0] own_bus, logic [4:0] open);
    qps_route_rsp_t expected;
    if (!req.valid) begin
      if (actual.valid) begin
        failed++;
        $display("FAIL %s port %0d cycle %0d: response without a request", name, port, cycle);
      end
      return;
    end
    expected = ref_route(cfg, port, req.hdr, s, own_bus, open);
    if (actual === expected) begin
      passed++;
      count_category(build, port, expected);
      count_special(build, port, req.hdr, s, own_bus, expected);
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL %s port %0d cycle %0d hdr %h", name, port, cycle, req.hdr);
        $display("  expected target %0d mask %b bcast %b conv %b bridge %0d reason %0d",
                 expected.target, expected.egress_mask, expected.broadcast, expected.convert_type0,
                 expected.bridge, expected.reason);
        $display("  actual   target %0d mask %b bcast %b conv %b bridge %0d reason %0d",
                 actual.target, actual.egress_mask, actual.broadcast, actual.convert_type0,
                 actual.bridge, actual.reason);
      end
    end
  endfunction

  // Stimulus and checks
  initial begin
    int unsigned slot;
    int unsigned reset_at;
    string names[C_COUNT];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("route: seed %0d, %0d cycles", seed, CYCLES);

    passed = 0;
    failed = 0;
    system_errors = 0;
    for (int i = 0; i < HISTORY; i++) begin
      req_history[i]  = '0;
      snap_history[i] = '0;
      upstream_bus_history[i] = '0;
      open_history[i] = '0;
    end
    route_req = '0;
    snap = random_snap();
    upstream_bus = random_upstream_bus(snap);
    port_open = '1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    reset_at = $urandom_range(CYCLES / 4, CYCLES / 2);
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      slot = cycle % HISTORY;

      // Check the response of the request three cycles back
      if (cycle >= 3) begin
        int unsigned back;
        int unsigned open_slot;
        back = (cycle - 3) % HISTORY;
        open_slot = (cycle - 1) % HISTORY;
        for (int p = 0; p < STORAGE_PORTS; p++) begin
          check_one("storage", 0, QPS_CFG_STORAGE, p, storage_rsp[p], req_history[back],
                    snap_history[back], upstream_bus_history[back], open_history[open_slot]);
          check_system_error("storage", p, storage_system_error[p], req_history[back]);
        end
        for (int p = 0; p < ACCEL_PORTS; p++) begin
          check_one("accel", 1, QPS_CFG_ACCEL, p, accel_rsp[p], req_history[back],
                    snap_history[back], upstream_bus_history[back], open_history[open_slot]);
          check_system_error("accel", p, accel_system_error[p], req_history[back]);
        end
      end

      // Reset in mid-traffic drops the requests in flight
      if (cycle == reset_at) begin
        $display("route: reset at cycle %0d", cycle);
        rst_n = 1'b0;
        for (int i = 0; i < HISTORY; i++) req_history[i] = '0;
      end else if (cycle == reset_at + 2) begin
        rst_n = 1'b1;
      end

      // Drive the next request
      if ($urandom_range(0, 199) == 0) snap = random_snap();
      if ($urandom_range(0, 99) == 0) upstream_bus = random_upstream_bus(snap);
      if ($urandom_range(0, 15) == 0) begin
        int k;
        k = $urandom_range(0, QPS_MAX_PORTS - 1);
        snap[k] = random_snap() [k];
      end
      if ($urandom_range(0, 7) == 0) port_open = STORAGE_PORTS'($urandom);

      // The first cycle after the reset always carries a request
      route_req.valid = rst_n && (cycle == reset_at + 2 || $urandom_range(0, 9) != 0);
      route_req.hdr = random_header(snap, upstream_bus);
      req_history[slot] = route_req;
      snap_history[slot] = snap;
      upstream_bus_history[slot] = upstream_bus;
      open_history[slot] = port_open;

      if (cycle % 10000 == 0)
        $display("route: cycle %0d, %0d passed, %0d failed", cycle, passed, failed);
    end

    // Every outcome must have been reached in both builds
    names = '{
        "egress down",
        "egress up",
        "egress peer",
        "broadcast",
        "type 0 conversion",
        "config upstream",
        "config downstream",
        "UR",
        "UR of another bridge",
        "CA",
        "drop unsupported",
        "drop unexpected completion",
        "drop access",
        "drop error message",
        "consume",
        "local by upstream bridge ID",
        "primary bus ID not claimed",
        "UR of poisoned config write"
    };
    for (int b = 0; b < BUILDS; b++) begin
      for (int c = 0; c < C_COUNT; c++) begin
        bit reachable;
        reachable = !(b == 0 && c == C_EGRESS_PEER);
        $display("route: %s %-28s %0d", b == 0 ? "storage" : "accel  ", names[c], coverage[b][c]);
        if (reachable && coverage[b][c] == 0) begin
          failed++;
          $display("FAIL outcome never reached: %s in build %0d", names[c], b);
        end
      end
    end

    $display("route: %0d error messages that set Received System Error", system_errors);
    if (system_errors == 0) begin
      failed++;
      $display("FAIL no ERR_NONFATAL or ERR_FATAL from a downstream port");
    end
    $display("route: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "route: failures");
    $finish;
  end

  // Watchdog
  initial begin
    #(20 * (CYCLES + 100));
    $fatal(1, "route: watchdog");
  end

endmodule
