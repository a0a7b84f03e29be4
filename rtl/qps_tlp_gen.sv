// Generator of switch-originated TLPs

module qps_tlp_gen
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter type gen_req_t = qps_gen_req_t,
    parameter type msg_req_t = qps_msg_req_t,
    parameter type enq_t = qps_enq_t,
    parameter type hdr_rd_req_t = qps_hdr_rd_req_t,
    parameter type hdr_rd_rsp_t = qps_hdr_rd_rsp_t,
    parameter type release_t = qps_release_t,
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned NSRC = NPORTS + 1
) (
    input logic clk,
    input logic rst_n,

    // Completion requests
    input  gen_req_t ingress_req [NPORTS],
    input  gen_req_t egress_req  [NPORTS],
    output logic     egress_ready[NPORTS],
    input  gen_req_t config_req,
    output logic     config_ready,

    // Message requests
    input  msg_req_t config_msg,
    output logic     config_msg_ready,
    input  msg_req_t contain_msg,
    output logic     contain_msg_ready,

    // Reading request headers from the ingress stores
    output hdr_rd_req_t hdr_rd_req,
    input  logic        hdr_rd_gnt [NSRC],
    input  hdr_rd_rsp_t hdr_rd_rsp [NSRC],
    output release_t    release_out,

    // Own header store, read by the egresses
    output enq_t        enq,
    input  hdr_rd_req_t store_rd_req [NSRC],
    output logic        store_rd_gnt [NSRC],
    output hdr_rd_rsp_t store_rd_rsp,
    input  release_t    store_release[NSRC],

    // Bus number each bridge captured from its last Type 0 configuration write
    input logic [NPORTS-1:0][7:0] bridge_bus
);

  localparam int unsigned GEN_SRC = qps_gen_src(CFG);
  localparam int unsigned MSG_ENTRIES = CFG.gen_msg_entries;
  localparam int unsigned MSG_W = (MSG_ENTRIES > 1) ? $clog2(MSG_ENTRIES) : 1;
  localparam int unsigned STORE_ENTRIES = qps_gen_entries(CFG);
  localparam int unsigned STORE_AW = $clog2(STORE_ENTRIES);
  localparam int unsigned INTAKES = 2 * NPORTS + 1;
  localparam int unsigned CONFIG_INTAKE = 2 * NPORTS;
  localparam int unsigned READ_QUEUE_DEPTH = 2;
  localparam int unsigned READ_LAT = QPS_HDR_RD_LAT;

  // TLP encodings
  localparam logic [2:0] FMT_3DW = 3'b000;
  localparam logic [2:0] FMT_4DW = 3'b001;
  localparam logic [2:0] FMT_3DW_DATA = 3'b010;
  localparam logic [2:0] FMT_4DW_DATA = 3'b011;
  localparam logic [4:0] TYPE_MEM = 5'b00000;
  localparam logic [4:0] TYPE_MEM_LOCKED = 5'b00001;
  localparam logic [4:0] TYPE_CPL = 5'b01010;
  localparam logic [4:0] TYPE_CPL_LOCKED = 5'b01011;
  localparam logic [4:0] TYPE_FETCH_ADD = 5'b01100;
  localparam logic [4:0] TYPE_SWAP = 5'b01101;
  localparam logic [4:0] TYPE_CAS = 5'b01110;
  localparam logic [4:0] TYPE_MSG_TO_RC = 5'b10000;
  localparam logic [4:0] TYPE_MSG_LOCAL = 5'b10100;
  localparam logic [7:0] CODE_ERR_COR = 8'h30;
  localparam logic [7:0] CODE_ERR_NONFATAL = 8'h31;
  localparam logic [7:0] CODE_ERR_FATAL = 8'h33;
  localparam logic [7:0] CODE_ASSERT_INTA = 8'h20;
  localparam logic [7:0] CODE_DEASSERT_INTA = 8'h24;

  typedef logic [QPS_MAX_PORTS-1:0][QPS_ENTRY_W-1:0] port_entry_table_t;

  typedef enum logic [1:0] {
    ORIGIN_INGRESS = 2'd0,
    ORIGIN_EGRESS  = 2'd1,
    ORIGIN_CONFIG  = 2'd2
  } origin_e;

  // One completion to build
  typedef struct packed {
    origin_e                origin;
    logic [QPS_PORT_W-1:0]  src;
    logic [QPS_ENTRY_W-1:0] entry;
    qps_cpl_status_e        status;
    logic                   with_data;
    logic [31:0]            data;
    logic                   passes_posted;
    logic [QPS_PORT_W-1:0]  bridge;
  } job_t;

  // Entry tables per requester port
  function automatic port_entry_table_t np_base_table(qps_cfg_t cfg);
    port_entry_table_t table_out = '0;
    for (int unsigned p = 0; p < qps_num_ports(cfg); p++) begin
      table_out[p] = QPS_ENTRY_W'(qps_class_base(cfg, p, 32'(QPS_CLS_NP)));
    end
    return table_out;
  endfunction

  function automatic port_entry_table_t cpl_base_table(qps_cfg_t cfg);
    port_entry_table_t table_out = '0;
    for (int unsigned p = 0; p < qps_num_ports(cfg); p++) begin
      table_out[p] = QPS_ENTRY_W'(qps_gen_cpl_base(cfg, p));
    end
    return table_out;
  endfunction

  function automatic port_entry_table_t np_count_table(qps_cfg_t cfg);
    port_entry_table_t table_out = '0;
    for (int unsigned p = 0; p < qps_num_ports(cfg); p++) begin
      table_out[p] = QPS_ENTRY_W'(qps_class_entries(cfg, p, 32'(QPS_CLS_NP)));
    end
    return table_out;
  endfunction

  localparam port_entry_table_t NP_BASE = np_base_table(CFG);
  localparam port_entry_table_t CPL_BASE = cpl_base_table(CFG);
  localparam port_entry_table_t NP_COUNT = np_count_table(CFG);

  // ID of the virtual bridge of a port
  function automatic logic [15:0] bridge_id(logic [7:0] bus, logic [QPS_PORT_W-1:0] port);
    if (port == '0) return {bus, 8'h00};
    return {bus, 5'(port - 1'b1), 3'b000};
  endfunction

  // Byte offset of the first enabled byte
  function automatic logic [1:0] first_offset(logic [3:0] byte_enable);
    casez (byte_enable)
      4'b???1: return 2'd0;
      4'b??10: return 2'd1;
      4'b?100: return 2'd2;
      4'b1000: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  // Disabled bytes above the last enabled byte
  function automatic logic [1:0] last_gap(logic [3:0] byte_enable);
    casez (byte_enable)
      4'b1???: return 2'd0;
      4'b01??: return 2'd1;
      4'b001?: return 2'd2;
      4'b0001: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  // Bytes covered by the byte enables of a one-dword read
  function automatic logic [2:0] single_dw_bytes(logic [3:0] byte_enable);
    casez (byte_enable)
      4'b1??1: return 3'd4;
      4'b01?1: return 3'd3;
      4'b1?10: return 3'd3;
      4'b0011: return 3'd2;
      4'b0110: return 3'd2;
      4'b1100: return 3'd2;
      default: return 3'd1;
    endcase
  endfunction

  // Completion header for a request header
  function automatic logic [QPS_HDR_BITS-1:0] completion_header(
      logic [QPS_HDR_BITS-1:0] request, logic [15:0] completer, qps_cpl_status_e status,
      logic with_data);
    logic [31:0] request_dw1;
    logic [4:0] request_type;
    logic [3:0] first_be;
    logic [3:0] last_be;
    logic [12:0] length_bytes;
    logic [11:0] read_bytes;
    logic [11:0] byte_count;
    logic [6:0] lower_address;
    logic [6:2] address_low;
    logic [31:0] dw0;
    logic [QPS_HDR_BITS-1:0] result;

    request_dw1 = qps_hdr_dw(request, 1);
    request_type = qps_hdr_type(request);
    first_be = request_dw1[3:0];
    last_be = request_dw1[7:4];
    address_low = qps_hdr_is_4dw(request) ? qps_hdr_dw(request, 3) [6:2] :
        qps_hdr_dw(request, 2) [6:2];
    length_bytes = {(qps_hdr_length(request) == '0), qps_hdr_length(request), 2'b00};

    // Size the remaining bytes and the first byte address
    read_bytes = length_bytes[11:0] - 12'(first_offset(first_be)) - 12'(last_gap(last_be));
    if (request_type == TYPE_MEM || request_type == TYPE_MEM_LOCKED) begin
      byte_count = (qps_hdr_length(request) == 10'd1) ? 12'(single_dw_bytes(first_be)) : read_bytes;
      lower_address = {address_low, first_offset(first_be)};
    end else if (request_type == TYPE_CAS) begin
      byte_count = length_bytes[12:1];
      lower_address = '0;
    end else if (request_type == TYPE_FETCH_ADD || request_type == TYPE_SWAP) begin
      byte_count = length_bytes[11:0];
      lower_address = '0;
    end else begin
      byte_count = 12'd4;
      lower_address = '0;
    end

    // Assemble the three dwords
    dw0 = '0;
    dw0[31:29] = with_data ? FMT_3DW_DATA : FMT_3DW;
    dw0[28:24] = (request_type == TYPE_MEM_LOCKED) ? TYPE_CPL_LOCKED : TYPE_CPL;
    dw0[23] = qps_hdr_dw(request, 0) [23];
    dw0[22:20] = qps_hdr_tc(request);
    dw0[19] = qps_hdr_dw(request, 0) [19];
    dw0[18] = qps_hdr_ido(request);
    dw0[13:12] = qps_hdr_dw(request, 0) [13:12];
    dw0[9:0] = with_data ? 10'd1 : 10'd0;
    result = '0;
    result = qps_hdr_set_dw(result, 0, dw0);
    result = qps_hdr_set_dw(result, 1, {completer, status, 1'b0, byte_count});
    result =
        qps_hdr_set_dw(result, 2, {request_dw1[31:16], request_dw1[15:8], 1'b0, lower_address});
    return result;
  endfunction

  // Message or MSI header
  function automatic logic [QPS_HDR_BITS-1:0] message_header(
      qps_msg_kind_e kind, logic [15:0] requester, logic [1:0] intx, logic [63:2] address);
    logic [31:0] dw0;
    logic [7:0] code;
    logic [QPS_HDR_BITS-1:0] result;

    dw0 = '0;
    result = '0;
    case (kind)
      QPS_MSG_ERR_COR: code = CODE_ERR_COR;
      QPS_MSG_ERR_NONFATAL: code = CODE_ERR_NONFATAL;
      QPS_MSG_ERR_FATAL: code = CODE_ERR_FATAL;
      QPS_MSG_ASSERT_INTX: code = CODE_ASSERT_INTA + 8'(intx);
      QPS_MSG_DEASSERT_INTX: code = CODE_DEASSERT_INTA + 8'(intx);
      QPS_MSG_MSI: code = '0;
      default: code = '0;
    endcase

    // Write the MSI with the shortest header that holds its address
    if (kind == QPS_MSG_MSI) begin
      dw0[9:0] = 10'd1;
      if (address[63:32] == '0) begin
        dw0[31:29] = FMT_3DW_DATA;
        result = qps_hdr_set_dw(result, 2, {address[31:2], 2'b00});
      end else begin
        dw0[31:29] = FMT_4DW_DATA;
        result = qps_hdr_set_dw(result, 2, address[63:32]);
        result = qps_hdr_set_dw(result, 3, {address[31:2], 2'b00});
      end
      dw0[28:24] = TYPE_MEM;
      result = qps_hdr_set_dw(result, 1, {requester, 8'h00, 4'b0000, 4'b1111});
    end else begin
      dw0[31:29] = FMT_4DW;
      dw0[28:24] = (kind == QPS_MSG_ASSERT_INTX || kind == QPS_MSG_DEASSERT_INTX) ?
          TYPE_MSG_LOCAL : TYPE_MSG_TO_RC;
      result = qps_hdr_set_dw(result, 1, {requester, 8'h00, code});
    end
    result = qps_hdr_set_dw(result, 0, dw0);
    return result;
  endfunction

  // Intake of completion requests
  gen_req_t                           ingress_head      [  NPORTS];
  logic           [       NPORTS-1:0] ingress_empty;
  logic           [       NPORTS-1:0] ingress_full;
  job_t                               intake_job        [ INTAKES];
  logic           [      INTAKES-1:0] intake_valid;
  logic           [      INTAKES-1:0] intake_grant;
  logic                               intake_take;
  job_t                               intake_selected;

  // Header reads of requests
  job_t                               read_head;
  logic                               read_empty;
  logic                               read_full;
  // Only full matters for the two-entry read queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [              1:0] read_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               read_presented;
  logic                               read_present;
  logic                               read_store_gnt;
  logic                               read_granted;
  logic           [     READ_LAT-1:0] read_pipe_valid;
  job_t                               read_pipe         [READ_LAT];
  // Only the header and the handshake fields of a response are used
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_rd_rsp_t                        read_rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  // Completion build and store write
  logic                               capture_valid;
  job_t                               capture_job;
  logic           [ QPS_HDR_BITS-1:0] capture_hdr;
  logic                               cpl_valid;
  logic           [     STORE_AW-1:0] cpl_entry;
  qps_hdr_entry_t                     cpl_data;
  logic           [   QPS_PORT_W-1:0] cpl_port;
  logic                               cpl_passes_posted;
  logic           [QPS_ID_HASH_W-1:0] cpl_id_hash;
  logic           [     STORE_AW-1:0] capture_cpl_entry;
  logic           [             15:0] capture_completer;
  logic           [             15:0] capture_dw2_id;

  // Messages
  logic           [              1:0] msg_offer;
  logic           [              1:0] msg_grant;
  logic                               msg_take;
  msg_req_t                           msg_selected;
  logic                               msg_valid;
  // The held copy keeps valid only to stay the same type as the request
  /* verilator lint_off UNUSEDSIGNAL */
  msg_req_t                           msg_held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [        MSG_W-1:0] msg_entry;
  logic           [  MSG_ENTRIES-1:0] msg_free;
  logic           [        MSG_W-1:0] msg_alloc;
  logic           [  MSG_ENTRIES-1:0] msg_released;
  logic                               write_msg;
  logic           [ QPS_HDR_BITS-1:0] msg_hdr;
  logic           [             15:0] msg_requester;

  // Own store
  logic                               store_write;
  logic           [     STORE_AW-1:0] store_write_addr;
  qps_hdr_entry_t                     store_write_data;

  // Queue requests of each ingress
  for (genvar p = 0; p < NPORTS; p++) begin : g_ingress
    localparam int unsigned DEPTH = qps_class_entries(CFG, p, 32'(QPS_CLS_NP));
    // Occupancy is not needed because the FIFO holds every NP entry
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(DEPTH+1)-1:0] fifo_count;
    /* verilator lint_on UNUSEDSIGNAL */

    qps_fifo #(
        .data_t(gen_req_t),
        .DEPTH (DEPTH)
    ) u_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .push(ingress_req[p].valid),
        .push_data(ingress_req[p]),
        .pop(intake_take && intake_grant[p]),
        .head(ingress_head[p]),
        .empty(ingress_empty[p]),
        .full(ingress_full[p]),
        .count(fifo_count)
    );

    // Describe the three kinds of requester
    always_comb begin
      intake_job[p] = '0;
      intake_job[p].origin = ORIGIN_INGRESS;
      intake_job[p].src = ingress_head[p].src;
      intake_job[p].entry = ingress_head[p].entry;
      intake_job[p].status = ingress_head[p].status;
      intake_job[p].with_data = ingress_head[p].with_data;
      intake_job[p].data = ingress_head[p].data;
      intake_job[p].passes_posted = ingress_head[p].passes_posted;
      intake_job[p].bridge = ingress_head[p].bridge;
      intake_valid[p] = !ingress_empty[p];

      intake_job[NPORTS+p] = '0;
      intake_job[NPORTS+p].origin = ORIGIN_EGRESS;
      intake_job[NPORTS+p].src = egress_req[p].src;
      intake_job[NPORTS+p].entry = egress_req[p].entry;
      intake_job[NPORTS+p].status = egress_req[p].status;
      intake_job[NPORTS+p].with_data = egress_req[p].with_data;
      intake_job[NPORTS+p].data = egress_req[p].data;
      intake_job[NPORTS+p].passes_posted = egress_req[p].passes_posted;
      intake_job[NPORTS+p].bridge = QPS_PORT_W'(p);
      intake_valid[NPORTS+p] = egress_req[p].valid;
    end

    assign egress_ready[p] = intake_take && intake_grant[NPORTS+p];
  end

  always_comb begin
    intake_job[CONFIG_INTAKE] = '0;
    intake_job[CONFIG_INTAKE].origin = ORIGIN_CONFIG;
    intake_job[CONFIG_INTAKE].src = config_req.src;
    intake_job[CONFIG_INTAKE].entry = config_req.entry;
    intake_job[CONFIG_INTAKE].status = config_req.status;
    intake_job[CONFIG_INTAKE].with_data = config_req.with_data;
    intake_job[CONFIG_INTAKE].data = config_req.data;
    intake_job[CONFIG_INTAKE].passes_posted = config_req.passes_posted;
    intake_job[CONFIG_INTAKE].bridge = config_req.bridge;
    intake_valid[CONFIG_INTAKE] = config_req.valid;
  end

  // Pick one requester per cycle
  qps_rr_arb #(
      .N(INTAKES)
  ) u_intake_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(intake_valid),
      .advance(intake_take),
      .grant(intake_grant)
  );

  assign intake_take  = (intake_valid != '0) && !read_full;
  assign config_ready = intake_take && intake_grant[CONFIG_INTAKE];

  always_comb begin
    intake_selected = '0;
    for (int unsigned i = 0; i < INTAKES; i++) begin
      if (intake_grant[i]) intake_selected = intake_selected | intake_job[i];
    end
  end

  // Queue header reads
  qps_fifo #(
      .data_t(job_t),
      .DEPTH (READ_QUEUE_DEPTH)
  ) u_read_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(intake_take),
      .push_data(intake_selected),
      .pop(read_granted),
      .head(read_head),
      .empty(read_empty),
      .full(read_full),
      .count(read_count)
  );

  // Hold back new reads while a message waits for the store write port,
  // so the completion pipeline drains and leaves the message a free cycle.
  assign read_present = !read_empty && (read_presented || !msg_valid);

  always_comb begin
    read_store_gnt = 1'b0;
    for (int unsigned s = 0; s < NSRC; s++) begin
      if (read_head.src == QPS_SRC_W'(s)) read_store_gnt = hdr_rd_gnt[s];
    end
  end

  assign read_granted = read_present && read_store_gnt;

  always_comb begin
    hdr_rd_req = '0;
    hdr_rd_req.valid = read_present;
    hdr_rd_req.store = read_head.src;
    hdr_rd_req.entry = read_head.entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_presented  <= 1'b0;
      read_pipe_valid <= '0;
    end else begin
      read_presented  <= read_present && !read_granted;
      read_pipe_valid <= {read_pipe_valid[READ_LAT-2:0], read_granted};
    end
  end

  // Track reads in flight
  always_ff @(posedge clk) begin
    read_pipe[0] <= read_head;
    for (int unsigned i = 1; i < READ_LAT; i++) read_pipe[i] <= read_pipe[i-1];
  end

  always_comb begin
    read_rsp = '0;
    for (int unsigned s = 0; s < NSRC; s++) begin
      if (read_pipe[READ_LAT-1].src == QPS_SRC_W'(s)) read_rsp = hdr_rd_rsp[s];
    end
  end

  // Capture the request header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) capture_valid <= 1'b0;
    else capture_valid <= read_pipe_valid[READ_LAT-1];
  end

  always_ff @(posedge clk) begin
    capture_job <= read_pipe[READ_LAT-1];
    capture_hdr <= read_rsp.hdr.hdr;
  end

  // Map the request entry to its completion entry
  always_comb begin
    capture_cpl_entry = '0;
    for (int unsigned p = 0; p < NPORTS; p++) begin
      if (capture_job.src == QPS_PORT_W'(p))
        capture_cpl_entry = STORE_AW'(capture_job.entry - NP_BASE[p] + CPL_BASE[p]);
    end
  end

  // Name the completer. Routing chose the answering bridge when the request was received, and
  // a local configuration access is answered by the ID it was addressed to.
  assign capture_dw2_id = qps_hdr_dw(capture_hdr, 2) [31:16];

  always_comb begin
    capture_completer = bridge_id(bridge_bus[capture_job.bridge], capture_job.bridge);
    if (capture_job.origin == ORIGIN_CONFIG) capture_completer = capture_dw2_id;
  end

  // Build the completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cpl_valid <= 1'b0;
    else cpl_valid <= capture_valid;
  end

  always_ff @(posedge clk) begin
    cpl_entry <= capture_cpl_entry;
    cpl_port <= capture_job.src;
    cpl_passes_posted <= capture_job.passes_posted;
    cpl_id_hash <= qps_id_hash(capture_completer);
    cpl_data.hdr <= completion_header(
        capture_hdr, capture_completer, capture_job.status, capture_job.with_data
    );
    cpl_data.inline_dw <= capture_job.data;
    cpl_data.inline_valid <= capture_job.with_data;
    cpl_data.cls <= QPS_CLS_CPL;
    cpl_data.data_credits <= QPS_DCRED_W'(capture_job.with_data);
    cpl_data.lines <= '0;
  end

  // Accept one message at a time
  assign msg_offer = {contain_msg.valid, config_msg.valid};

  qps_rr_arb #(
      .N(2)
  ) u_msg_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(msg_offer),
      .advance(msg_take),
      .grant(msg_grant)
  );

  assign msg_take = (msg_offer != '0) && !msg_valid && (msg_free != '0);
  assign config_msg_ready = msg_take && msg_grant[0];
  assign contain_msg_ready = msg_take && msg_grant[1];
  assign msg_selected = msg_grant[1] ? contain_msg : config_msg;

  always_comb begin
    msg_alloc = '0;
    for (int i = MSG_ENTRIES - 1; i >= 0; i--) begin
      if (msg_free[i]) msg_alloc = MSG_W'(unsigned'(i));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_valid <= 1'b0;
      msg_free  <= '1;
    end else begin
      if (msg_take) msg_valid <= 1'b1;
      else if (write_msg) msg_valid <= 1'b0;
      msg_free <= (msg_free | msg_released) & ~(msg_take ? (MSG_ENTRIES'(1) << msg_alloc) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (msg_take) begin
      msg_held  <= msg_selected;
      msg_entry <= msg_alloc;
    end
  end

  // INTx messages come from the upstream bridge
  always_comb begin
    if (msg_held.kind == QPS_MSG_ASSERT_INTX || msg_held.kind == QPS_MSG_DEASSERT_INTX)
      msg_requester = bridge_id(bridge_bus[0], '0);
    else msg_requester = bridge_id(bridge_bus[msg_held.port], msg_held.port);
  end

  assign msg_hdr = message_header(
      msg_held.kind, msg_requester, msg_held.intx, msg_held.address[63:2]
  );

  // Write the store and enqueue, completions first
  assign write_msg = msg_valid && !cpl_valid;
  assign store_write = cpl_valid || write_msg;

  always_comb begin
    store_write_addr = cpl_entry;
    store_write_data = cpl_data;
    enq = '0;
    enq.valid = store_write;
    if (cpl_valid) begin
      enq.mask = QPS_MAX_PORTS'(1'b1) << cpl_port;
      enq.cls = QPS_CLS_CPL;
      enq.token.entry = QPS_ENTRY_W'(cpl_entry);
      enq.token.data_credits = cpl_data.data_credits;
      enq.token.relaxed = qps_hdr_ro(cpl_data.hdr);
      enq.token.id_based = qps_hdr_ido(cpl_data.hdr);
      enq.token.passes_posted = cpl_passes_posted;
      enq.token.id_hash = cpl_id_hash;
    end else begin
      store_write_addr = STORE_AW'(msg_entry);
      store_write_data = '0;
      store_write_data.hdr = msg_hdr;
      store_write_data.inline_dw = msg_held.data;
      store_write_data.inline_valid = (msg_held.kind == QPS_MSG_MSI);
      store_write_data.cls = QPS_CLS_P;
      store_write_data.data_credits = QPS_DCRED_W'(msg_held.kind == QPS_MSG_MSI);
      enq.mask = QPS_MAX_PORTS'(1);
      enq.cls = QPS_CLS_P;
      enq.token.entry = QPS_ENTRY_W'(msg_entry);
      enq.token.data_credits = store_write_data.data_credits;
      enq.token.id_hash = qps_id_hash(msg_requester);
    end
  end

  // Own store and releases
  qps_tlp_gen_store #(
      .CFG(CFG),
      .hdr_rd_req_t(hdr_rd_req_t),
      .hdr_rd_rsp_t(hdr_rd_rsp_t),
      .release_t(release_t)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(store_write),
      .write_addr(store_write_addr),
      .write_data(store_write_data),
      .store_rd_req(store_rd_req),
      .store_rd_gnt(store_rd_gnt),
      .store_rd_rsp(store_rd_rsp),
      .store_release(store_release),
      .msg_released(msg_released),
      .release_out(release_out)
  );

`ifndef SYNTHESIS
  for (genvar p = 0; p < NPORTS; p++) begin : g_assert_port
    assert property (@(posedge clk) disable iff (!rst_n) ingress_req[p].valid |-> !ingress_full[p])
    else $error("qps_tlp_gen: request FIFO of ingress %0d overflows", p);

    assert property (@(posedge clk) disable iff (!rst_n)
        ingress_req[p].valid |-> ingress_req[p].src == QPS_PORT_W'(unsigned'(p)))
    else $error("qps_tlp_gen: ingress %0d names another store", p);

    assert property (@(posedge clk) disable iff (!rst_n)
        egress_req[p].valid && !egress_ready[p] |=> egress_req[p].valid)
    else $error("qps_tlp_gen: egress %0d dropped its request before ready", p);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_rd_req.valid && !read_granted |=> hdr_rd_req.valid && $stable(
      hdr_rd_req
  ))
  else $error("qps_tlp_gen: header read changed before its grant");

  assert property (@(posedge clk) disable iff (!rst_n)
      read_pipe_valid[READ_LAT-1] |-> read_rsp.valid &&
      read_rsp.reader == QPS_SRC_W'(GEN_SRC))
  else $error("qps_tlp_gen: request header missing at the read latency");

  assert property (@(posedge clk) disable iff (!rst_n)
      intake_take |-> intake_selected.entry - NP_BASE[intake_selected.src] <
      NP_COUNT[intake_selected.src])
  else $error("qps_tlp_gen: request entry outside the non-posted class");

  assert property (@(posedge clk) disable iff (!rst_n) (msg_released & msg_free) == '0)
  else $error("qps_tlp_gen: release of a free message entry");

  assert property (@(posedge clk) disable iff (!rst_n)
      msg_valid && !write_msg |=> msg_valid && $stable(
      msg_entry
  ))
  else $error("qps_tlp_gen: message lost before its store write");

  assert property (@(posedge clk) disable iff (!rst_n)
      config_req.valid && !config_ready |=> config_req.valid)
  else $error("qps_tlp_gen: configuration request dropped before ready");
`endif

endmodule
