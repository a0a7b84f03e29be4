// Ingress port

module qps_ingress
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter type route_req_t = qps_route_req_t,
    parameter type route_rsp_t = qps_route_rsp_t,
    parameter type enq_t = qps_enq_t,
    parameter type takeback_req_t = qps_takeback_req_t,
    parameter type takeback_rsp_t = qps_takeback_rsp_t,
    parameter type live_t = qps_live_t,
    parameter type hdr_rd_req_t = qps_hdr_rd_req_t,
    parameter type hdr_rd_rsp_t = qps_hdr_rd_rsp_t,
    parameter type release_t = qps_release_t,
    parameter type line_wr_t = qps_line_wr_t,
    parameter type line_ref_t = qps_line_ref_t,
    parameter type pool_req_t = qps_pool_req_t,
    parameter type gen_req_t = qps_gen_req_t,
    parameter type cfg_req_t = qps_cfg_req_t,
    parameter type log_rec_t = qps_log_rec_t,
    localparam int unsigned WIDTH = qps_port_width(CFG, PORT),
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned NSRC = NPORTS + 1
) (
    input logic clk,
    input logic rst_n,

    // Receive from the DLL
    input logic                    rx_valid,
    input logic                    rx_sop,
    input logic                    rx_eop,
    input logic                    rx_nullify,
    input logic [       WIDTH-1:0] rx_data,
    input logic [QPS_DWORDS_W-1:0] rx_dwords,
    input logic                    link_up,

    // Credits advertised to the partner
    output logic    fc_valid,
    output qps_fc_t fc_adv,

    // Port state from containment
    input  logic      fc_enable,
    input  logic      contain_drop,
    output logic      quiescent,
    // verilator lint_off UNUSEDSIGNAL
    // Only the Max_Payload_Size of this port's bridge is read here.
    input  qps_snap_t snap,
    // verilator lint_on UNUSEDSIGNAL

    // Routing
    output route_req_t route_req,
    input  route_rsp_t route_rsp,

    // Order queues
    output enq_t          enq,
    output takeback_req_t takeback_req,
    input  takeback_rsp_t takeback_rsp[NPORTS],

    // Live context and header store read port
    output live_t       live,
    input  hdr_rd_req_t hdr_rd_req[NSRC],
    output logic        hdr_rd_gnt[NSRC],
    output hdr_rd_rsp_t hdr_rd_rsp,
    input  release_t    release_in[NSRC],

    // Line store
    output line_wr_t  line_wr,
    input  line_ref_t line_wr_done,
    output line_ref_t line_free,
    output pool_req_t pool_req,
    input  logic      pool_gnt,
    input  logic      pool_low,

    // Requests answered by the switch, and drop records
    output gen_req_t gen_req,
    output cfg_req_t cfg_req,
    output log_rec_t log_rec,

    // Containment triggers enabled on this port
    input logic poison_drop,
    input logic overflow_close,
    input logic malformed_close
);

  localparam int unsigned BEAT_DW = WIDTH / 32;
  localparam int unsigned GAP_W = $clog2(CFG.rx_gap_limit + 1);
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned TOTAL_W = 12;
  localparam int unsigned TLP_DATA_W = 9;
  localparam int unsigned HDR_W = 8;
  localparam int unsigned DATA_W = 12;
  localparam int unsigned RET_HDR_W = 2;
  localparam int unsigned RET_DATA_W = 11;
  localparam int unsigned READER_W = 3;

  typedef struct packed {
    logic                    valid;
    logic                    sop;
    logic                    eop;
    logic                    nullify;
    logic                    cut;
    logic                    length_bad;
    logic [QPS_DWORDS_W-1:0] dwords;
  } beat_t;

  typedef struct packed {
    logic [QPS_HDR_BITS-1:0] hdr;
    qps_class_e              cls;
    logic [TLP_DATA_W-1:0]   credits;
    logic [QPS_LCOUNT_W-1:0] lines;
    logic [31:0]             inline_dw;
    logic                    hdr_4dw;
    logic                    has_data;
    logic                    digest;
    logic                    poisoned;
    logic                    type_bad;
    logic                    malformed;
    logic                    contained;
    logic                    overflow;
    logic [TOTAL_W-1:0]      expect_dw;
  } info_t;

  // Decode helpers
  function automatic logic type_legal(logic [2:0] fmt, logic [4:0] tlp_type);
    if (fmt[2]) return 1'b0;
    if (tlp_type[4:3] == 2'b10) return fmt[0];
    case (tlp_type)
      5'b00000: return 1'b1;
      5'b00001: return !fmt[1];
      5'b00010, 5'b00100, 5'b00101, 5'b01010, 5'b01011: return !fmt[0];
      5'b01100, 5'b01101, 5'b01110: return fmt[1];
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic header_malformed(logic [QPS_HDR_BITS-1:0] hdr, logic [2:0] mps_code);
    logic [4:0] tlp_type;
    logic [10:0] payload_dw;
    logic [10:0] span_dw;
    logic [10:0] max_dw;
    logic [9:0] addr_dw;
    logic [3:0] last_be;
    logic [3:0] first_be;
    logic bad;
    tlp_type = qps_hdr_type(hdr);
    payload_dw = qps_hdr_payload_dw(hdr);
    span_dw = (qps_hdr_length(hdr) == '0) ? 11'd1024 : {1'b0, qps_hdr_length(hdr)};
    case (mps_code)
      3'd0: max_dw = 11'd32;
      3'd1: max_dw = 11'd64;
      default: max_dw = 11'd128;
    endcase
    addr_dw = qps_hdr_is_4dw(hdr) ? qps_hdr_dw(hdr, 3) [11:2] : qps_hdr_dw(hdr, 2) [11:2];
    last_be = qps_hdr_dw(hdr, 1) [7:4];
    first_be = qps_hdr_dw(hdr, 1) [3:0];
    bad = payload_dw > max_dw;

    // Check byte enables of memory requests
    if (tlp_type == 5'b00000 || tlp_type == 5'b00001) begin
      if (span_dw == 11'd1 && last_be != '0) bad = 1'b1;
      if (span_dw != 11'd1 && (first_be == '0 || last_be == '0)) bad = 1'b1;
    end
    case (tlp_type)
      5'b00000, 5'b00001, 5'b01100, 5'b01101, 5'b01110: begin
        if ({1'b0, addr_dw} + span_dw > 11'd1024) bad = 1'b1;
      end
      default: ;
    endcase
    case (tlp_type)
      5'b00010, 5'b00100, 5'b00101: begin
        if (span_dw != 11'd1 || qps_hdr_tc(hdr) != '0 || last_be != '0) bad = 1'b1;
      end
      5'b01100, 5'b01101: begin
        if (payload_dw != 11'd1 && payload_dw != 11'd2) bad = 1'b1;
        if (payload_dw == 11'd2 && addr_dw[0]) bad = 1'b1;
      end
      5'b01110: begin
        if (payload_dw != 11'd2 && payload_dw != 11'd4 && payload_dw != 11'd8) bad = 1'b1;
        if (payload_dw == 11'd4 && addr_dw[0]) bad = 1'b1;
        if (payload_dw == 11'd8 && addr_dw[1:0] != '0) bad = 1'b1;
      end
      default: ;
    endcase
    return bad;
  endfunction

  // Credit manager outputs used by the receive checks
  logic [QPS_CLASSES-1:0][HDR_W-1:0] hdr_alloc;
  logic [QPS_CLASSES-1:0][DATA_W-1:0] data_alloc;
  logic [QPS_CLASSES-1:0][HDR_W-1:0] hdr_in_use;
  logic store_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) store_ready <= 1'b0;
    else store_ready <= 1'b1;
  end

  // Take beats, end TLPs that stall or are cut off
  logic in_tlp;
  logic discard;
  logic [GAP_W-1:0] gap;
  logic [INDEX_W-1:0] index;
  logic accept;
  logic take;
  beat_t s0;
  logic s0_contained;
  logic [INDEX_W-1:0] s0_index;
  logic closing;

  // A TLP already open keeps its beats after fc_valid falls, because its outcome depends on how
  // it ends. Only a sop needs fc_valid.
  always_comb begin
    accept = rx_valid && fc_valid;
    take = rx_valid && (fc_valid || in_tlp || discard);
    s0 = '0;
    s0.dwords = rx_dwords;
    s0_contained = contain_drop || closing;
    s0_index = rx_sop ? '0 : index;
    if (accept && rx_sop) begin
      s0.valid = 1'b1;
      s0.sop = 1'b1;
      s0.eop = rx_eop;
      s0.nullify = rx_eop && rx_nullify;
    end else if (in_tlp) begin
      if (!link_up) begin
        s0.valid = 1'b1;
        s0.eop = 1'b1;
        s0.nullify = 1'b1;
        s0.dwords = '0;
      end else if (take) begin
        s0.valid = 1'b1;
        s0.eop = rx_eop;
        s0.nullify = rx_eop && rx_nullify;
        if (!rx_eop) s0.dwords = QPS_DWORDS_W'(BEAT_DW);
      end else if (32'(gap) == CFG.rx_gap_limit) begin
        s0.valid = 1'b1;
        s0.eop = 1'b1;
        s0.cut = 1'b1;
        s0.dwords = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_tlp <= 1'b0;
      discard <= 1'b0;
      gap <= '0;
      index <= '0;
    end else begin
      if (s0.valid) begin
        in_tlp <= !s0.eop;
        discard <= s0.eop && !(take && rx_eop);
        gap <= '0;
        if (index != '1 || s0.sop) index <= s0_index + 1'b1;
      end else if (in_tlp) begin
        gap <= gap + 1'b1;
      end else if (take && discard && rx_eop) begin
        discard <= 1'b0;
      end
    end
  end

  // Stage 1: receive register
  beat_t s1;
  logic s1_contained;
  logic [INDEX_W-1:0] s1_index;
  logic [WIDTH-1:0] s1_data;
  logic [WIDTH-1:0] s2_data;
  logic [WIDTH-1:0] s3_data;
  logic [WIDTH-1:0] s4_data;
  logic [WIDTH-1:0] s5_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1 <= '0;
      s1_contained <= 1'b0;
      s1_index <= '0;
    end else begin
      s1 <= s0;
      s1_contained <= s0_contained;
      s1_index <= s0_index;
    end
  end

  // Stage 2: header decode
  info_t decode;
  logic [TOTAL_W-1:0] decode_dw;

  always_comb begin
    logic [QPS_HDR_BITS-1:0] hdr;
    logic [10:0] payload_dw;
    hdr = s1_data[QPS_HDR_BITS-1:0];
    if (!qps_hdr_is_4dw(hdr)) hdr[127:96] = '0;
    if (s1.eop) begin
      for (int unsigned i = 0; i < 4; i++) if (QPS_DWORDS_W'(i) >= s1.dwords) hdr[32*i+:32] = '0;
    end
    payload_dw = qps_hdr_payload_dw(hdr);
    decode.hdr = hdr;
    decode.cls = qps_hdr_class(hdr);
    decode.credits = TLP_DATA_W'((payload_dw + 11'd3) >> 2);
    decode.lines = qps_payload_lines(payload_dw, qps_hdr_td(hdr));
    decode.inline_dw = qps_hdr_is_4dw(hdr) ? s1_data[128+:32] : s1_data[96+:32];
    decode.hdr_4dw = qps_hdr_is_4dw(hdr);
    decode.has_data = qps_hdr_has_data(hdr);
    decode.digest = qps_hdr_td(hdr);
    decode.poisoned = qps_hdr_ep(hdr) && qps_hdr_has_data(hdr);
    decode.type_bad = !type_legal(qps_hdr_fmt(hdr), qps_hdr_type(hdr));
    decode.malformed = header_malformed(hdr, snap[PORT].max_payload);
    decode.contained = s1_contained || closing;
    decode.overflow = 1'b0;
    decode.expect_dw = (qps_hdr_is_4dw(hdr) ? TOTAL_W'(4) : TOTAL_W'(3)) + TOTAL_W'(payload_dw) +
        TOTAL_W'(qps_hdr_td(hdr));
    decode_dw = TOTAL_W'(s1_index) * TOTAL_W'(BEAT_DW) + TOTAL_W'(s1.dwords);
  end

  beat_t s2;
  info_t info2;
  logic [TOTAL_W-1:0] s2_dw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2 <= '0;
      s2_dw <= '0;
    end else begin
      s2 <= s1;
      s2_dw <= decode_dw;
    end
  end

  // Header copies, loaded at sop and read only with a valid beat
  always_ff @(posedge clk) begin
    if (s1.valid && s1.sop) info2 <= decode;
  end

  // Routing request
  always_comb begin
    route_req = '0;
    route_req.valid = s2.valid && s2.sop;
    route_req.hdr = info2.hdr;
  end

  // Stage 3: credit check and count
  beat_t s3;
  info_t info3;
  logic [TOTAL_W-1:0] s3_dw;
  qps_class_e cur3_cls;
  logic [TLP_DATA_W-1:0] cur3_credits;
  logic [TOTAL_W-1:0] cur3_expect;
  qps_class_e sel_cls;
  logic [TLP_DATA_W-1:0] sel_credits;
  logic [TOTAL_W-1:0] sel_expect;
  logic [QPS_CLASSES-1:0][HDR_W-1:0] hdr_recv;
  logic [QPS_CLASSES-1:0][DATA_W-1:0] data_recv;
  logic over3;
  logic count3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3 <= '0;
      s3_dw <= '0;
    end else begin
      s3 <= s2;
      s3_dw <= s2_dw;
    end
  end

  always_ff @(posedge clk) begin
    if (s2.valid && s2.sop) begin
      info3 <= info2;
      info3.contained <= info2.contained || closing;
    end
  end

  always_comb begin
    logic [ HDR_W-1:0] hdr_left;
    logic [DATA_W-1:0] data_left;
    sel_cls = s3.sop ? info3.cls : cur3_cls;
    sel_credits = s3.sop ? info3.credits : cur3_credits;
    sel_expect = s3.sop ? info3.expect_dw : cur3_expect;
    hdr_left = hdr_alloc[sel_cls] - hdr_recv[sel_cls] - HDR_W'(1);
    data_left = data_alloc[sel_cls] - data_recv[sel_cls] - DATA_W'(sel_credits);
    over3 = hdr_left[HDR_W-1] || data_left[DATA_W-1];
    count3 = s3.valid && s3.eop && !s3.nullify;
  end

  beat_t s4;
  info_t info4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4 <= '0;
      cur3_cls <= QPS_CLS_P;
      cur3_credits <= '0;
      cur3_expect <= '0;
      hdr_recv <= '0;
      data_recv <= '0;
    end else begin
      s4 <= s3;
      s4.length_bad <= s3.eop && !s3.cut && !s3.nullify && s3_dw != sel_expect;
      if (s3.valid && s3.sop) begin
        cur3_cls <= info3.cls;
        cur3_credits <= info3.credits;
        cur3_expect <= info3.expect_dw;
      end
      for (int unsigned c = 0; c < QPS_CLASSES; c++) begin
        if (!fc_valid) begin
          hdr_recv[c]  <= '0;
          data_recv[c] <= '0;
        end else if (count3 && sel_cls == qps_class_e'(c)) begin
          hdr_recv[c]  <= hdr_recv[c] + 1'b1;
          data_recv[c] <= data_recv[c] + DATA_W'(sel_credits);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s3.valid && s3.sop) begin
      info4 <= info3;
      info4.overflow <= over3;
      info4.contained <= info3.contained || closing;
    end
  end

  // Stage 5: routing result, store, pack and tail
  beat_t s5;
  info_t info5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s5 <= '0;
    else s5 <= s4;
  end

  always_ff @(posedge clk) begin
    if (s4.valid && s4.sop) begin
      info5 <= info4;
      info5.contained <= info4.contained || closing;
    end
  end

  // Carry beat data beside the stage valids
  // Data flops have no reset; every reader qualifies them with the stage valid.
  always_ff @(posedge clk) begin
    if (s0.valid) s1_data <= rx_data;
    if (s1.valid) s2_data <= s1_data;
    if (s2.valid) s3_data <= s2_data;
    if (s3.valid) s4_data <= s3_data;
    if (s4.valid) s5_data <= s4_data;
  end

  typedef struct packed {
    logic        stored;
    logic        packs;
    logic        consume;
    logic        poison;
    qps_reason_e reason;
    info_t       info;
  } tlp_t;

  logic alloc_ok;
  logic [QPS_ENTRY_W-1:0] alloc_entry;
  tlp_t fresh;
  tlp_t cur5;
  tlp_t tlp5;
  logic route_forward;
  logic [QPS_MAX_PORTS-1:0] route_mask;

  // Drop a poisoned memory write while the port's poisoned trigger is armed
  logic poison_hit;
  logic contained5;

  assign poison_hit = PORT != 0 && poison_drop && info5.poisoned
      && qps_hdr_type(info5.hdr) == 5'b00000;
  assign contained5 = info5.contained || closing;

  // Align containment with stage 5. A TLP present in stage 5 while contain_late is high had a
  // beat in stage 0, or was open there, in the cycle after the trigger.
  logic [3:0] contain_delay;
  logic contain_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) contain_delay <= '0;
    else contain_delay <= {contain_delay[2:0], contain_drop};
  end

  assign contain_late = contain_delay[3];

  // Find a nullified eop already in the pipeline behind the sop in stage 5
  logic nullify_ahead;

  always_comb begin
    logic found;
    found = s5.eop;
    nullify_ahead = s5.eop && s5.nullify;
    if (!found && s4.valid && s4.eop) begin
      found = 1'b1;
      nullify_ahead = s4.nullify;
    end
    if (!found && s3.valid && s3.eop) begin
      found = 1'b1;
      nullify_ahead = s3.nullify;
    end
    if (!found && s2.valid && s2.eop) begin
      found = 1'b1;
      nullify_ahead = s2.nullify;
    end
    if (!found && s1.valid && s1.eop) nullify_ahead = s1.nullify;
  end

  // Store nothing for a TLP already known to be dropped or nullified, so it takes no entry
  always_comb begin
    logic early_drop;
    route_forward = route_rsp.target == QPS_TGT_EGRESS && route_rsp.egress_mask != '0;
    route_mask = route_rsp.egress_mask;
    fresh = '0;
    fresh.info = info5;
    fresh.info.contained = contained5;
    early_drop = contained5 || info5.type_bad || info5.malformed || info5.overflow || poison_hit
        || contain_late;
    fresh.poison = poison_hit;
    fresh.reason = QPS_RSN_OVERFLOW;
    if (route_rsp.target == QPS_TGT_DROP) fresh.reason = route_rsp.reason;
    if (!early_drop && !nullify_ahead) begin
      if (route_forward || route_rsp.target == QPS_TGT_UR
          || route_rsp.target == QPS_TGT_CONFIG) begin
        fresh.stored = alloc_ok;
        fresh.packs  = alloc_ok && route_forward && info5.has_data;
      end else if (route_rsp.target != QPS_TGT_DROP) begin
        fresh.consume = 1'b1;
      end
    end
    tlp5 = s5.sop ? fresh : cur5;
  end

  // Track the TLP open in stage 5 and whether containment caught it in flight
  logic open5;
  logic caught5;
  logic caught_now;
  logic detach;

  always_comb begin
    caught_now = contain_late || (!s5.sop && caught5);
    detach = open5 && cur5.stored && contain_late && !(s5.valid && s5.eop);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open5   <= 1'b0;
      caught5 <= 1'b0;
    end else if (s5.valid && s5.eop) begin
      open5   <= 1'b0;
      caught5 <= 1'b0;
    end else if (s5.valid && s5.sop) begin
      open5   <= 1'b1;
      caught5 <= caught_now;
    end else if (open5) begin
      caught5 <= caught_now;
    end
  end

  logic push;
  logic [QPS_HDR_BITS-1:0] stored_hdr;
  qps_token_t push_token;
  logic cfg_write;

  always_comb begin
    push = s5.valid && s5.sop && fresh.stored;
    stored_hdr = info5.hdr;
    if (route_rsp.convert_type0) stored_hdr[0] = 1'b0;
    cfg_write = info5.has_data && (qps_hdr_type(info5.hdr) == 5'b00010 || qps_hdr_type(info5.hdr) ==
                                   5'b00100 || qps_hdr_type(info5.hdr) == 5'b00101);
    push_token = '0;
    push_token.data_credits = info5.credits[QPS_DCRED_W-1:0];
    push_token.lines = fresh.packs ? info5.lines : '0;
    push_token.relaxed = qps_hdr_ro(info5.hdr);
    push_token.id_based = qps_hdr_ido(info5.hdr) && ((info5.cls == QPS_CLS_CPL) ?
        snap[PORT].ido_cpl_enable : snap[PORT].ido_req_enable);
    // Mark every broadcast shared, so a closing egress discards it without a record
    push_token.shared = (route_mask & (route_mask - 1'b1)) != '0 || route_rsp.broadcast;
    push_token.intx = route_rsp.intx;
    push_token.id_hash = qps_id_hash(qps_hdr_dw1_id(info5.hdr));
  end

  // Pack payload into lines
  logic [QPS_LCOUNT_W-1:0] tail_lines;
  logic pack_empty;

  qps_ingress_pack #(
      .CFG(CFG),
      .PORT(PORT),
      .line_wr_t(line_wr_t)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(s5.valid),
      .beat_sop(s5.sop),
      .beat_eop(s5.eop),
      .beat_data(s5_data),
      .beat_dwords(s5.dwords),
      .start(fresh.packs),
      .stop(detach),
      .hdr_4dw(info5.hdr_4dw),
      .max_lines(info5.lines),
      .tail_lines(tail_lines),
      .line_wr(line_wr),
      .empty(pack_empty)
  );

  // Decide the receive outcome at the tail by the first rule that applies
  logic verdict_drop;
  qps_reason_e verdict_reason;

  always_comb begin
    verdict_drop   = 1'b1;
    verdict_reason = QPS_RSN_MALFORMED;
    if (tlp5.info.contained) verdict_reason = QPS_RSN_CONTAINED;
    else if (s5.cut) verdict_reason = QPS_RSN_TRUNCATED;
    else if (tlp5.info.type_bad) verdict_reason = QPS_RSN_MALFORMED;
    else if (tlp5.info.overflow) verdict_reason = QPS_RSN_OVERFLOW;
    else if (s5.length_bad || tlp5.info.malformed) verdict_reason = QPS_RSN_MALFORMED;
    else if (caught_now) verdict_reason = QPS_RSN_CONTAINED;
    else if (tlp5.poison) verdict_reason = QPS_RSN_POISONED;
    else verdict_drop = 1'b0;
  end

  // Tail decisions. A TLP caught in flight ends its stored copy at once as nullified, so that
  // every egress drops it and the store returns no credits. It then runs on unstored, and its
  // real tail returns the credits and writes the record.
  logic tail_stored;
  qps_tail_e tail_state;
  logic tail_record;
  qps_reason_e tail_reason;
  logic [QPS_CLASSES-1:0][RET_HDR_W-1:0] drop_hdr;
  logic [QPS_CLASSES-1:0][RET_DATA_W-1:0] drop_data;

  always_comb begin
    tail_stored = (s5.valid && s5.eop && tlp5.stored) || detach;
    tail_state  = QPS_TAIL_GOOD;
    if (detach || s5.nullify) tail_state = QPS_TAIL_NULLIFIED;
    else if (verdict_drop && verdict_reason == QPS_RSN_MALFORMED) tail_state = QPS_TAIL_MALFORMED;
    else if (verdict_drop) tail_state = QPS_TAIL_BAD;

    tail_record = 1'b0;
    tail_reason = verdict_reason;
    drop_hdr = '0;
    drop_data = '0;
    if (s5.valid && s5.eop && !s5.nullify) begin
      if (tlp5.stored) begin
        if (verdict_drop) begin
          tail_record = 1'b1;
        end else if (tlp5.info.poisoned) begin
          tail_record = 1'b1;
          tail_reason = QPS_RSN_POISONED;
        end
      end else begin
        drop_hdr[tlp5.info.cls] = RET_HDR_W'(1);
        drop_data[tlp5.info.cls] = RET_DATA_W'(tlp5.info.credits);
        tail_record = 1'b1;
        if (!verdict_drop) begin
          if (tlp5.consume) tail_record = 1'b0;
          else tail_reason = tlp5.reason;
        end
      end
    end
  end

  // Close the port from an enabled trigger at the tail until containment takes over
  logic trigger_tail;
  logic [1:0] closing_wait;

  always_comb begin
    trigger_tail = 1'b0;
    if (PORT != 0 && tail_record) begin
      case (tail_reason)
        QPS_RSN_MALFORMED, QPS_RSN_TRUNCATED: trigger_tail = malformed_close;
        QPS_RSN_OVERFLOW: trigger_tail = overflow_close;
        QPS_RSN_POISONED:
        trigger_tail = poison_drop && qps_hdr_type(tlp5.info.hdr) == 5'b00000
            && qps_hdr_has_data(tlp5.info.hdr);
        default: ;
      endcase
    end
  end

  // Give up when contain_drop does not follow, which only a write to the trigger enables in
  // the trigger cycle can cause. Otherwise the port would drop everything while it stays open.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing <= 1'b0;
      closing_wait <= '0;
    end else if (trigger_tail && !contain_drop) begin
      closing <= 1'b1;
      closing_wait <= '0;
    end else if (closing) begin
      closing_wait <= closing_wait + 1'b1;
      if (contain_drop || closing_wait == '1) closing <= 1'b0;
    end
  end

  // Stage 6: header RAM write
  logic hdr_wr_valid;
  logic [QPS_ENTRY_W-1:0] hdr_wr_entry;
  qps_hdr_entry_t hdr_wr_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hdr_wr_valid <= 1'b0;
    else hdr_wr_valid <= push;
  end

  // Keep the TLP in progress and the header RAM write data
  always_ff @(posedge clk) begin
    if (s5.valid && s5.sop) cur5 <= fresh;
    else if (detach) begin
      cur5.stored <= 1'b0;
      cur5.packs  <= 1'b0;
    end
    if (push) begin
      hdr_wr_entry <= alloc_entry;
      hdr_wr_data.hdr <= stored_hdr;
      hdr_wr_data.inline_dw <= info5.inline_dw;
      hdr_wr_data.inline_valid <= info5.has_data ? route_rsp.target == QPS_TGT_CONFIG
          : info5.digest;
      hdr_wr_data.cls <= info5.cls;
      hdr_wr_data.data_credits <= info5.credits[QPS_DCRED_W-1:0];
      hdr_wr_data.lines <= fresh.packs ? info5.lines : '0;
    end
  end

  // Tail tracking, enqueue and live context
  logic readers_set;
  logic [QPS_ENTRY_W-1:0] readers_entry;
  logic [READER_W-1:0] readers_count;
  logic final_valid;
  logic [QPS_ENTRY_W-1:0] final_entry;
  qps_line_entry_t final_data;
  logic takeback_hold;
  logic [QPS_ENTRY_W-1:0] takeback_entry;
  logic [READER_W-1:0] takeback_taken;
  logic track_empty;

  qps_ingress_track #(
      .CFG(CFG),
      .PORT(PORT),
      .enq_t(enq_t),
      .takeback_req_t(takeback_req_t),
      .takeback_rsp_t(takeback_rsp_t),
      .live_t(live_t),
      .line_ref_t(line_ref_t),
      .gen_req_t(gen_req_t),
      .cfg_req_t(cfg_req_t)
  ) u_track (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push),
      .push_entry(alloc_entry),
      .push_cls(info5.cls),
      .push_target(route_rsp.target),
      .push_mask(route_mask),
      .push_token(push_token),
      .push_packs(fresh.packs),
      .push_bridge(route_rsp.bridge),
      .push_write(cfg_write),
      .push_answer_ur(route_rsp.target == QPS_TGT_CONFIG && info5.poisoned),
      .push_reg_dw({qps_hdr_dw(info5.hdr, 2) [11:8], qps_hdr_dw(info5.hdr, 2) [7:2]}),
      .push_byte_enable(qps_hdr_dw(info5.hdr, 1) [3:0]),
      .push_data(info5.inline_dw),
      .push_bus(qps_hdr_dw(info5.hdr, 2) [31:24]),
      .push_abort(route_rsp.target == QPS_TGT_UR && route_rsp.reason == QPS_RSN_ACCESS),
      .tail_valid(tail_stored),
      .tail_state(tail_state),
      .tail_lines(tlp5.packs ? tail_lines : '0),
      .line_wr_done(line_wr_done),
      .enq(enq),
      .takeback_req(takeback_req),
      .takeback_rsp(takeback_rsp),
      .live(live),
      .readers_set(readers_set),
      .readers_entry(readers_entry),
      .readers_count(readers_count),
      .final_valid(final_valid),
      .final_entry(final_entry),
      .final_data(final_data),
      .takeback_hold(takeback_hold),
      .takeback_entry(takeback_entry),
      .takeback_taken(takeback_taken),
      .gen_req(gen_req),
      .cfg_req(cfg_req),
      .empty(track_empty)
  );

  // Header store
  logic [QPS_CLASSES-1:0][RET_HDR_W-1:0] store_hdr;
  logic [QPS_CLASSES-1:0][RET_DATA_W-1:0] store_data;
  logic closed_valid;
  logic [QPS_PORT_W-1:0] closed_port;
  logic [QPS_HDR_BITS-1:0] closed_hdr;
  logic store_empty;
  logic [QPS_CLASSES-1:0][QPS_ENTRY_W-1:0] entries_in_use;

  qps_ingress_store #(
      .CFG(CFG),
      .PORT(PORT),
      .hdr_rd_req_t(hdr_rd_req_t),
      .hdr_rd_rsp_t(hdr_rd_rsp_t),
      .release_t(release_t),
      .line_ref_t(line_ref_t)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_cls(info5.cls),
      .alloc_take(push),
      .alloc_credits(info5.credits[QPS_DCRED_W-1:0]),
      .alloc_converted(route_rsp.convert_type0),
      .alloc_ok(alloc_ok),
      .alloc_entry(alloc_entry),
      .hdr_wr_valid(hdr_wr_valid),
      .hdr_wr_entry(hdr_wr_entry),
      .hdr_wr_data(hdr_wr_data),
      .readers_set(readers_set),
      .readers_entry(readers_entry),
      .readers_count(readers_count),
      .tail_valid(final_valid),
      .tail_entry(final_entry),
      .tail_data(final_data),
      .takeback_hold(takeback_hold),
      .takeback_entry(takeback_entry),
      .takeback_taken(takeback_taken),
      .hdr_rd_req(hdr_rd_req),
      .hdr_rd_gnt(hdr_rd_gnt),
      .hdr_rd_rsp(hdr_rd_rsp),
      .release_in(release_in),
      .line_free(line_free),
      .return_hdr(store_hdr),
      .return_data(store_data),
      .closed_valid(closed_valid),
      .closed_port(closed_port),
      .closed_hdr(closed_hdr),
      .closed_ready(!tail_record),
      .empty(store_empty),
      .entries_in_use(entries_in_use)
  );

  // Credit manager
  logic [QPS_CLASSES-1:0][ RET_HDR_W-1:0] return_hdr;
  logic [QPS_CLASSES-1:0][RET_DATA_W-1:0] return_data;

  always_comb begin
    for (int unsigned c = 0; c < QPS_CLASSES; c++) begin
      return_hdr[c]  = store_hdr[c] + drop_hdr[c];
      return_data[c] = store_data[c] + drop_data[c];
    end
  end

  qps_ingress_credit #(
      .CFG(CFG),
      .PORT(PORT),
      .pool_req_t(pool_req_t)
  ) u_credit (
      .clk(clk),
      .rst_n(rst_n),
      .fc_enable(fc_enable),
      .store_ready(store_ready),
      .fc_valid(fc_valid),
      .fc_adv(fc_adv),
      .hdr_alloc(hdr_alloc),
      .data_alloc(data_alloc),
      .count_valid(count3),
      .count_cls(sel_cls),
      .count_data(sel_credits),
      .return_hdr(return_hdr),
      .return_data(return_data),
      .pool_req(pool_req),
      .pool_gnt(pool_gnt),
      .pool_low(pool_low),
      .hdr_in_use(hdr_in_use)
  );

  // Drop and poison records
  logic log_valid;
  qps_reason_e log_reason;
  logic [QPS_HDR_BITS-1:0] log_hdr;
  logic log_closed;
  logic [QPS_PORT_W-1:0] log_closed_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_valid  <= 1'b0;
      log_reason <= QPS_RSN_MALFORMED;
    end else begin
      log_valid  <= tail_record || closed_valid;
      log_reason <= tail_record ? tail_reason : QPS_RSN_PORT_CLOSED;
    end
  end

  always_ff @(posedge clk) begin
    if (tail_record) log_hdr <= tlp5.info.hdr;
    else if (closed_valid) log_hdr <= closed_hdr;
    log_closed_port <= closed_port;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) log_closed <= 1'b0;
    else log_closed <= !tail_record && closed_valid;
  end

  always_comb begin
    log_rec = '0;
    log_rec.valid = log_valid;
    log_rec.port = QPS_PORT_W'(PORT);
    log_rec.reason = log_reason;
    log_rec.hdr = log_hdr;
    log_rec.closed_valid = log_closed;
    log_rec.closed_port = log_closed_port;
  end

  // Lines offered and not yet written
  logic [3:0] lines_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lines_out <= '0;
    else lines_out <= lines_out + 4'(line_wr.valid) - 4'(line_wr_done.valid);
  end

  // Quiescence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiescent <= 1'b0;
    else
      quiescent <= store_ready && store_empty && track_empty && pack_empty && lines_out == '0
          && !in_tlp && !closing && !s1.valid && !s2.valid && !s3.valid && !s4.valid && !s5.valid;
  end

`ifndef SYNTHESIS
  // Routing answers exactly QPS_ROUTE_LAT cycles after each request
  logic [QPS_ROUTE_LAT-1:0] route_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) route_due <= '0;
    else route_due <= {route_due[QPS_ROUTE_LAT-2:0], route_req.valid};
  end

  assert property (@(posedge clk) disable iff (!rst_n) route_rsp.valid == route_due[QPS_ROUTE_LAT-1])
  else $error("qps_ingress: route response not when expected");
  assert property (@(posedge clk) disable iff (!rst_n) (s5.valid && s5.sop) |-> route_rsp.valid)
  else $error("qps_ingress: header without its route response");

  // Mark when the unreset TLP registers have been loaded
  logic cur5_loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cur5_loaded <= 1'b0;
    else if (s5.valid && s5.sop) cur5_loaded <= 1'b1;
  end

  // A beat after sop always finds its header loaded
  assert property (@(posedge clk) disable iff (!rst_n) (s5.valid && !s5.sop) |-> cur5_loaded)
  else $error("qps_ingress: beat without a loaded header");

  // Entries beyond credits stay within the spares
  for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_entries
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(entries_in_use[c]) <= 32'(hdr_in_use[c]) + QPS_SPARE_ENTRIES
        + 32'(cur5_loaded && cur5.stored && cur5.info.cls == qps_class_e'(c)))
    else $error("qps_ingress: class %0d holds more entries than credits in use plus spares", c);
  end

  // Framing from the DLL
  assert property (@(posedge clk) disable iff (!rst_n) (accept && rx_sop) |-> !in_tlp)
  else $error("qps_ingress: sop inside a TLP");
  assert property (@(posedge clk) disable iff (!rst_n) (accept && !rx_sop) |-> (in_tlp || discard))
  else $error("qps_ingress: beat outside a TLP");
  assert property (@(posedge clk) disable iff (!rst_n) rx_nullify |-> !rx_valid || rx_eop)
  else $error("qps_ingress: nullify without eop");
  assert property (@(posedge clk) disable iff (!rst_n) lines_out <= 4'd12)
  else $error("qps_ingress: too many lines waiting for the buffer");
`endif

endmodule
