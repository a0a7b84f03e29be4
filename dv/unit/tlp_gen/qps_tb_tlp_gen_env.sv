// Generator testbench for one build

module qps_tb_tlp_gen_env
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter string NAME = "storage",
    parameter int unsigned CYCLES = 30000
) (
    input  logic        clk,
    input  int unsigned seed,
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);

  localparam int unsigned NPORTS = qps_num_ports(CFG);
  localparam int unsigned NSRC = NPORTS + 1;
  localparam int unsigned GEN = qps_gen_src(CFG);
  localparam int unsigned MSG_ENTRIES = CFG.gen_msg_entries;
  localparam int unsigned MAX_ERRORS = 30;
  localparam int unsigned RELEASE_TIMEOUT = 400;
  localparam int unsigned ANSWER_BOUND = 256;

  // Request kinds as Fmt and Type
  localparam logic [7:0] K_MRD32 = 8'b000_00000;
  localparam logic [7:0] K_MRD64 = 8'b001_00000;
  localparam logic [7:0] K_MRDLK = 8'b000_00001;
  localparam logic [7:0] K_IORD = 8'b000_00010;
  localparam logic [7:0] K_IOWR = 8'b010_00010;
  localparam logic [7:0] K_CFGRD0 = 8'b000_00100;
  localparam logic [7:0] K_CFGWR0 = 8'b010_00100;
  localparam logic [7:0] K_CFGRD1 = 8'b000_00101;
  localparam logic [7:0] K_CFGWR1 = 8'b010_00101;
  localparam logic [7:0] K_FETCHADD = 8'b011_01100;
  localparam logic [7:0] K_SWAP = 8'b010_01101;
  localparam logic [7:0] K_CAS = 8'b011_01110;

  // One request the generator owes an answer
  typedef struct {
    bit              valid;
    bit              issued;
    int unsigned     origin;
    int unsigned     asker;
    int unsigned     bridge;
    logic [127:0]    hdr;
    qps_cpl_status_e status;
    bit              with_data;
    logic [31:0]     data;
    bit              passes_posted;
    bit              enqueued;
    bit              released;
    int unsigned     release_cycle;
    int unsigned     offer_cycle;
  } request_t;

  // One message in flight
  typedef struct {
    bit           valid;
    logic [127:0] hdr;
    bit           with_data;
    logic [31:0]  data;
  } message_t;

  // A store read waiting for its answer
  typedef struct {
    int unsigned reader;
    int unsigned entry;
    int unsigned due;
  } store_read_t;

  logic                              rst_n;
  qps_snap_t                         snap;
  logic            [NPORTS-1:0][7:0] bridge_bus;
  qps_gen_req_t                      ingress_req       [     NPORTS];
  qps_gen_req_t                      egress_req        [     NPORTS];
  logic                              egress_ready      [     NPORTS];
  qps_gen_req_t                      config_req;
  logic                              config_ready;
  qps_msg_req_t                      config_msg;
  logic                              config_msg_ready;
  qps_msg_req_t                      contain_msg;
  logic                              contain_msg_ready;
  qps_hdr_rd_req_t                   hdr_rd_req;
  logic                              hdr_rd_gnt        [       NSRC];
  qps_hdr_rd_rsp_t                   hdr_rd_rsp        [       NSRC];
  qps_release_t                      release_out;
  qps_enq_t                          enq;
  qps_hdr_rd_req_t                   store_rd_req      [       NSRC];
  logic                              store_rd_gnt      [       NSRC];
  qps_hdr_rd_rsp_t                   store_rd_rsp;
  qps_release_t                      store_release     [       NSRC];

  // Testbench state
  request_t                          requests          [     NPORTS] [QPS_NP_SLOTS_MAX];
  message_t                          messages          [MSG_ENTRIES];
  bit                                grant_enable      [       NSRC];
  qps_hdr_rd_rsp_t                   rsp_stage         [       NSRC];
  int unsigned                       cycle;
  int unsigned                       reset_cycle;
  int unsigned                       completions;
  int unsigned                       stale_answers;
  int unsigned                       slowest_answer;
  int unsigned                       slowest_other;
  bit                                stale_burst       [     NPORTS];
  int unsigned                       message_count;
  int unsigned                       kind_seen         [          8];
  store_read_t                       store_reads       [          $];
  int unsigned                       read_queue        [       NSRC] [               $];
  int unsigned                       release_queue     [          $];
  int unsigned                       release_due       [          $];
  qps_msg_req_t                      message_queue     [          $];

  // Inputs as the design sees them. The testbench decides them at the
  // falling edge and they change just after the next rising edge, like flops.
  logic                              rst_n_q;
  logic                              dut_rst_n;
  logic            [NPORTS-1:0][7:0] bridge_bus_q;
  qps_gen_req_t                      ingress_req_q     [     NPORTS];
  qps_gen_req_t                      egress_req_q      [     NPORTS];
  qps_gen_req_t                      config_req_q;
  qps_msg_req_t                      config_msg_q;
  qps_msg_req_t                      contain_msg_q;
  qps_hdr_rd_rsp_t                   hdr_rd_rsp_q      [       NSRC];
  qps_hdr_rd_req_t                   store_rd_req_q    [       NSRC];
  qps_release_t                      store_release_q   [       NSRC];
  bit                                grant_enable_q    [       NSRC];

  always @(posedge clk) begin
    #1;
    rst_n_q = rst_n;
    bridge_bus_q = bridge_bus;
    ingress_req_q = ingress_req;
    egress_req_q = egress_req;
    config_req_q = config_req;
    config_msg_q = config_msg;
    contain_msg_q = contain_msg;
    hdr_rd_rsp_q = hdr_rd_rsp;
    store_rd_req_q = store_rd_req;
    store_release_q = store_release;
    grant_enable_q = grant_enable;
  end

  // Assert reset at once, release it at a rising edge
  assign dut_rst_n = rst_n && rst_n_q;

  qps_tlp_gen #(
      .CFG(CFG)
  ) u_dut (
      .clk(clk),
      .rst_n(dut_rst_n),
      .ingress_req(ingress_req_q),
      .egress_req(egress_req_q),
      .egress_ready(egress_ready),
      .config_req(config_req_q),
      .config_ready(config_ready),
      .config_msg(config_msg_q),
      .config_msg_ready(config_msg_ready),
      .contain_msg(contain_msg_q),
      .contain_msg_ready(contain_msg_ready),
      .hdr_rd_req(hdr_rd_req),
      .hdr_rd_gnt(hdr_rd_gnt),
      .hdr_rd_rsp(hdr_rd_rsp_q),
      .release_out(release_out),
      .enq(enq),
      .store_rd_req(store_rd_req_q),
      .store_rd_gnt(store_rd_gnt),
      .store_rd_rsp(store_rd_rsp),
      .store_release(store_release_q),
      .bridge_bus(bridge_bus_q)
  );

  // Grant the generator's header reads at random
  for (genvar s = 0; s < NSRC; s++) begin : g_store
    assign hdr_rd_gnt[s] = hdr_rd_req.valid && hdr_rd_req.store == QPS_SRC_W'(s) &&
        grant_enable_q[s];
  end

  task automatic check(bit condition, string text);
    if (condition) passed++;
    else begin
      failed++;
      if (failed <= MAX_ERRORS) $display("[%s %0d] ERROR: %s", NAME, cycle, text);
    end
  endtask

  // Reference values written from the specification
  function automatic logic [7:0] byte_of(logic [127:0] hdr, int unsigned i);
    return hdr[8*i+:8];
  endfunction

  function automatic int unsigned lowest_set(logic [3:0] value);
    for (int unsigned i = 0; i < 4; i++) if (value[i]) return i;
    return 0;
  endfunction

  function automatic int unsigned highest_set(logic [3:0] value);
    for (int i = 3; i >= 0; i--) if (value[i]) return i;
    return 0;
  endfunction

  function automatic logic [15:0] ref_bridge_id(int unsigned port);
    return (port == 0) ? {bridge_bus[0], 8'h00} : {bridge_bus[port], 5'(port - 1), 3'b000};
  endfunction

  // Answering bridge as routing decides it when the request is received
  function automatic int unsigned ref_completer_port(request_t request);
    logic [7:0] bus = byte_of(request.hdr, 8);
    if (request.origin == 0 && request.asker == 0 && byte_of(
            request.hdr, 0
        ) [4:0] == 5'b00101 && bus != snap[0].sec_bus) begin
      for (int unsigned k = 1; k < NPORTS; k++) if (snap[k].sec_bus == bus) return k;
    end
    return request.asker;
  endfunction

  function automatic logic [127:0] ref_completion(request_t request);
    logic [7:0] b[16];
    logic [7:0] o[16];
    logic [127:0] result;
    int unsigned length;
    int unsigned bytes;
    logic [6:0] lower;
    logic [15:0] completer;
    logic [4:0] kind;

    for (int unsigned i = 0; i < 16; i++) b[i] = byte_of(request.hdr, i);
    kind   = b[0][4:0];
    length = {b[2][1:0], b[3]};
    if (length == 0) length = 1024;

    // Byte count and lower address
    bytes = 4;
    lower = '0;
    if (kind == 5'b00000 || kind == 5'b00001) begin
      if (length == 1)
        bytes = (b[7][3:0] == 0) ? 1 : highest_set(b[7][3:0]) - lowest_set(b[7][3:0]) + 1;
      else bytes = length * 4 - lowest_set(b[7][3:0]) - (3 - highest_set(b[7][7:4]));
      lower = {(b[0][5] ? b[15][6:2] : b[11][6:2]), 2'(lowest_set(b[7][3:0]))};
    end else if (kind == 5'b01100 || kind == 5'b01101) begin
      bytes = length * 4;
    end else if (kind == 5'b01110) begin
      bytes = length * 2;
    end
    bytes = bytes % 4096;

    if (request.origin == 2) completer = {b[8], b[9]};
    else completer = ref_bridge_id(request.bridge);

    for (int unsigned i = 0; i < 16; i++) o[i] = 8'h00;
    o[0]  = {(request.with_data ? 3'b010 : 3'b000), (kind == 5'b00001 ? 5'b01011 : 5'b01010)};
    o[1]  = {b[1][7:2], 2'b00};
    o[2]  = {2'b00, b[2][5:4], 4'b0000};
    o[3]  = request.with_data ? 8'd1 : 8'd0;
    o[4]  = completer[15:8];
    o[5]  = completer[7:0];
    o[6]  = {request.status, 1'b0, 4'(bytes >> 8)};
    o[7]  = 8'(bytes);
    o[8]  = b[4];
    o[9]  = b[5];
    o[10] = b[6];
    o[11] = {1'b0, lower};
    for (int unsigned i = 0; i < 16; i++) result[8*i+:8] = o[i];
    return result;
  endfunction

  function automatic logic [127:0] ref_message(qps_msg_req_t msg);
    logic [7:0] o[16];
    logic [127:0] result;
    logic [15:0] requester;
    for (int unsigned i = 0; i < 16; i++) o[i] = 8'h00;
    case (msg.kind)
      QPS_MSG_ERR_COR, QPS_MSG_ERR_NONFATAL, QPS_MSG_ERR_FATAL: begin
        requester = ref_bridge_id(msg.port);
        o[0] = 8'h30;
        o[7] = (msg.kind == QPS_MSG_ERR_COR) ? 8'h30 :
            (msg.kind == QPS_MSG_ERR_NONFATAL) ? 8'h31 : 8'h33;
      end
      QPS_MSG_ASSERT_INTX, QPS_MSG_DEASSERT_INTX: begin
        requester = ref_bridge_id(0);
        o[0] = 8'h34;
        o[7] = ((msg.kind == QPS_MSG_ASSERT_INTX) ? 8'h20 : 8'h24) + 8'(msg.intx);
      end
      default: begin
        requester = ref_bridge_id(msg.port);
        o[3] = 8'd1;
        o[7] = 8'h0F;
        if (msg.address[63:32] == 0) begin
          o[0] = 8'h40;
          {o[8], o[9], o[10], o[11]} = {msg.address[31:2], 2'b00};
        end else begin
          o[0] = 8'h60;
          {o[8], o[9], o[10], o[11]} = msg.address[63:32];
          {o[12], o[13], o[14], o[15]} = {msg.address[31:2], 2'b00};
        end
      end
    endcase
    o[4] = requester[15:8];
    o[5] = requester[7:0];
    for (int unsigned i = 0; i < 16; i++) result[8*i+:8] = o[i];
    return result;
  endfunction

  // Groups of answers that every run must reach
  function automatic int unsigned request_group(request_t request);
    logic [4:0] kind = byte_of(request.hdr, 0) [4:0];
    if (request.origin == 0 && request.bridge != request.asker) return 7;
    if (request.with_data) return 6;
    case (kind)
      5'b00000: return 0;
      5'b00001: return 1;
      5'b00010: return 2;
      5'b00100: return 3;
      5'b00101: return 4;
      default:  return 5;
    endcase
  endfunction

  // Stimulus values
  function automatic logic [127:0] random_request(bit config_only, bit port0);
    logic [7:0] kind;
    logic [7:0] b[16];
    logic [127:0] result;
    int unsigned pick;
    for (int unsigned i = 0; i < 16; i++) b[i] = 8'($urandom);
    pick = $urandom_range(0, config_only ? 3 : 11);
    case (pick)
      0: kind = K_CFGRD0;
      1: kind = K_CFGWR0;
      2: kind = K_CFGRD1;
      3: kind = K_CFGWR1;
      4: kind = K_MRD32;
      5: kind = K_MRD64;
      6: kind = K_MRDLK;
      7: kind = K_IORD;
      8: kind = K_IOWR;
      9: kind = K_FETCHADD;
      10: kind = K_SWAP;
      default: kind = K_CAS;
    endcase
    b[0] = kind;
    b[2][7:6] = 2'b00;
    b[2][3:2] = 2'b00;

    // Favour the interesting lengths and byte enables
    case ($urandom_range(
        0, 3
    ))
      0: {b[2][1:0], b[3]} = 10'd1;
      1: {b[2][1:0], b[3]} = 10'd0;
      2: {b[2][1:0], b[3]} = 10'($urandom_range(2, 8));
      default: ;
    endcase
    if ({b[2][1:0], b[3]} == 10'd1) b[7][7:4] = 4'h0;
    else if (b[7][3:0] == 0 || b[7][7:4] == 0) b[7] = 8'hFF;

    // Aim Type 1 requests at downstream secondary buses
    if (port0 && kind[4:0] == 5'b00101 && $urandom_range(0, 2) != 0)
      b[8] = snap[$urandom_range(0, NPORTS-1)].sec_bus;
    for (int unsigned i = 0; i < 16; i++) result[8*i+:8] = b[i];
    return result;
  endfunction

  function automatic qps_msg_req_t random_message(bit from_config);
    qps_msg_req_t msg;
    msg = '0;
    msg.valid = 1'b1;
    if (from_config) begin
      case ($urandom_range(
          0, 2
      ))
        0: msg.kind = QPS_MSG_ASSERT_INTX;
        1: msg.kind = QPS_MSG_DEASSERT_INTX;
        default: msg.kind = QPS_MSG_MSI;
      endcase
    end else begin
      msg.kind = qps_msg_kind_e'($urandom_range(0, 2));
    end
    msg.port = QPS_PORT_W'($urandom_range(msg.kind == QPS_MSG_MSI ? 1 : 0, NPORTS - 1));
    msg.intx = 2'($urandom);
    msg.address = {($urandom_range(0, 1) != 0) ? 32'($urandom) : 32'h0, 32'($urandom)};
    msg.data = {16'h0, 16'($urandom)};
    return msg;
  endfunction

  function automatic int find_free_slot(int unsigned port);
    int unsigned slots = qps_class_entries(CFG, port, 32'(QPS_CLS_NP));
    int unsigned start = $urandom_range(0, slots - 1);
    for (int unsigned i = 0; i < slots; i++) begin
      int unsigned slot = (start + i) % slots;
      if (!requests[port][slot].valid) return int'(slot);
    end
    return -1;
  endfunction

  function automatic int unsigned np_entry(int unsigned port, int unsigned slot);
    return qps_class_base(CFG, port, 32'(QPS_CLS_NP)) + slot;
  endfunction

  function automatic int unsigned cpl_entry(int unsigned port, int unsigned slot);
    return qps_gen_cpl_base(CFG, port) + slot;
  endfunction

  // Forget everything in flight at a reset
  task automatic clear_model();
    for (int unsigned p = 0; p < NPORTS; p++)
      for (int unsigned s = 0; s < QPS_NP_SLOTS_MAX; s++) requests[p][s].valid = 1'b0;
    for (int unsigned e = 0; e < MSG_ENTRIES; e++) messages[e].valid = 1'b0;
    store_reads.delete();
    message_queue.delete();
    release_queue.delete();
    release_due.delete();
    for (int unsigned r = 0; r < NSRC; r++) read_queue[r].delete();
    for (int unsigned p = 0; p < NPORTS; p++) begin
      ingress_req[p] <= '0;
      egress_req[p]  <= '0;
    end
    config_req  <= '0;
    config_msg  <= '0;
    contain_msg <= '0;
    for (int unsigned r = 0; r < NSRC; r++) begin
      store_rd_req[r] <= '0;
      store_release[r] <= '0;
      rsp_stage[r] <= '0;
      hdr_rd_rsp[r] <= '0;
    end
  endtask

  // Pick a new register setting for IDs and buses
  task automatic new_settings();
    snap <= '0;
    for (int unsigned p = 0; p < NPORTS; p++) begin
      snap[p].sec_bus <= 8'($urandom);
      bridge_bus[p]   <= 8'($urandom);
    end
  endtask

  // Check one enqueue against the owed answers
  task automatic check_enqueue();
    int unsigned entry = enq.token.entry;
    check(enq.token.lines == 0 && !enq.token.shared, "enqueued token lists lines or is shared");
    if (enq.cls == QPS_CLS_CPL) begin
      bit found = 1'b0;
      for (int unsigned p = 0; p < NPORTS; p++) begin
        for (int unsigned s = 0; s < qps_class_entries(CFG, p, 32'(QPS_CLS_NP)); s++) begin
          if (cpl_entry(p, s) == entry) begin
            request_t request = requests[p][s];
            logic [127:0] expected;
            found = 1'b1;
            check(request.valid && request.issued && !request.enqueued, $sformatf(
                  "completion entry %0d enqueued without an open request", entry));
            expected = ref_completion(request);
            check(enq.mask == QPS_MAX_PORTS'(1) << p, $sformatf(
                  "completion for port %0d has mask %b", p, enq.mask));
            check(enq.token.data_credits == QPS_DCRED_W'(request.with_data),
                  "completion data credits");
            check(enq.token.passes_posted == request.passes_posted, "completion passes_posted");
            check(enq.token.relaxed == byte_of(request.hdr, 2) [5] && enq.token.id_based == byte_of(
                  request.hdr, 1) [2], "completion ordering flags");
            check(enq.token.id_hash == qps_id_hash({byte_of(expected, 4), byte_of(expected, 5)}),
                  "completion ID hash");
            requests[p][s].enqueued = 1'b1;
            if (request.origin == 1) begin
              check(cycle - request.offer_cycle <= ANSWER_BOUND, $sformatf(
                    "answer for closed-port entry %0d enqueued %0d cycles after its request",
                    entry, cycle - request.offer_cycle));
              if (cycle - request.offer_cycle > slowest_answer)
                slowest_answer = cycle - request.offer_cycle;
              stale_answers++;
            end else if (cycle - request.offer_cycle > slowest_other) begin
              slowest_other = cycle - request.offer_cycle;
            end
            read_queue[$urandom_range(0, NPORTS-1)].push_back(entry);
            completions++;
          end
        end
      end
      check(found, $sformatf("completion enqueued at entry %0d outside every port", entry));
    end else begin
      check(enq.cls == QPS_CLS_P && enq.mask == QPS_MAX_PORTS'(1), "message not posted upstream");
      check(entry < MSG_ENTRIES && messages[entry].valid, $sformatf(
            "message enqueued at entry %0d not expected", entry));
      if (entry < MSG_ENTRIES) begin
        check(enq.token.data_credits == QPS_DCRED_W'(messages[entry].with_data),
              "message data credits");
        read_queue[0].push_back(entry);
      end
      message_count++;
    end
  endtask

  // Check one answer from the generator store
  task automatic check_store_answer(store_read_t read);
    qps_hdr_entry_t got = store_rd_rsp.hdr;
    check(store_rd_rsp.valid && store_rd_rsp.reader == QPS_SRC_W'(read.reader), $sformatf(
          "store answer for reader %0d missing", read.reader));
    check(
        store_rd_rsp.final_valid && store_rd_rsp.lines.state == QPS_TAIL_GOOD &&
          store_rd_rsp.lines.count == 0,
        "store answer not final and good");
    check(got.lines == 0, "store entry lists lines");
    if (read.entry < MSG_ENTRIES) begin
      message_t msg = messages[read.entry];
      check(got.hdr == msg.hdr, $sformatf("message header %h, expected %h", got.hdr, msg.hdr));
      check(got.inline_valid == msg.with_data && (!msg.with_data || got.inline_dw == msg.data),
            "message inline data");
      check(got.cls == QPS_CLS_P, "message class");
    end else begin
      for (int unsigned p = 0; p < NPORTS; p++) begin
        for (int unsigned s = 0; s < qps_class_entries(CFG, p, 32'(QPS_CLS_NP)); s++) begin
          if (cpl_entry(p, s) == read.entry) begin
            request_t request = requests[p][s];
            logic [127:0] expected = ref_completion(request);
            check(got.hdr == expected, $sformatf(
                  "completion %0d header %h, expected %h (request %h)",
                  read.entry,
                  got.hdr,
                  expected,
                  request.hdr
                  ));
            check(
                got.inline_valid == request.with_data &&
                  (!request.with_data || got.inline_dw == request.data),
                "completion inline data");
            check(got.cls == QPS_CLS_CPL && got.data_credits == QPS_DCRED_W'(request.with_data),
                  "completion class and credits");
            kind_seen[request_group(request)]++;
          end
        end
      end
    end
    release_queue.push_back(read.entry);
    release_due.push_back(cycle + $urandom_range(1, 20));
  endtask

  // Run the traffic
  initial run();

  task automatic run();
    int unsigned phase_reset;
    done = 1'b0;

    // Give the asynchronous reset a falling edge before the first clock edge, whatever the
    // random initial state
    rst_n = 1'b1;
    rst_n_q = 1'b1;
    #1;
    rst_n = 1'b0;
    @(negedge clk);
    void'($urandom(seed * 2 + (NPORTS == 5 ? 0 : 1)));
    done = 1'b0;
    passed = 0;
    failed = 0;
    completions = 0;
    stale_answers = 0;
    slowest_answer = 0;
    slowest_other = 0;
    for (int unsigned p = 0; p < NPORTS; p++) stale_burst[p] = 1'b0;
    message_count = 0;
    for (int unsigned i = 0; i < 8; i++) kind_seen[i] = 0;
    rst_n = 1'b0;
    cycle = 0;
    new_settings();
    clear_model();
    for (int unsigned s = 0; s < NSRC; s++) grant_enable[s] = 1'b1;
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    reset_cycle = 0;
    phase_reset = CYCLES / 2 + $urandom_range(0, 200);
    $display("[%s] traffic for %0d cycles", NAME, CYCLES);

    while (cycle < CYCLES + 3000) begin
      @(negedge clk);
      cycle++;

      // Reset in the middle of traffic, then send in the first cycle after it
      if (cycle == phase_reset) begin
        $display("[%s %0d] reset in mid-traffic", NAME, cycle);
        rst_n <= 1'b0;
        clear_model();
        continue;
      end
      if (cycle > phase_reset && cycle < phase_reset + 3) continue;
      if (cycle == phase_reset + 3) begin
        new_settings();
        rst_n <= 1'b1;
        reset_cycle = cycle;
      end

      // Follow the generator's header reads
      for (int unsigned s = 0; s < NSRC; s++) begin
        hdr_rd_rsp[s] <= rsp_stage[s];
        rsp_stage[s]  <= '0;
        if ($urandom_range(0, 3) == 0) begin
          qps_hdr_rd_rsp_t noise = '0;
          noise.valid   = 1'b1;
          noise.reader  = QPS_SRC_W'($urandom_range(0, NPORTS - 1));
          noise.hdr.hdr = {4{$urandom}};
          rsp_stage[s] <= noise;
        end
      end
      if (hdr_rd_req.valid) begin
        int unsigned s = hdr_rd_req.store;
        int unsigned slot = hdr_rd_req.entry - qps_class_base(CFG, s, 32'(QPS_CLS_NP));
        bit known = s < NPORTS && slot < qps_class_entries(
            CFG, s, 32'(QPS_CLS_NP)
        ) && requests[s][slot].valid && !requests[s][slot].issued;
        check(known, $sformatf(
              "header read of store %0d entry %0d with no request", s, hdr_rd_req.entry));
        if (known && hdr_rd_gnt[s]) begin
          qps_hdr_rd_rsp_t answer = '0;
          answer.valid   = 1'b1;
          answer.reader  = QPS_SRC_W'(GEN);
          answer.hdr.hdr = requests[s][slot].hdr;
          answer.hdr.cls = QPS_CLS_NP;
          rsp_stage[s] <= answer;
          requests[s][slot].issued = 1'b1;
        end
      end
      for (int unsigned s = 0; s < NSRC; s++) grant_enable[s] <= $urandom_range(0, 2) != 0;

      // Take handshakes of the request sources
      for (int unsigned p = 0; p < NPORTS; p++) begin
        ingress_req[p] <= '0;
        if (egress_req[p].valid && egress_ready[p]) egress_req[p] <= '0;
      end
      if (config_req.valid && config_ready) config_req <= '0;
      check(!(config_msg_ready && contain_msg_ready), "two messages taken in one cycle");
      if (config_msg.valid && config_msg_ready) begin
        message_queue.push_back(config_msg);
        config_msg <= '0;
      end
      if (contain_msg.valid && contain_msg_ready) begin
        message_queue.push_back(contain_msg);
        contain_msg <= '0;
      end

      // Messages are written in the order they were taken
      if (enq.valid && enq.cls == QPS_CLS_P && enq.token.entry < MSG_ENTRIES) begin
        check(!messages[enq.token.entry].valid, "message entry reused while in use");
        check(message_queue.size() > 0, "message enqueued before any was taken");
        if (message_queue.size() > 0) begin
          qps_msg_req_t msg = message_queue.pop_front();
          messages[enq.token.entry].valid = 1'b1;
          messages[enq.token.entry].hdr = ref_message(msg);
          messages[enq.token.entry].with_data = msg.kind == QPS_MSG_MSI;
          messages[enq.token.entry].data = msg.data;
        end
      end
      if (enq.valid) check_enqueue();

      // Check answers of the own store
      if (store_reads.size() > 0 && store_reads[0].due == cycle) begin
        check_store_answer(store_reads.pop_front());
      end else begin
        check(!store_rd_rsp.valid, "store answer nobody asked for");
      end

      // Read the own store as the egresses do
      for (int unsigned r = 0; r < NSRC; r++) begin
        if (store_rd_req[r].valid && store_rd_gnt[r]) begin
          store_reads.push_back('{reader: r, entry: store_rd_req[r].entry, due: cycle + 2});
          store_rd_req[r] <= '0;
          void'(read_queue[r].pop_front());
        end else if (!store_rd_req[r].valid && read_queue[r].size() > 0 && $urandom_range(
                0, 2
            ) == 0) begin
          qps_hdr_rd_req_t read = '0;
          read.valid = 1'b1;
          read.store = QPS_SRC_W'(GEN);
          read.entry = QPS_ENTRY_W'(read_queue[r][0]);
          store_rd_req[r] <= read;
        end
        check(!store_rd_gnt[r] || store_rd_req[r].valid, "store grant without a request");
      end

      // Expect the request entry back at its ingress
      if (release_out.valid) begin
        int unsigned p = release_out.store;
        int unsigned slot = release_out.entry - qps_class_base(CFG, p, 32'(QPS_CLS_NP));
        bit known = p < NPORTS && slot < qps_class_entries(
            CFG, p, 32'(QPS_CLS_NP)
        ) && requests[p][slot].valid && requests[p][slot].released;
        check(known, $sformatf("release of store %0d entry %0d not due", p, release_out.entry));
        check(release_out.freed == 0 && !release_out.abandoned, "release states lines or abandon");
        if (known) requests[p][slot].valid = 1'b0;
      end
      for (int unsigned p = 0; p < NPORTS; p++)
      for (int unsigned s = 0; s < QPS_NP_SLOTS_MAX; s++)
      if (requests[p][s].valid && requests[p][s].released)
        check(cycle - requests[p][s].release_cycle < RELEASE_TIMEOUT, $sformatf(
              "request %0d of port %0d not released", s, p));

      // Release entries after a delay, several in one cycle at times
      for (int unsigned r = 0; r < NSRC; r++) store_release[r] <= '0;
      for (int unsigned reader = 0; reader < NPORTS; reader++) begin
        int unsigned  entry;
        qps_release_t handback = '0;
        if (release_queue.size() == 0 || release_due[0] > cycle || $urandom_range(0, 2) == 0)
          continue;
        entry = release_queue.pop_front();
        void'(release_due.pop_front());
        handback.valid = 1'b1;
        handback.store = QPS_SRC_W'(GEN);
        handback.entry = QPS_ENTRY_W'(entry);
        store_release[reader] <= handback;
        if (entry < MSG_ENTRIES) messages[entry].valid = 1'b0;
        else begin
          for (int unsigned p = 0; p < NPORTS; p++)
          for (int unsigned s = 0; s < qps_class_entries(CFG, p, 32'(QPS_CLS_NP)); s++)
          if (cpl_entry(p, s) == entry) begin
            requests[p][s].released = 1'b1;
            requests[p][s].release_cycle = cycle;
          end
        end
      end

      // Offer new requests until the end
      if (cycle < CYCLES) begin
        for (int unsigned p = 0; p < NPORTS; p++) begin
          if ($urandom_range(0, 5) == 0 || cycle == reset_cycle) begin
            int slot = find_free_slot(p);
            if (slot >= 0) begin
              request_t request;
              qps_gen_req_t req = '0;
              request = '{default: 0, status: QPS_CPL_SC};
              request.valid = 1'b1;
              request.origin = 0;
              request.asker = p;
              request.hdr = random_request(1'b0, p == 0);
              request.status = QPS_CPL_UR;
              request.offer_cycle = cycle;
              request.bridge = ref_completer_port(request);
              requests[p][slot] = request;
              req.valid = 1'b1;
              req.src = QPS_PORT_W'(p);
              req.entry = QPS_ENTRY_W'(np_entry(p, slot));
              req.status = QPS_CPL_UR;
              req.bridge = QPS_PORT_W'(request.bridge);
              ingress_req[p] <= req;
            end
          end

          // Requests toward a closed egress port, or stale ones drained at one per cycle after
          // the port has opened again. Either way the generator sees only the recorded status.
          if ($urandom_range(0, 299) == 0) stale_burst[p] = !stale_burst[p];
          if ((!egress_req[p].valid || egress_ready[p]) &&
              (stale_burst[p] || $urandom_range(0, 7) == 0)) begin
            int unsigned source = $urandom_range(0, NPORTS - 1);
            int slot;
            if (source == p) source = (p + 1) % NPORTS;
            slot = find_free_slot(source);
            if (slot >= 0) begin
              request_t request;
              qps_gen_req_t req = '0;
              request = '{default: 0, status: QPS_CPL_SC};
              request.valid = 1'b1;
              request.origin = 1;
              request.asker = p;
              request.bridge = p;
              request.hdr = random_request(1'b0, 1'b0);
              request.status = ($urandom_range(0, 1) != 0) ? QPS_CPL_CA : QPS_CPL_UR;
              request.offer_cycle = cycle;
              requests[source][slot] = request;
              req.valid = 1'b1;
              req.src = QPS_PORT_W'(source);
              req.entry = QPS_ENTRY_W'(np_entry(source, slot));
              req.status = request.status;
              egress_req[p] <= req;
            end
          end
        end

        // Local configuration answers
        if (!config_req.valid && $urandom_range(0, 5) == 0) begin
          int slot = find_free_slot(0);
          if (slot >= 0) begin
            request_t request;
            qps_gen_req_t req = '0;
            request = '{default: 0, status: QPS_CPL_SC};
            request.valid = 1'b1;
            request.origin = 2;
            request.asker = 0;
            request.bridge = $urandom_range(0, NPORTS - 1);
            request.hdr = random_request(1'b1, 1'b1);
            request.status = ($urandom_range(0, 4) == 0) ? QPS_CPL_UR : QPS_CPL_SC;
            request.with_data = request.status == QPS_CPL_SC && !byte_of(request.hdr, 0) [6];
            request.data = $urandom;
            request.passes_posted = byte_of(request.hdr, 0) [6];
            request.offer_cycle = cycle;
            requests[0][slot] = request;
            req.valid = 1'b1;
            req.src = '0;
            req.entry = QPS_ENTRY_W'(np_entry(0, slot));
            req.status = request.status;
            req.with_data = request.with_data;
            req.data = request.data;
            req.passes_posted = request.passes_posted;
            req.bridge = QPS_PORT_W'(request.bridge);
            config_req <= req;
          end
        end

        // Messages from both units
        if (!config_msg.valid && $urandom_range(0, 15) == 0) config_msg <= random_message(1'b1);
        if (!contain_msg.valid && $urandom_range(0, 15) == 0) contain_msg <= random_message(1'b0);
      end
    end

    // Every request must have been answered and handed back
    for (int unsigned p = 0; p < NPORTS; p++)
      for (int unsigned s = 0; s < QPS_NP_SLOTS_MAX; s++)
        check(!requests[p][s].valid, $sformatf("request %0d of port %0d never finished", s, p));
    for (int unsigned e = 0; e < MSG_ENTRIES; e++)
      check(!messages[e].valid, $sformatf("message entry %0d never finished", e));
    check(completions > 1000 && message_count > 100, $sformatf(
          "too little traffic: %0d completions, %0d messages", completions, message_count));
    for (int unsigned i = 0; i < 8; i++)
      check(kind_seen[i] > 0, $sformatf("request group %0d never answered", i));
    $display("[%s] %0d completions and %0d messages checked", NAME, completions, message_count);
    $display("[%s] %0d answers to requests of a closed port, the slowest enqueued after %0d cycles",
             NAME, stale_answers, slowest_answer);
    $display("[%s] slowest UR or configuration completion enqueued after %0d cycles", NAME,
             slowest_other);
    done = 1'b1;
  endtask

endmodule
