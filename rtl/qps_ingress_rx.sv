// Ingress receive stages

module qps_ingress_rx
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter type route_req_t = qps_route_req_t,
    parameter type beat_t = logic,
    parameter type info_t = logic,
    localparam int unsigned WIDTH = qps_port_width(CFG, PORT),
    localparam int unsigned TLP_DATA_W = 9,
    localparam int unsigned HDR_W = 8,
    localparam int unsigned DATA_W = 12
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
    input logic                    fc_valid,

    // Containment and the payload limit of the port's bridge
    input logic       contain_drop,
    input logic       closing,
    input logic [2:0] max_payload,

    // Credits advertised and counted
    input  logic       [QPS_CLASSES-1:0][ HDR_W-1:0] hdr_alloc,
    input  logic       [QPS_CLASSES-1:0][DATA_W-1:0] data_alloc,
    output logic                                     count_valid,
    output qps_class_e                               count_cls,
    output logic       [     TLP_DATA_W-1:0]         count_data,

    // Routing request
    output route_req_t route_req,

    // Stage 5
    output beat_t             beat5,
    output info_t             info5,
    output logic [WIDTH-1:0]  data5,
    output logic              drop_ahead,
    output logic              fail_next,
    output logic              busy
);

  localparam int unsigned BEAT_DW = WIDTH / 32;
  localparam int unsigned GAP_W = $clog2(CFG.rx_gap_limit + 1);
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned TOTAL_W = 12;

  // Decode helpers
  function automatic logic type_legal(logic [2:0] fmt, logic [4:0] tlp_type);
    if (fmt[2]) return 1'b0;
    if (tlp_type[4:3] == 2'b10) return fmt[0] && tlp_type[2:1] != 2'b11;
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

  // Check the eop dwords field and the shortest TLP, and clamp the field so that the dword count
  // and the packer stay within the beat. The beats made up below for a link-down or a cut carry
  // no mark.
  logic dwords_bad;
  logic [QPS_DWORDS_W-1:0] dwords_in;

  always_comb begin
    dwords_bad = rx_eop && !rx_nullify && (rx_dwords == '0 || rx_dwords > QPS_DWORDS_W'(BEAT_DW)
        || (rx_sop && rx_dwords < QPS_DWORDS_W'(3)));
    dwords_in  = (rx_dwords > QPS_DWORDS_W'(BEAT_DW)) ? QPS_DWORDS_W'(BEAT_DW) : rx_dwords;
  end

  // A TLP already open keeps its beats after fc_valid falls, because its outcome depends on how
  // it ends. Only a sop needs fc_valid. A sop taken while a TLP is open also ends that TLP, and
  // the sop beat carries that end down the stages, so the two need only one beat slot.
  always_comb begin
    accept = rx_valid && fc_valid;
    take = rx_valid && (fc_valid || in_tlp || discard);
    s0 = '0;
    s0.dwords = dwords_in;
    s0_contained = contain_drop || closing;
    s0_index = rx_sop ? '0 : index;
    if (accept && rx_sop) begin
      s0.valid = 1'b1;
      s0.sop = 1'b1;
      s0.eop = rx_eop;
      s0.nullify = rx_eop && rx_nullify;
      s0.dwords_bad = dwords_bad;
      s0.fail_open = in_tlp;
      s0.fail_cut = in_tlp && 32'(gap) == CFG.rx_gap_limit;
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
        s0.dwords_bad = dwords_bad;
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
    decode.malformed = header_malformed(hdr, max_payload);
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

    // Count a TLP failed by a sop while that sop is in stage 2, so that the credit check of the
    // sop sees it. Stage 3 then holds a beat of the failed TLP or nothing.
    count3 = (s3.valid && s3.eop && !s3.nullify) || (s2.valid && s2.sop && s2.fail_open);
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

  // Stage 5: routing result
  beat_t s5;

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

  // Find the end of the TLP whose sop is in stage 5 if it is already in the pipeline. A nullified
  // eop or a sop that fails the TLP means it will be dropped.
  always_comb begin
    logic found;
    found = s5.eop;
    drop_ahead = s5.eop && s5.nullify;
    if (!found && s4.valid && (s4.eop || s4.fail_open)) begin
      found = 1'b1;
      drop_ahead = s4.fail_open || s4.nullify;
    end
    if (!found && s3.valid && (s3.eop || s3.fail_open)) begin
      found = 1'b1;
      drop_ahead = s3.fail_open || s3.nullify;
    end
    if (!found && s2.valid && (s2.eop || s2.fail_open)) begin
      found = 1'b1;
      drop_ahead = s2.fail_open || s2.nullify;
    end
    if (!found && s1.valid && (s1.eop || s1.fail_open)) drop_ahead = s1.fail_open || s1.nullify;
  end

  // Stage 5 outputs
  assign beat5 = s5;
  assign data5 = s5_data;
  assign count_valid = count3;
  assign count_cls = sel_cls;
  assign count_data = sel_credits;
  assign busy = in_tlp || s1.valid || s2.valid || s3.valid || s4.valid || s5.valid;
  assign fail_next = s4.valid && s4.sop && s4.fail_open;

`ifndef SYNTHESIS
  // Framing from the DLL
  assert property (@(posedge clk) disable iff (!rst_n) (accept && !rx_sop) |-> (in_tlp || discard))
  else $error("qps_ingress_rx: beat outside a TLP");
  assert property (@(posedge clk) disable iff (!rst_n) rx_nullify |-> !rx_valid || rx_eop)
  else $error("qps_ingress_rx: nullify without eop");

  // Later stages see at most one beat of dwords, and only a received eop fails the field check
  assert property (@(posedge clk) disable iff (!rst_n) s1.valid |-> 32'(s1.dwords) <= BEAT_DW)
  else $error("qps_ingress_rx: dwords field past the beat");
  assert property (@(posedge clk) disable iff (!rst_n)
      (s1.valid && s1.dwords_bad) |-> s1.eop && !s1.nullify && !s1.cut)
  else $error("qps_ingress_rx: dwords check on a beat that is no received eop");

  // A sop that fails a TLP follows a beat of that TLP or nothing in every stage
  assert property (@(posedge clk) disable iff (!rst_n)
      (s1.valid && s1.fail_open) |-> s1.sop && !(s2.valid && s2.eop))
  else $error("qps_ingress_rx: failing sop behind an eop");
`endif

endmodule
