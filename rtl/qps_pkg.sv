// Qinling-PSW shared definitions

package qps_pkg;

  // Fixed sizes
  localparam int unsigned QPS_MAX_PORTS = 5;
  localparam int unsigned QPS_MAX_SRC = QPS_MAX_PORTS + 1;
  localparam int unsigned QPS_PORT_W = 3;
  localparam int unsigned QPS_SRC_W = 3;
  localparam int unsigned QPS_ENTRY_W = 7;
  localparam int unsigned QPS_LINES = 1024;
  localparam int unsigned QPS_LINE_W = 10;
  localparam int unsigned QPS_LINE_BITS = 512;
  localparam int unsigned QPS_LINE_BYTES = 64;
  localparam int unsigned QPS_BANKS = 16;
  localparam int unsigned QPS_BANK_W = 4;
  localparam int unsigned QPS_ROWS = 64;
  localparam int unsigned QPS_ROW_W = 6;
  localparam int unsigned QPS_MAX_TLP_LINES = 9;
  localparam int unsigned QPS_LCOUNT_W = 4;
  localparam int unsigned QPS_DCRED_W = 6;
  localparam int unsigned QPS_HDR_BITS = 128;
  localparam int unsigned QPS_ID_HASH_W = 3;
  localparam int unsigned QPS_DWORDS_W = 5;
  localparam int unsigned QPS_SPARE_ENTRIES = 3;
  localparam int unsigned QPS_NP_SLOTS_MAX = 19;
  localparam int unsigned QPS_MAX_PAYLOAD_BYTES = 512;

  // Fixed latencies between units
  localparam int unsigned QPS_ROUTE_LAT = 3;
  localparam int unsigned QPS_HDR_RD_LAT = 2;
  localparam int unsigned QPS_BUF_RD_LAT = 3;
  localparam int unsigned QPS_REG_RD_LAT = 1;

  // Flow-control credits of one direction
  typedef struct packed {
    logic [7:0]  ph;
    logic [7:0]  nph;
    logic [7:0]  cplh;
    logic [11:0] pd;
    logic [11:0] npd;
    logic [11:0] cpld;
  } qps_fc_t;

  typedef struct packed {
    logic ph;
    logic nph;
    logic cplh;
    logic pd;
    logic npd;
    logic cpld;
  } qps_fc_inf_t;

  // Build configuration
  typedef struct packed {
    int unsigned num_down;
    int unsigned down_width;
    int unsigned down_lanes;
    bit          p2p_enable;
    qps_fc_t     up_credits;
    qps_fc_t     down_credits;
    int unsigned data_credit_growth;
    int unsigned bank_reserve;
    int unsigned nullify_reserve_x8;
    int unsigned nullify_reserve_x4;
    int unsigned gen_msg_entries;
    int unsigned rx_gap_limit;
    int unsigned stall_timeout;
    int unsigned log_depth;
  } qps_cfg_t;

  localparam qps_fc_t QPS_FC_X8 = '{
      ph: 8'd32,
      nph: 8'd16,
      cplh: 8'd32,
      pd: 12'd256,
      npd: 12'd16,
      cpld: 12'd256
  };

  // x4 completion data stays at 256 so four drives can meet the upstream
  // throughput target without any help from the shared pool.
  localparam qps_fc_t QPS_FC_X4 = '{
      ph: 8'd16,
      nph: 8'd8,
      cplh: 8'd16,
      pd: 12'd128,
      npd: 12'd8,
      cpld: 12'd256
  };

  localparam qps_cfg_t QPS_CFG_STORAGE = '{
      num_down: 4,
      down_width: 256,
      down_lanes: 4,
      p2p_enable: 1'b0,
      up_credits: QPS_FC_X8,
      down_credits: QPS_FC_X4,
      data_credit_growth: 32,
      bank_reserve: 129,
      nullify_reserve_x8: 31,
      nullify_reserve_x4: 18,
      gen_msg_entries: 8,
      rx_gap_limit: 64,
      stall_timeout: 65536,
      log_depth: 4
  };

  localparam qps_cfg_t QPS_CFG_ACCEL = '{
      num_down: 2,
      down_width: 512,
      down_lanes: 8,
      p2p_enable: 1'b1,
      up_credits: QPS_FC_X8,
      down_credits: QPS_FC_X8,
      data_credit_growth: 32,
      bank_reserve: 129,
      nullify_reserve_x8: 31,
      nullify_reserve_x4: 18,
      gen_msg_entries: 8,
      rx_gap_limit: 64,
      stall_timeout: 65536,
      log_depth: 4
  };

  // Traffic classes
  typedef enum logic [1:0] {
    QPS_CLS_P   = 2'd0,
    QPS_CLS_NP  = 2'd1,
    QPS_CLS_CPL = 2'd2
  } qps_class_e;

  localparam int unsigned QPS_CLASSES = 3;

  // Tail state of a TLP held by an ingress
  typedef enum logic [2:0] {
    QPS_TAIL_OPEN      = 3'd0,
    QPS_TAIL_GOOD      = 3'd1,
    QPS_TAIL_MALFORMED = 3'd2,
    QPS_TAIL_NULLIFIED = 3'd3,
    QPS_TAIL_BAD       = 3'd4
  } qps_tail_e;

  // Drop and log reasons
  typedef enum logic [3:0] {
    QPS_RSN_MALFORMED      = 4'd0,
    QPS_RSN_OVERFLOW       = 4'd1,
    QPS_RSN_UNSUPPORTED    = 4'd2,
    QPS_RSN_UNEXPECTED_CPL = 4'd3,
    QPS_RSN_ACCESS         = 4'd4,
    QPS_RSN_CONTAINED      = 4'd5,
    QPS_RSN_PORT_CLOSED    = 4'd6,
    QPS_RSN_TRUNCATED      = 4'd7,
    QPS_RSN_POISONED       = 4'd8,
    QPS_RSN_ERROR_MSG      = 4'd9
  } qps_reason_e;

  localparam int unsigned QPS_REASONS = 10;

  // Completion status
  typedef enum logic [2:0] {
    QPS_CPL_SC  = 3'b000,
    QPS_CPL_UR  = 3'b001,
    QPS_CPL_CRS = 3'b010,
    QPS_CPL_CA  = 3'b100
  } qps_cpl_status_e;

  // Routing decision
  typedef enum logic [2:0] {
    QPS_TGT_EGRESS  = 3'd0,
    QPS_TGT_CONFIG  = 3'd1,
    QPS_TGT_UR      = 3'd2,
    QPS_TGT_DROP    = 3'd3,
    QPS_TGT_CONSUME = 3'd4
  } qps_target_e;

  // Routing request and response
  typedef struct packed {
    logic                    valid;
    logic [QPS_HDR_BITS-1:0] hdr;
  } qps_route_req_t;

  typedef struct packed {
    logic                     valid;
    qps_target_e              target;
    logic [QPS_MAX_PORTS-1:0] egress_mask;
    logic                     broadcast;
    logic                     convert_type0;
    logic                     intx;
    logic [QPS_PORT_W-1:0]    bridge;
    qps_reason_e              reason;
  } qps_route_rsp_t;

  // Registers of one virtual bridge that the datapath reads
  typedef struct packed {
    logic [7:0]                  pri_bus;
    logic [7:0]                  sec_bus;
    logic [7:0]                  sub_bus;
    logic [11:0]                 mem_base;
    logic [11:0]                 mem_limit;
    logic [43:0]                 pref_base;
    logic [43:0]                 pref_limit;
    logic                        mem_enable;
    logic                        bus_master;
    logic                        serr_enable;
    logic                        ari_forward;
    logic                        ido_req_enable;
    logic                        ido_cpl_enable;
    logic [2:0]                  max_payload;
    logic                        src_valid_enable;
    logic                        p2p_redirect;
    logic [QPS_MAX_PORTS-1:0]    egress_block;
    logic                        contain_cpl_ca;
    logic [23:0]                 stall_timeout;
    logic [QPS_MAX_SRC-1:0][7:0] arb_weight;
  } qps_bridge_snap_t;

  typedef qps_bridge_snap_t [QPS_MAX_PORTS-1:0] qps_snap_t;

  // Order-queue token
  typedef struct packed {
    logic [QPS_ENTRY_W-1:0]   entry;
    logic [QPS_DCRED_W-1:0]   data_credits;
    logic [QPS_LCOUNT_W-1:0]  lines;
    logic                     relaxed;
    logic                     id_based;
    logic                     passes_posted;
    logic                     shared;
    logic                     intx;
    logic [QPS_ID_HASH_W-1:0] id_hash;
    logic                     stale;
    logic                     stale_ca;
  } qps_token_t;

  typedef struct packed {
    logic                     valid;
    logic [QPS_MAX_PORTS-1:0] mask;
    qps_class_e               cls;
    qps_token_t               token;
  } qps_enq_t;

  // Take-back of the newest token of a source and class
  typedef struct packed {
    logic                     valid;
    logic [QPS_MAX_PORTS-1:0] mask;
    qps_class_e               cls;
    logic [QPS_ENTRY_W-1:0]   entry;
  } qps_takeback_req_t;

  typedef struct packed {
    logic valid;
    logic taken;
  } qps_takeback_rsp_t;

  // Live context of the TLP an ingress is receiving
  typedef struct packed {
    logic                                         active;
    logic [QPS_ENTRY_W-1:0]                       entry;
    logic [QPS_LCOUNT_W-1:0]                      count;
    logic [QPS_MAX_TLP_LINES-1:0][QPS_LINE_W-1:0] lines;
    qps_tail_e                                    state;
  } qps_live_t;

  // Header store contents
  typedef struct packed {
    logic [QPS_HDR_BITS-1:0] hdr;
    logic [31:0]             inline_dw;
    logic                    inline_valid;
    qps_class_e              cls;
    logic [QPS_DCRED_W-1:0]  data_credits;
    logic [QPS_LCOUNT_W-1:0] lines;
  } qps_hdr_entry_t;

  typedef struct packed {
    qps_tail_e                                    state;
    logic [QPS_LCOUNT_W-1:0]                      count;
    logic [QPS_MAX_TLP_LINES-1:0][QPS_LINE_W-1:0] lines;
  } qps_line_entry_t;

  // Header store read port
  typedef struct packed {
    logic                   valid;
    logic [QPS_SRC_W-1:0]   store;
    logic [QPS_ENTRY_W-1:0] entry;
  } qps_hdr_rd_req_t;

  typedef struct packed {
    logic                 valid;
    logic [QPS_SRC_W-1:0] reader;
    logic                 final_valid;
    qps_hdr_entry_t       hdr;
    qps_line_entry_t      lines;
  } qps_hdr_rd_rsp_t;

  // Release of an entry by one of its readers
  typedef struct packed {
    logic                    valid;
    logic [QPS_SRC_W-1:0]    store;
    logic [QPS_ENTRY_W-1:0]  entry;
    logic [QPS_LCOUNT_W-1:0] freed;
    logic                    abandoned;
  } qps_release_t;

  // Line store ports
  typedef struct packed {
    logic                     valid;
    logic [QPS_LINE_BITS-1:0] data;
  } qps_line_wr_t;

  typedef struct packed {
    logic                  valid;
    logic [QPS_LINE_W-1:0] line;
  } qps_line_ref_t;

  typedef struct packed {
    logic                     valid;
    logic [QPS_LINE_BITS-1:0] data;
  } qps_line_rd_rsp_t;

  // Shared-pool requests of a credit manager
  typedef struct packed {
    logic       grow;
    logic       shrink;
    qps_class_e cls;
  } qps_pool_req_t;

  // Completion requests to the generator
  typedef struct packed {
    logic                   valid;
    logic [QPS_PORT_W-1:0]  src;
    logic [QPS_ENTRY_W-1:0] entry;
    qps_cpl_status_e        status;
    logic                   with_data;
    logic [31:0]            data;
    logic                   passes_posted;
    logic [QPS_PORT_W-1:0]  bridge;
  } qps_gen_req_t;

  // Messages the switch originates
  typedef enum logic [2:0] {
    QPS_MSG_ERR_COR       = 3'd0,
    QPS_MSG_ERR_NONFATAL  = 3'd1,
    QPS_MSG_ERR_FATAL     = 3'd2,
    QPS_MSG_ASSERT_INTX   = 3'd3,
    QPS_MSG_DEASSERT_INTX = 3'd4,
    QPS_MSG_MSI           = 3'd5
  } qps_msg_kind_e;

  typedef struct packed {
    logic                  valid;
    qps_msg_kind_e         kind;
    logic [QPS_PORT_W-1:0] port;
    logic [1:0]            intx;
    logic [63:0]           address;
    logic [31:0]           data;
  } qps_msg_req_t;

  // INTx wire change taken from an Assert_INTx or Deassert_INTx message
  typedef struct packed {
    logic                  valid;
    logic [QPS_PORT_W-1:0] port;
    logic [1:0]            intx;
    logic                  level;
  } qps_intx_evt_t;

  // Local configuration access
  typedef struct packed {
    logic                   valid;
    logic [QPS_PORT_W-1:0]  src;
    logic [QPS_ENTRY_W-1:0] entry;
    logic [QPS_PORT_W-1:0]  bridge;
    logic                   write;
    logic [9:0]             reg_dw;
    logic [3:0]             byte_enable;
    logic [31:0]            data;
    logic [7:0]             bus;
  } qps_cfg_req_t;

  // Register bus from the configuration unit to the containment unit
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [QPS_PORT_W-1:0] port;
    logic [9:0]            reg_dw;
    logic [3:0]            byte_enable;
    logic [31:0]           data;
  } qps_reg_req_t;

  // Log record of a dropped or poisoned TLP. An ingress that writes the PORT_CLOSED record of a
  // TLP abandoned by a closed egress names that egress in closed_port, because the record
  // belongs to the closed port's log.
  typedef struct packed {
    logic                    valid;
    logic [QPS_PORT_W-1:0]   port;
    qps_reason_e             reason;
    logic [QPS_HDR_BITS-1:0] hdr;
    logic                    closed_valid;
    logic [QPS_PORT_W-1:0]   closed_port;
  } qps_log_rec_t;

  // Receive events of one ingress, for the error kinds and containment triggers. Each bit stands
  // for every TLP of its kind that ends its receive checks in the cycle, whether or not the TLP
  // gets a record, and comes in the cycle its record would enter the log if no record waited.
  typedef struct packed {
    logic poisoned;
    logic poison_drop;
    logic overflow;
    logic malformed;
  } qps_rx_event_t;

  // Status bits of a bridge set by hardware events, the index into status_event
  localparam int unsigned QPS_EV_CORRECTABLE = 0;
  localparam int unsigned QPS_EV_NONFATAL = 1;
  localparam int unsigned QPS_EV_FATAL = 2;
  localparam int unsigned QPS_EV_UNSUPPORTED = 3;
  localparam int unsigned QPS_EV_TARGET_ABORT = 4;
  localparam int unsigned QPS_EV_SYSTEM_ERROR = 5;
  localparam int unsigned QPS_EV_PARITY = 6;
  localparam int unsigned QPS_EV_SEC_TARGET_ABORT = 7;
  localparam int unsigned QPS_EV_SEC_SYSTEM_ERROR = 8;
  localparam int unsigned QPS_EV_SEC_PARITY = 9;
  localparam int unsigned QPS_STATUS_EVENTS = 10;

  // Build geometry
  function automatic int unsigned qps_num_ports(qps_cfg_t cfg);
    return cfg.num_down + 1;
  endfunction

  function automatic int unsigned qps_gen_src(qps_cfg_t cfg);
    return cfg.num_down + 1;
  endfunction

  function automatic int unsigned qps_port_width(qps_cfg_t cfg, int unsigned port);
    return (port == 0) ? 512 : cfg.down_width;
  endfunction

  // Lines an egress of the given beat width buffers before the sop of a TLP
  // The margin covers line reads that wait for their bank, because an egress
  // reads at most one line per cycle and an x8 port sends one line per beat.
  function automatic int unsigned qps_sop_lines(int unsigned width);
    return (width == QPS_LINE_BITS) ? 3 : 2;
  endfunction

  function automatic qps_fc_t qps_port_credits(qps_cfg_t cfg, int unsigned port);
    return (port == 0) ? cfg.up_credits : cfg.down_credits;
  endfunction

  function automatic int unsigned qps_hdr_credits(qps_fc_t fc, int unsigned cls);
    case (cls)
      0: return 32'(fc.ph);
      1: return 32'(fc.nph);
      default: return 32'(fc.cplh);
    endcase
  endfunction

  function automatic int unsigned qps_data_credits(qps_fc_t fc, int unsigned cls);
    case (cls)
      0: return 32'(fc.pd);
      1: return 32'(fc.npd);
      default: return 32'(fc.cpld);
    endcase
  endfunction

  // Header store entries of one ingress class, and where the class starts
  function automatic int unsigned qps_class_entries(qps_cfg_t cfg, int unsigned port,
                                                    int unsigned cls);
    return qps_hdr_credits(qps_port_credits(cfg, port), cls) + QPS_SPARE_ENTRIES;
  endfunction

  function automatic int unsigned qps_class_base(qps_cfg_t cfg, int unsigned port,
                                                 int unsigned cls);
    int unsigned base = 0;
    for (int unsigned c = 0; c < cls; c++) base += qps_class_entries(cfg, port, c);
    return base;
  endfunction

  function automatic int unsigned qps_port_entries(qps_cfg_t cfg, int unsigned port);
    return qps_class_base(cfg, port, QPS_CLASSES);
  endfunction

  // Generator entries: message entries first, then one per NP entry of each requester
  function automatic int unsigned qps_gen_cpl_base(qps_cfg_t cfg, int unsigned port);
    return cfg.gen_msg_entries + port * QPS_NP_SLOTS_MAX;
  endfunction

  function automatic int unsigned qps_gen_entries(qps_cfg_t cfg);
    return qps_gen_cpl_base(cfg, qps_num_ports(cfg));
  endfunction

  // Guaranteed lines of one ingress class
  function automatic int unsigned qps_class_lines(qps_cfg_t cfg, int unsigned port,
                                                  int unsigned cls);
    qps_fc_t fc = qps_port_credits(cfg, port);
    return qps_hdr_credits(fc, cls) + qps_data_credits(fc, cls) / 4;
  endfunction

  function automatic int unsigned qps_guaranteed_lines(qps_cfg_t cfg);
    int unsigned total = 0;
    for (int unsigned p = 0; p < qps_num_ports(cfg); p++)
    for (int unsigned c = 0; c < QPS_CLASSES; c++) total += qps_class_lines(cfg, p, c);
    return total;
  endfunction

  // Lines kept outside the reservations for the nullified TLPs of one ingress
  function automatic int unsigned qps_nullify_reserve(qps_cfg_t cfg, int unsigned port);
    return (qps_port_width(cfg, port) == QPS_LINE_BITS) ? cfg.nullify_reserve_x8 :
        cfg.nullify_reserve_x4;
  endfunction

  function automatic int unsigned qps_pool_lines(qps_cfg_t cfg);
    int unsigned reserve = 0;
    for (int unsigned p = 0; p < qps_num_ports(cfg); p++) reserve += qps_nullify_reserve(cfg, p);
    return QPS_LINES - qps_guaranteed_lines(cfg) - cfg.bank_reserve - reserve;
  endfunction

  // Whether a source port may send to an egress port
  function automatic bit qps_can_reach(qps_cfg_t cfg, int unsigned src, int unsigned dst);
    if (src == dst) return 1'b0;
    if (src == 0 || dst == 0) return 1'b1;
    return cfg.p2p_enable;
  endfunction

  // Token FIFO depth of one path and class; zero where the path does not exist
  function automatic int unsigned qps_path_depth(qps_cfg_t cfg, int unsigned src, int unsigned dst,
                                                 int unsigned cls);
    if (src == qps_gen_src(cfg)) begin
      if (cls == 32'(QPS_CLS_P)) return (dst == 0) ? cfg.gen_msg_entries : 0;
      if (cls == 32'(QPS_CLS_CPL)) return qps_class_entries(cfg, dst, 32'(QPS_CLS_NP));
      return 0;
    end
    if (!qps_can_reach(cfg, src, dst)) return 0;
    return qps_class_entries(cfg, src, cls);
  endfunction

  // Header dword i in specification bit order (byte 0 of the TLP is bits 31:24)
  function automatic logic [31:0] qps_hdr_dw(logic [QPS_HDR_BITS-1:0] hdr, int unsigned i);
    return {hdr[32*i+:8], hdr[32*i+8+:8], hdr[32*i+16+:8], hdr[32*i+24+:8]};
  endfunction

  // Place a dword given in specification bit order into header position i
  function automatic logic [QPS_HDR_BITS-1:0] qps_hdr_set_dw(logic [QPS_HDR_BITS-1:0] hdr,
                                                             int unsigned i, logic [31:0] dw);
    logic [QPS_HDR_BITS-1:0] result = hdr;
    result[32*i+:32] = {dw[7:0], dw[15:8], dw[23:16], dw[31:24]};
    return result;
  endfunction

  // DW0 fields
  function automatic logic [2:0] qps_hdr_fmt(logic [QPS_HDR_BITS-1:0] hdr);
    return qps_hdr_dw(hdr, 0) [31:29];
  endfunction

  function automatic logic [4:0] qps_hdr_type(logic [QPS_HDR_BITS-1:0] hdr);
    return qps_hdr_dw(hdr, 0) [28:24];
  endfunction

  function automatic logic [2:0] qps_hdr_tc(logic [QPS_HDR_BITS-1:0] hdr);
    return qps_hdr_dw(hdr, 0) [22:20];
  endfunction

  function automatic logic qps_hdr_ido(logic [QPS_HDR_BITS-1:0] hdr);
    return qps_hdr_dw(hdr, 0) [18];
  endfunction

  function automatic logic qps_hdr_td(logic [QPS_HDR_BITS-1:0] hdr);
    return qps_hdr_dw(hdr, 0) [15];
  endfunction

  function automatic logic qps_hdr_ep(logic [QPS_HDR_BITS-1:0] hdr);
    return qps_hdr_dw(hdr, 0) [14];
  endfunction

  function automatic logic qps_hdr_ro(logic [QPS_HDR_BITS-1:0] hdr);
    return qps_hdr_dw(hdr, 0) [13];
  endfunction

  function automatic logic [9:0] qps_hdr_length(logic [QPS_HDR_BITS-1:0] hdr);
    return qps_hdr_dw(hdr, 0) [9:0];
  endfunction

  function automatic logic qps_hdr_has_data(logic [QPS_HDR_BITS-1:0] hdr);
    return qps_hdr_fmt(hdr) [1];
  endfunction

  function automatic logic qps_hdr_is_4dw(logic [QPS_HDR_BITS-1:0] hdr);
    return qps_hdr_fmt(hdr) [0];
  endfunction

  // Payload dwords; a Length of 0 means 1024
  function automatic logic [10:0] qps_hdr_payload_dw(logic [QPS_HDR_BITS-1:0] hdr);
    if (!qps_hdr_has_data(hdr)) return 11'd0;
    return (qps_hdr_length(hdr) == 10'd0) ? 11'd1024 : {1'b0, qps_hdr_length(hdr)};
  endfunction

  // Requester ID of a request, completer ID of a completion
  function automatic logic [15:0] qps_hdr_dw1_id(logic [QPS_HDR_BITS-1:0] hdr);
    return qps_hdr_dw(hdr, 1) [31:16];
  endfunction

  // Requester ID of a completion
  function automatic logic [15:0] qps_hdr_cpl_req_id(logic [QPS_HDR_BITS-1:0] hdr);
    return qps_hdr_dw(hdr, 2) [31:16];
  endfunction

  function automatic logic qps_hdr_is_cpl(logic [QPS_HDR_BITS-1:0] hdr);
    return qps_hdr_type(hdr) [4:1] == 4'b0101;
  endfunction

  function automatic logic qps_hdr_is_msg(logic [QPS_HDR_BITS-1:0] hdr);
    return qps_hdr_type(hdr) [4:3] == 2'b10;
  endfunction

  // Class of a TLP from Fmt and Type
  function automatic qps_class_e qps_hdr_class(logic [QPS_HDR_BITS-1:0] hdr);
    logic [4:0] tlp_type = qps_hdr_type(hdr);
    if (qps_hdr_is_cpl(hdr)) return QPS_CLS_CPL;
    if (qps_hdr_is_msg(hdr)) return QPS_CLS_P;
    if (tlp_type == 5'b00000 && qps_hdr_has_data(hdr)) return QPS_CLS_P;
    return QPS_CLS_NP;
  endfunction

  // Data credits of a payload (16 bytes each)
  function automatic logic [QPS_DCRED_W-1:0] qps_payload_credits(logic [10:0] payload_dw);
    logic [10:0] credits = (payload_dw + 11'd3) >> 2;
    return credits[QPS_DCRED_W-1:0];
  endfunction

  // Lines a stored TLP fills: payload then digest, packed from offset 0
  function automatic logic [QPS_LCOUNT_W-1:0] qps_payload_lines(logic [10:0] payload_dw,
                                                                logic digest);
    logic [11:0] stored_dw = {1'b0, payload_dw} + {11'd0, digest && payload_dw != 0};
    logic [11:0] lines = (stored_dw + 12'd15) >> 4;
    return lines[QPS_LCOUNT_W-1:0];
  endfunction

  // Hash of a 16-bit ID for ID-based ordering
  function automatic logic [QPS_ID_HASH_W-1:0] qps_id_hash(logic [15:0] id);
    return id[2:0] ^ id[5:3] ^ id[10:8] ^ id[13:11];
  endfunction

endpackage
