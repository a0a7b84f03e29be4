// Egress header reads

module qps_egress_header
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter int unsigned CTX_DEPTH = 4,
    parameter int unsigned BEAT_CNT_W = 5,
    parameter type hdr_rd_req_t = qps_hdr_rd_req_t,
    parameter type hdr_rd_rsp_t = qps_hdr_rd_rsp_t,
    localparam int unsigned WIDTH = qps_port_width(CFG, PORT),
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned NSRC = NPORTS + 1,
    localparam int unsigned CTX_W = $clog2(CTX_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Picked token, or the oldest context still without a header read
    input logic                   pick_valid,
    input logic [  QPS_SRC_W-1:0] pick_src,
    input logic [QPS_ENTRY_W-1:0] pick_entry,
    input logic                   hdr_pending,
    input logic [      CTX_W-1:0] pending_ctx,
    input logic [  QPS_SRC_W-1:0] pending_src,
    input logic [QPS_ENTRY_W-1:0] pending_entry,

    // Source header stores
    output hdr_rd_req_t                 hdr_rd_req,
    input  logic                        hdr_rd_gnt[NSRC],
    input  hdr_rd_rsp_t                 hdr_rd_rsp[NSRC],
    // The store index uses only the bits of the sources a build has
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [QPS_SRC_W-1:0] rsp_src,
    /* verilator lint_on UNUSEDSIGNAL */

    // Grant and response
    output logic                    hdr_grant,
    output logic                    hdr_load,
    output logic [       CTX_W-1:0] hreq_ctx,
    output logic                    hrsp_now,
    output logic [       CTX_W-1:0] hrsp_ctx,
    output hdr_rd_rsp_t             hrsp,
    output logic [QPS_HDR_BITS-1:0] rsp_hdr,
    output logic                    rsp_hdr4,
    output logic [            11:0] rsp_body,
    output logic [  BEAT_CNT_W-1:0] rsp_beats,
    output logic [QPS_DWORDS_W-1:0] rsp_last,
    output logic                    rsp_cfg_write
);

  localparam int unsigned SRC_IDX_W = $clog2(NSRC);
  localparam int unsigned BEAT_DWORDS = WIDTH / 32;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_DWORDS);

  // Header read requests, one outstanding grant per cycle
  logic                             hreq_valid;
  logic        [     QPS_SRC_W-1:0] hreq_store;
  logic        [   QPS_ENTRY_W-1:0] hreq_entry;
  logic        [QPS_HDR_RD_LAT-1:0] hpipe_valid;
  logic        [         CTX_W-1:0] hpipe_ctx   [QPS_HDR_RD_LAT];

  assign hdr_grant = hreq_valid && (32'(hreq_store) < NSRC) && hdr_rd_gnt[SRC_IDX_W'(hreq_store)];
  assign hdr_load = (!hreq_valid || hdr_grant) && (hdr_pending || pick_valid);
  assign hrsp_now = hpipe_valid[QPS_HDR_RD_LAT-1];
  assign hrsp_ctx = hpipe_ctx[QPS_HDR_RD_LAT-1];
  assign hrsp = hdr_rd_rsp[SRC_IDX_W'(rsp_src)];

  always_comb begin
    hdr_rd_req = '0;
    hdr_rd_req.valid = hreq_valid;
    hdr_rd_req.store = hreq_store;
    hdr_rd_req.entry = hreq_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hreq_valid  <= 1'b0;
      hpipe_valid <= '0;
    end else begin
      if (hdr_load) hreq_valid <= 1'b1;
      else if (hdr_grant) hreq_valid <= 1'b0;
      hpipe_valid <= {hpipe_valid[QPS_HDR_RD_LAT-2:0], hdr_grant};
    end
  end

  always_ff @(posedge clk) begin
    if (hdr_load) begin
      hreq_ctx <= pending_ctx;
      if (hdr_pending) begin
        hreq_store <= pending_src;
        hreq_entry <= pending_entry;
      end else begin
        hreq_store <= pick_src;
        hreq_entry <= pick_entry;
      end
    end
    hpipe_ctx[0] <= hreq_ctx;
    for (int k = 1; k < QPS_HDR_RD_LAT; k++) hpipe_ctx[k] <= hpipe_ctx[k-1];
  end

  // Decode the fields the beat stage needs
  logic [            11:0] rsp_total;

  always_comb begin
    rsp_hdr = hrsp.hdr.hdr;
    rsp_hdr4 = qps_hdr_is_4dw(rsp_hdr);
    rsp_body = {1'b0, qps_hdr_payload_dw(rsp_hdr)} + 12'(qps_hdr_td(rsp_hdr));
    rsp_total = rsp_body + (rsp_hdr4 ? 12'd4 : 12'd3);
    rsp_beats = BEAT_CNT_W'((rsp_total + 12'(BEAT_DWORDS - 1)) >> BEAT_SHIFT);
    rsp_last = QPS_DWORDS_W'(((rsp_total - 12'd1) & 12'(BEAT_DWORDS - 1)) + 12'd1);
    rsp_cfg_write = qps_hdr_has_data(rsp_hdr) &&
        (qps_hdr_type(rsp_hdr) == 5'b00100 || qps_hdr_type(rsp_hdr) == 5'b00101 ||
         qps_hdr_type(rsp_hdr) == 5'b00010);
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) hdr_grant |-> hreq_valid)
  else $error("qps_egress_header: grant without a request");
  assert property (@(posedge clk) disable iff (!rst_n)
      hreq_valid && !hdr_grant |=> hreq_valid && $stable(hdr_rd_req))
  else $error("qps_egress_header: header request changed while waiting");
`endif

endmodule
