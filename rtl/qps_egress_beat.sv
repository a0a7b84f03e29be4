// Egress beat assembly and transmit register

module qps_egress_beat
  import qps_pkg::*;
#(
    parameter int unsigned WIDTH = 512,
    parameter int unsigned CTX_W = 2,
    localparam int unsigned BEAT_DWORDS = WIDTH / 32,
    localparam int unsigned CARRY_BITS = 128
) (
    input logic clk,
    input logic rst_n,

    // Beat command
    input  logic                     load,
    input  logic                     load_sop,
    input  logic                     load_eop,
    input  logic                     load_nullify,
    input  logic                     load_first,
    input  logic                     load_half,
    input  logic                     load_use_line,
    input  logic                     load_use_inline,
    input  logic                     load_hdr4,
    input  logic                     load_line_done,
    input  logic [ QPS_DWORDS_W-1:0] load_dwords,
    input  logic [        CTX_W-1:0] load_ctx,
    input  logic [ QPS_HDR_BITS-1:0] hdr,
    input  logic [             31:0] inline_dw,
    input  logic [QPS_LINE_BITS-1:0] line,
    output logic                     ready,

    // Transmit to the DLL
    output logic                    tx_valid,
    input  logic                    tx_ready,
    output logic                    tx_sop,
    output logic                    tx_eop,
    output logic                    tx_nullify,
    output logic [       WIDTH-1:0] tx_data,
    output logic [QPS_DWORDS_W-1:0] tx_dwords,

    // Accepted beat
    output logic             accept,
    output logic             accept_eop,
    output logic             accept_nullify,
    output logic [CTX_W-1:0] accept_ctx
);

  logic [   CARRY_BITS-1:0] carry;
  logic [QPS_LINE_BITS-1:0] base;
  logic [QPS_LINE_BITS-1:0] body;
  logic [QPS_LINE_BITS-1:0] chunk;
  logic [        WIDTH-1:0] beat;
  logic [  BEAT_DWORDS-1:0] dword_mask;
  logic [        WIDTH-1:0] masked;
  logic [        CTX_W-1:0] tx_ctx;

  assign ready = !tx_valid || tx_ready;
  assign accept = tx_valid && tx_ready;
  assign accept_eop = tx_eop;
  assign accept_nullify = tx_nullify;
  assign accept_ctx = tx_ctx;

  // Header or carried dwords, then the body shifted past them
  always_comb begin
    if (load_first) base = load_hdr4 ? QPS_LINE_BITS'(hdr) : QPS_LINE_BITS'(hdr[95:0]);
    else base = load_hdr4 ? QPS_LINE_BITS'(carry) : QPS_LINE_BITS'(carry[CARRY_BITS-1:32]);

    if (load_use_line) body = load_hdr4 ? (line << 128) : (line << 96);
    else if (load_use_inline)
      body = load_hdr4 ? (QPS_LINE_BITS'(inline_dw) << 128) : (QPS_LINE_BITS'(inline_dw) << 96);
    else body = '0;

    chunk = base | body;
  end

  // Pick the half of a chunk on a narrow port
  if (WIDTH == QPS_LINE_BITS) begin : g_wide
    assign beat = chunk;
  end else begin : g_narrow
    assign beat = load_half ? chunk[QPS_LINE_BITS-1-:WIDTH] : chunk[WIDTH-1:0];
  end

  // Clear the dwords past the end
  always_comb begin
    for (int unsigned i = 0; i < BEAT_DWORDS; i++) dword_mask[i] = (i < 32'(load_dwords));
    for (int unsigned i = 0; i < BEAT_DWORDS; i++)
    masked[32*i+:32] = (dword_mask[i] && !load_nullify) ? beat[32*i+:32] : 32'd0;
  end

  // Transmit register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid <= 1'b0;
      tx_sop <= 1'b0;
      tx_eop <= 1'b0;
      tx_nullify <= 1'b0;
    end else if (ready) begin
      tx_valid <= load;
      if (load) begin
        tx_sop <= load_sop;
        tx_eop <= load_eop;
        tx_nullify <= load_nullify;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ready && load) begin
      tx_data <= masked;
      tx_dwords <= load_dwords;
      tx_ctx <= load_ctx;
    end
  end

  // Keep the last dwords of a line for the next chunk
  always_ff @(posedge clk) begin
    if (ready && load && load_line_done) carry <= line[QPS_LINE_BITS-1-:CARRY_BITS];
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_ready |=> tx_valid && $stable(
      {tx_sop, tx_eop, tx_nullify, tx_dwords, tx_data}
  ))
  else $error("qps_egress_beat: beat changed while waiting for ready");
  assert property (@(posedge clk) disable iff (!rst_n) load && WIDTH == QPS_LINE_BITS |-> !load_half)
  else $error("qps_egress_beat: half beat on a wide port");
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && tx_nullify |-> tx_eop)
  else $error("qps_egress_beat: nullify without eop");
  assert property (@(posedge clk) disable iff (!rst_n)
      load |-> load_dwords != '0 && 32'(load_dwords) <= BEAT_DWORDS)
  else $error("qps_egress_beat: dword count out of range");
  assert property (@(posedge clk) disable iff (!rst_n) load && !load_eop |-> 32'(load_dwords) == BEAT_DWORDS)
  else $error("qps_egress_beat: short beat before eop");
`endif

endmodule
