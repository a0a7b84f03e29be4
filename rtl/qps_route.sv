// Routing and access control

module qps_route
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter type route_req_t = qps_route_req_t,
    parameter type route_rsp_t = qps_route_rsp_t,
    localparam int unsigned NPORTS = qps_num_ports(CFG)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  qps_snap_t               snap,
    input  logic       [       7:0] upstream_bus,
    input  logic       [NPORTS-1:0] port_open,
    input  route_req_t              route_req,
    output route_rsp_t              route_rsp,

    // ERR_NONFATAL or ERR_FATAL from a downstream device, with route_rsp
    output logic                    system_error
);

  localparam logic [NPORTS-1:0] DOWN_PORTS = {{(NPORTS - 1) {1'b1}}, 1'b0};
  localparam logic [NPORTS-1:0] UP_PORT = NPORTS'(1);
  localparam logic [NPORTS-1:0] OWN_PORT = NPORTS'(1) << PORT;
  localparam bit FROM_UP = (PORT == 0);

  // Type codes
  localparam logic [4:0] TYPE_MEM = 5'b00000;
  localparam logic [4:0] TYPE_MEM_LOCKED = 5'b00001;
  localparam logic [4:0] TYPE_IO = 5'b00010;
  localparam logic [4:0] TYPE_CFG0 = 5'b00100;
  localparam logic [4:0] TYPE_CFG1 = 5'b00101;
  localparam logic [4:0] TYPE_CPL = 5'b01010;
  localparam logic [4:0] TYPE_CPL_LOCKED = 5'b01011;
  localparam logic [4:0] TYPE_FETCH_ADD = 5'b01100;
  localparam logic [4:0] TYPE_SWAP = 5'b01101;
  localparam logic [4:0] TYPE_CAS = 5'b01110;

  // Message routing and codes
  localparam logic [2:0] MSG_TO_ROOT = 3'b000;
  localparam logic [2:0] MSG_BY_ADDRESS = 3'b001;
  localparam logic [2:0] MSG_BY_ID = 3'b010;
  localparam logic [2:0] MSG_BROADCAST = 3'b011;
  localparam logic [2:0] MSG_LOCAL = 3'b100;
  localparam logic [2:0] MSG_GATHER = 3'b101;
  localparam logic [7:0] CODE_INTX_FIRST = 8'h20;
  localparam logic [7:0] CODE_INTX_LAST = 8'h27;
  localparam logic [7:0] CODE_ERR_COR = 8'h30;
  localparam logic [7:0] CODE_ERR_NONFATAL = 8'h31;
  localparam logic [7:0] CODE_ERR_FATAL = 8'h33;
  localparam logic [7:0] CODE_VENDOR_0 = 8'h7e;

  typedef enum logic [2:0] {
    KIND_MEM,
    KIND_IO_LOCKED,
    KIND_CFG0,
    KIND_CFG1,
    KIND_MSG,
    KIND_CPL,
    KIND_OTHER
  } kind_e;

  // Decoded header and compare results
  typedef struct packed {
    logic              valid;
    kind_e             kind;
    qps_class_e        cls;
    logic              poisoned_write;
    logic [2:0]        msg_route;
    logic              msg_intx;
    logic              msg_error;
    logic              msg_system_error;
    logic              msg_vendor_0;
    logic              device_zero;
    logic              function_zero;
    logic              device_exists;
    logic [4:0]        device;
    logic              id_is_upstream_bridge;
    logic [NPORTS-1:0] mem_hit;
    logic [NPORTS-1:0] pref_upper_above_base;
    logic [NPORTS-1:0] pref_upper_at_base;
    logic [NPORTS-1:0] pref_lower_from_base;
    logic [NPORTS-1:0] pref_upper_below_limit;
    logic [NPORTS-1:0] pref_upper_at_limit;
    logic [NPORTS-1:0] pref_lower_to_limit;
    logic [NPORTS-1:0] bus_in_range;
    logic [NPORTS-1:0] bus_is_secondary;
    logic              source_valid;
    logic [NPORTS-1:0] mem_enable;
    logic [NPORTS-1:0] bus_master;
    logic [NPORTS-1:0] ari_forward;
    logic              serr_enable;
    logic              src_valid_enable;
    logic              p2p_redirect;
    logic [NPORTS-1:0] egress_block;
  } decode_t;

  // Candidate targets of each routing method
  typedef struct packed {
    logic              valid;
    kind_e             kind;
    qps_class_e        cls;
    logic              poisoned_write;
    logic [2:0]        msg_route;
    logic              msg_intx;
    logic              msg_error;
    logic              msg_system_error;
    logic              msg_vendor_0;
    logic              device_zero;
    logic              function_zero;
    logic              device_exists;
    logic [4:0]        device;
    logic              id_is_upstream_bridge;
    logic [NPORTS-1:0] address_target;
    logic              address_own;
    logic              address_upstream;
    logic              upstream_mem_enable;
    logic              upstream_bus_master;
    logic              own_bus_master;
    logic [NPORTS-1:0] id_target;
    logic              id_internal;
    logic              id_upstream_range;
    logic [NPORTS-1:0] cfg_convert_target;
    logic              cfg_convert_allowed;
    logic [NPORTS-1:0] cfg_range_target;
    logic              source_fault;
    logic              serr_enable;
    logic              p2p_redirect;
    logic [NPORTS-1:0] egress_block;
  } candidate_t;

  function automatic logic [NPORTS-1:0] lowest_bit(logic [NPORTS-1:0] value);
    return value & (~value + 1'b1);
  endfunction

  function automatic logic [QPS_PORT_W-1:0] bit_index(logic [NPORTS-1:0] onehot);
    logic [QPS_PORT_W-1:0] index = '0;
    for (int unsigned k = 0; k < NPORTS; k++) begin
      if (onehot[k]) index = index | QPS_PORT_W'(k);
    end
    return index;
  endfunction

  logic [QPS_HDR_BITS-1:0] hdr;
  logic [4:0] tlp_type;
  logic [2:1] tlp_fmt;
  logic [63:20] address;
  logic [7:0] route_bus;
  logic [7:0] source_bus;
  logic [7:0] msg_code;

  decode_t decode_next;
  decode_t decode_data;
  decode_t decode_q;
  logic decode_valid;
  candidate_t candidate_next;
  candidate_t candidate_data;
  candidate_t candidate_q;
  logic candidate_valid;
  route_rsp_t rsp_next;
  route_rsp_t rsp_data;
  logic rsp_valid;

  assign hdr = route_req.hdr;
  assign tlp_type = qps_hdr_type(hdr);
  assign tlp_fmt = qps_hdr_fmt(hdr) [2:1];
  assign route_bus = qps_hdr_dw(hdr, 2) [31:24];
  assign source_bus = qps_hdr_dw1_id(hdr) [15:8];
  assign msg_code = qps_hdr_dw(hdr, 1) [7:0];

  // Pick the address of a 3DW or 4DW header
  always_comb begin
    if (qps_hdr_is_4dw(hdr)) address = {qps_hdr_dw(hdr, 2), qps_hdr_dw(hdr, 3) [31:20]};
    else address = {32'd0, qps_hdr_dw(hdr, 2) [31:20]};
  end

  // Decode the header and compare it with every bridge
  always_comb begin
    decode_next = '0;
    decode_next.valid = route_req.valid;
    decode_next.cls = qps_hdr_class(hdr);
    decode_next.poisoned_write = qps_hdr_ep(hdr) && qps_hdr_has_data(hdr);
    decode_next.msg_route = tlp_type[2:0];
    decode_next.msg_intx = msg_code >= CODE_INTX_FIRST && msg_code <= CODE_INTX_LAST;
    decode_next.msg_error = msg_code == CODE_ERR_COR || msg_code == CODE_ERR_NONFATAL
        || msg_code == CODE_ERR_FATAL;
    decode_next.msg_system_error = !FROM_UP && !tlp_fmt[2] && tlp_type[4:3] == 2'b10
        && tlp_type[2:0] == MSG_TO_ROOT
        && (msg_code == CODE_ERR_NONFATAL || msg_code == CODE_ERR_FATAL);
    decode_next.msg_vendor_0 = msg_code == CODE_VENDOR_0;
    decode_next.device = qps_hdr_dw(hdr, 2) [23:19];
    decode_next.device_zero = decode_next.device == 5'd0;
    decode_next.function_zero = qps_hdr_dw(hdr, 2) [18:16] == 3'd0;
    decode_next.device_exists = 32'(decode_next.device) < NPORTS - 1;
    decode_next.id_is_upstream_bridge = route_bus == upstream_bus
        && decode_next.device_zero && decode_next.function_zero;

    if (tlp_fmt[2]) decode_next.kind = KIND_OTHER;
    else if (tlp_type == TYPE_MEM) decode_next.kind = KIND_MEM;
    else if (tlp_type == TYPE_FETCH_ADD || tlp_type == TYPE_SWAP || tlp_type == TYPE_CAS)
      decode_next.kind = tlp_fmt[1] ? KIND_MEM : KIND_OTHER;
    else if (tlp_type == TYPE_MEM_LOCKED || tlp_type == TYPE_IO) decode_next.kind = KIND_IO_LOCKED;
    else if (tlp_type == TYPE_CFG0) decode_next.kind = KIND_CFG0;
    else if (tlp_type == TYPE_CFG1) decode_next.kind = KIND_CFG1;
    else if (tlp_type == TYPE_CPL || tlp_type == TYPE_CPL_LOCKED) decode_next.kind = KIND_CPL;
    else if (tlp_type[4:3] == 2'b10) decode_next.kind = KIND_MSG;
    else decode_next.kind = KIND_OTHER;

    // Compare the prefetchable window in two halves to keep a 44-bit compare out of one cycle
    for (int unsigned k = 0; k < NPORTS; k++) begin
      decode_next.mem_hit[k] = address[63:32] == 32'd0 && address[31:20] >= snap[k].mem_base
          && address[31:20] <= snap[k].mem_limit;
      decode_next.pref_upper_above_base[k] = address[63:32] > snap[k].pref_base[43:12];
      decode_next.pref_upper_at_base[k] = address[63:32] == snap[k].pref_base[43:12];
      decode_next.pref_lower_from_base[k] = address[31:20] >= snap[k].pref_base[11:0];
      decode_next.pref_upper_below_limit[k] = address[63:32] < snap[k].pref_limit[43:12];
      decode_next.pref_upper_at_limit[k] = address[63:32] == snap[k].pref_limit[43:12];
      decode_next.pref_lower_to_limit[k] = address[31:20] <= snap[k].pref_limit[11:0];
      decode_next.bus_in_range[k] = route_bus >= snap[k].sec_bus && route_bus <= snap[k].sub_bus;
      decode_next.bus_is_secondary[k] = route_bus == snap[k].sec_bus;
      decode_next.mem_enable[k] = snap[k].mem_enable;
      decode_next.bus_master[k] = snap[k].bus_master;
      decode_next.ari_forward[k] = snap[k].ari_forward;
    end

    decode_next.source_valid = source_bus >= snap[PORT].sec_bus && source_bus <= snap[PORT].sub_bus;
    decode_next.serr_enable = snap[PORT].serr_enable;
    decode_next.src_valid_enable = snap[PORT].src_valid_enable;
    decode_next.p2p_redirect = snap[PORT].p2p_redirect;
    decode_next.egress_block = snap[PORT].egress_block[NPORTS-1:0];
  end

  // Resolve the candidate target of each routing method
  always_comb begin
    logic [NPORTS-1:0] down_in_range;
    logic [NPORTS-1:0] window_hit;

    candidate_next = '0;
    candidate_next.valid = decode_q.valid;
    candidate_next.kind = decode_q.kind;
    candidate_next.cls = decode_q.cls;
    candidate_next.poisoned_write = decode_q.poisoned_write;
    candidate_next.msg_route = decode_q.msg_route;
    candidate_next.msg_intx = decode_q.msg_intx;
    candidate_next.msg_error = decode_q.msg_error;
    candidate_next.msg_system_error = decode_q.msg_system_error;
    candidate_next.msg_vendor_0 = decode_q.msg_vendor_0;
    candidate_next.device_zero = decode_q.device_zero;
    candidate_next.function_zero = decode_q.function_zero;
    candidate_next.device_exists = decode_q.device_exists;
    candidate_next.device = decode_q.device;
    candidate_next.id_is_upstream_bridge = decode_q.id_is_upstream_bridge;
    candidate_next.id_internal = decode_q.bus_is_secondary[0];
    candidate_next.serr_enable = decode_q.serr_enable;
    candidate_next.p2p_redirect = decode_q.p2p_redirect;
    candidate_next.egress_block = decode_q.egress_block;

    // Address routing
    window_hit = decode_q.mem_hit
        | ((decode_q.pref_upper_above_base
            | (decode_q.pref_upper_at_base & decode_q.pref_lower_from_base))
           & (decode_q.pref_upper_below_limit
              | (decode_q.pref_upper_at_limit & decode_q.pref_lower_to_limit)));
    candidate_next.address_target =
        lowest_bit(window_hit & decode_q.mem_enable & DOWN_PORTS & ~OWN_PORT);
    candidate_next.address_own = !FROM_UP && window_hit[PORT];
    candidate_next.address_upstream = window_hit[0];
    candidate_next.upstream_mem_enable = decode_q.mem_enable[0];
    candidate_next.upstream_bus_master = decode_q.bus_master[0];
    candidate_next.own_bus_master = decode_q.bus_master[PORT];

    // ID routing
    down_in_range = decode_q.bus_in_range & DOWN_PORTS;
    candidate_next.id_target = lowest_bit(down_in_range & ~OWN_PORT);
    candidate_next.id_upstream_range = decode_q.bus_in_range[0];

    // Configuration forwarding
    candidate_next.cfg_convert_target = lowest_bit(decode_q.bus_is_secondary & DOWN_PORTS);
    candidate_next.cfg_convert_allowed =
        (candidate_next.cfg_convert_target & decode_q.ari_forward) != '0
        || decode_q.device_zero;
    candidate_next.cfg_range_target = lowest_bit(down_in_range & ~decode_q.bus_is_secondary);

    // Source validation
    candidate_next.source_fault = !FROM_UP && decode_q.src_valid_enable && !decode_q.source_valid;
  end

  // Decide the outcome
  always_comb begin
    logic unsupported;
    logic violation;
    logic local_msg;
    logic [NPORTS-1:0] target;
    logic [NPORTS-1:0] peer_request;
    logic [NPORTS-1:0] peer_completion;
    logic address_routed;

    rsp_next = '0;
    rsp_next.valid = candidate_q.valid;
    rsp_next.bridge = QPS_PORT_W'(PORT);
    unsupported = 1'b0;
    violation = 1'b0;
    local_msg = 1'b0;
    target = '0;
    peer_request = '0;
    peer_completion = '0;
    address_routed = candidate_q.kind == KIND_MEM
        || (candidate_q.kind == KIND_MSG && candidate_q.msg_route == MSG_BY_ADDRESS);

    if (candidate_q.source_fault) begin
      violation = 1'b1;

    end else if (address_routed) begin
      if (FROM_UP) begin
        if (!candidate_q.upstream_mem_enable || !candidate_q.address_upstream
            || candidate_q.address_target == '0)
          unsupported = 1'b1;
        else target = candidate_q.address_target;
      end else begin
        if (candidate_q.address_own || !candidate_q.own_bus_master) unsupported = 1'b1;
        else if (candidate_q.address_target != '0) peer_request = candidate_q.address_target;
        else if (candidate_q.address_upstream || !candidate_q.upstream_bus_master)
          unsupported = 1'b1;
        else target = UP_PORT;
      end

    end else begin
      unique case (candidate_q.kind)
        KIND_CFG0: begin
          if (FROM_UP && candidate_q.device_zero && candidate_q.function_zero
              && !candidate_q.poisoned_write) begin
            rsp_next.target = QPS_TGT_CONFIG;
            rsp_next.bridge = '0;
          end else begin
            unsupported = 1'b1;
          end
        end

        KIND_CFG1: begin
          if (!FROM_UP) begin
            unsupported = 1'b1;
          end else if (candidate_q.id_internal) begin
            if (candidate_q.device_exists && candidate_q.function_zero) begin
              rsp_next.bridge = QPS_PORT_W'(candidate_q.device) + 1'b1;
              if (candidate_q.poisoned_write) unsupported = 1'b1;
              else rsp_next.target = QPS_TGT_CONFIG;
            end else begin
              unsupported = 1'b1;
            end
          end else if (candidate_q.cfg_convert_target != '0) begin
            if (candidate_q.cfg_convert_allowed) begin
              target = candidate_q.cfg_convert_target;
              rsp_next.convert_type0 = 1'b1;
            end else begin
              unsupported = 1'b1;
              rsp_next.bridge = bit_index(candidate_q.cfg_convert_target);
            end
          end else if (candidate_q.cfg_range_target != '0) begin
            target = candidate_q.cfg_range_target;
          end else begin
            unsupported = 1'b1;
          end
        end

        KIND_CPL: begin
          if (FROM_UP) begin
            if (candidate_q.id_target != '0) target = candidate_q.id_target;
            else unsupported = 1'b1;
          end else begin
            if (!candidate_q.id_upstream_range) target = UP_PORT;
            else if (candidate_q.id_target != '0) peer_completion = candidate_q.id_target;
            else unsupported = 1'b1;
          end
        end

        KIND_MSG: begin
          unique case (candidate_q.msg_route)
            MSG_TO_ROOT, MSG_GATHER: begin
              if (FROM_UP) unsupported = 1'b1;
              else if (candidate_q.msg_route == MSG_TO_ROOT && candidate_q.msg_error
                       && !candidate_q.serr_enable) begin
                rsp_next.target = QPS_TGT_DROP;
                rsp_next.reason = QPS_RSN_ERROR_MSG;
              end else target = UP_PORT;
            end
            MSG_BY_ID: begin
              if (FROM_UP) begin
                if (candidate_q.id_target != '0) target = candidate_q.id_target;
                else if (candidate_q.id_internal || candidate_q.id_is_upstream_bridge)
                  local_msg = 1'b1;
                else unsupported = 1'b1;
              end else begin
                if (candidate_q.id_internal) local_msg = 1'b1;
                else if (!candidate_q.id_upstream_range) target = UP_PORT;
                else if (candidate_q.id_target != '0) peer_request = candidate_q.id_target;
                else unsupported = 1'b1;
              end
            end
            MSG_BROADCAST: begin
              if (FROM_UP) begin
                rsp_next.broadcast = 1'b1;
                rsp_next.egress_mask = QPS_MAX_PORTS'(port_open & DOWN_PORTS);
                rsp_next.target =
                    ((port_open & DOWN_PORTS) != '0) ? QPS_TGT_EGRESS : QPS_TGT_CONSUME;
              end else begin
                unsupported = 1'b1;
              end
            end
            MSG_LOCAL: local_msg = 1'b1;
            default:   unsupported = 1'b1;
          endcase
        end

        default: unsupported = 1'b1;
      endcase
    end

    // Local messages
    if (local_msg) begin
      if (candidate_q.msg_vendor_0) unsupported = 1'b1;
      else if (candidate_q.msg_intx && !FROM_UP) begin
        target = UP_PORT;
        rsp_next.intx = 1'b1;
      end
      else rsp_next.target = QPS_TGT_CONSUME;
    end

    // Peer-to-peer redirect and egress control
    if (peer_request != '0) begin
      if (candidate_q.p2p_redirect) begin
        if (candidate_q.upstream_bus_master) target = UP_PORT;
        else unsupported = 1'b1;
      end else if (!CFG.p2p_enable || (peer_request & candidate_q.egress_block) != '0) begin
        violation = 1'b1;
      end else begin
        target = peer_request;
      end
    end
    if (peer_completion != '0) begin
      if (CFG.p2p_enable) target = peer_completion;
      else violation = 1'b1;
    end

    // Answer or drop
    if (violation) begin
      rsp_next.reason = QPS_RSN_ACCESS;
      rsp_next.target = (candidate_q.cls == QPS_CLS_NP) ? QPS_TGT_UR : QPS_TGT_DROP;
    end else if (unsupported) begin
      rsp_next.reason = (candidate_q.cls == QPS_CLS_CPL) ? QPS_RSN_UNEXPECTED_CPL
          : QPS_RSN_UNSUPPORTED;
      rsp_next.target = (candidate_q.cls == QPS_CLS_NP) ? QPS_TGT_UR : QPS_TGT_DROP;
    end else if (target != '0) begin
      rsp_next.target = QPS_TGT_EGRESS;
      rsp_next.egress_mask = QPS_MAX_PORTS'(target);
    end

    if (!candidate_q.valid) rsp_next = '0;
  end

  // Pipeline registers, only the valid flags are reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_valid <= 1'b0;
      candidate_valid <= 1'b0;
      rsp_valid <= 1'b0;
      system_error <= 1'b0;
    end else begin
      decode_valid <= decode_next.valid;
      candidate_valid <= candidate_next.valid;
      rsp_valid <= rsp_next.valid;
      system_error <= candidate_q.valid && candidate_q.msg_system_error;
    end
  end

  always_ff @(posedge clk) begin
    decode_data <= decode_next;
    candidate_data <= candidate_next;
    rsp_data <= rsp_next;
  end

  always_comb begin
    decode_q = decode_data;
    decode_q.valid = decode_valid;
    candidate_q = candidate_data;
    candidate_q.valid = candidate_valid;
    route_rsp = rsp_data;
    route_rsp.valid = rsp_valid;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) route_req.valid |-> ##3 route_rsp.valid)
  else $error("qps_route: response missing");
  assert property (@(posedge clk) disable iff (!rst_n)
    route_rsp.valid && route_rsp.target == QPS_TGT_EGRESS |-> route_rsp.egress_mask != '0)
  else $error("qps_route: egress target without a port");
  assert property (@(posedge clk) disable iff (!rst_n)
    route_rsp.valid && !route_rsp.broadcast |-> $onehot0(
      route_rsp.egress_mask
  ))
  else $error("qps_route: several ports for a unicast");
  assert property (@(posedge clk) disable iff (!rst_n)
    route_rsp.valid |-> !route_rsp.egress_mask[PORT])
  else $error("qps_route: TLP routed back to its own port");
  assert property (@(posedge clk) disable iff (!rst_n)
    route_rsp.valid && route_rsp.target == QPS_TGT_UR |-> route_rsp.egress_mask == '0)
  else $error("qps_route: UR with an egress port");
  assert property (@(posedge clk) disable iff (!rst_n) system_error |-> route_rsp.valid && !FROM_UP)
  else $error("qps_route: system error without a routed message");
`endif

endmodule
