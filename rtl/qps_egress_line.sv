// Egress line reads and line buffer

module qps_egress_line
  import qps_pkg::*;
#(
    parameter int unsigned CTX_DEPTH = 4,
    parameter int unsigned LINE_BUF = 4,
    parameter type line_ref_t = qps_line_ref_t,
    parameter type line_rd_rsp_t = qps_line_rd_rsp_t,
    localparam int unsigned CTX_W = $clog2(CTX_DEPTH),
    localparam int unsigned LB_COUNT_W = $clog2(LINE_BUF + 1)
) (
    input logic clk,
    input logic rst_n,

    // Line read issued by the fetch stage
    input  logic                  fetch_issue,
    input  logic [     CTX_W-1:0] fetch_ctx,
    input  logic [QPS_LINE_W-1:0] fetch_line,
    output logic                  lreq_valid,
    output logic [     CTX_W-1:0] lreq_ctx,
    output logic                  line_grant,
    output logic [LB_COUNT_W-1:0] lb_used,

    // Read response, and whether its line is freed
    output logic             lrsp_now,
    output logic [CTX_W-1:0] lrsp_ctx,
    input  logic             free_now,

    // Buffered lines
    output logic [QPS_LINE_BITS-1:0] lb_data,
    output logic [        CTX_W-1:0] lb_ctx,
    output logic                     lb_empty,
    output logic [   LB_COUNT_W-1:0] lb_count,
    input  logic                     lb_pop,

    // Line store
    output line_ref_t    line_rd_req,
    input  logic         line_rd_gnt,
    input  line_rd_rsp_t line_rd_rsp,
    output line_ref_t    line_free
);

  logic [    QPS_LINE_W-1:0] lreq_line;
  logic [QPS_BUF_RD_LAT-1:0] lpipe_valid;
  logic [         CTX_W-1:0] lpipe_ctx  [QPS_BUF_RD_LAT];
  logic [    QPS_LINE_W-1:0] lpipe_line [QPS_BUF_RD_LAT];
  logic                      free_valid;
  logic [    QPS_LINE_W-1:0] free_line;
  logic                      lb_full;

  assign line_grant = lreq_valid && line_rd_gnt;
  assign lrsp_now = lpipe_valid[QPS_BUF_RD_LAT-1];
  assign lrsp_ctx = lpipe_ctx[QPS_BUF_RD_LAT-1];

  always_comb begin
    line_rd_req = '0;
    line_rd_req.valid = lreq_valid;
    line_rd_req.line = lreq_line;
    line_free = '0;
    line_free.valid = free_valid;
    line_free.line = free_line;
  end

  // Keep the data and the context index in two FIFOs that move together. The
  // flow maps a single array above 4,096 bits to a RAM macro, and the line
  // buffer must be read in the cycle it is addressed.
  qps_fifo #(
      .data_t(logic [QPS_LINE_BITS-1:0]),
      .DEPTH (LINE_BUF)
  ) u_line_buf (
      .clk(clk),
      .rst_n(rst_n),
      .push(lrsp_now),
      .push_data(line_rd_rsp.data),
      .pop(lb_pop),
      .head(lb_data),
      .empty(lb_empty),
      .full(lb_full),
      .count(lb_count)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  qps_fifo #(
      .data_t(logic [CTX_W-1:0]),
      .DEPTH (LINE_BUF)
  ) u_line_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .push(lrsp_now),
      .push_data(lrsp_ctx),
      .pop(lb_pop),
      .head(lb_ctx),
      .empty(),
      .full(),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Register the request, the read pipe and the free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lreq_valid <= 1'b0;
      lb_used <= '0;
      lpipe_valid <= '0;
      free_valid <= 1'b0;
    end else begin
      if (fetch_issue) lreq_valid <= 1'b1;
      else if (line_grant) lreq_valid <= 1'b0;
      lb_used <= lb_used + LB_COUNT_W'(fetch_issue) - LB_COUNT_W'(lb_pop);
      lpipe_valid <= {lpipe_valid[QPS_BUF_RD_LAT-2:0], line_grant};
      free_valid <= free_now;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_issue) begin
      lreq_line <= fetch_line;
      lreq_ctx  <= fetch_ctx;
    end
    lpipe_ctx[0]  <= lreq_ctx;
    lpipe_line[0] <= lreq_line;
    for (int k = 1; k < QPS_BUF_RD_LAT; k++) begin
      lpipe_ctx[k]  <= lpipe_ctx[k-1];
      lpipe_line[k] <= lpipe_line[k-1];
    end
    free_line <= lpipe_line[QPS_BUF_RD_LAT-1];
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) lrsp_now |-> line_rd_rsp.valid)
  else $error("qps_egress_line: line response missing");
  assert property (@(posedge clk) disable iff (!rst_n) !lrsp_now |-> !line_rd_rsp.valid)
  else $error("qps_egress_line: line response without a read");
  assert property (@(posedge clk) disable iff (!rst_n) lrsp_now |-> !lb_full)
  else $error("qps_egress_line: line buffer full at a response");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(lb_count) <= 32'(lb_used))
  else $error("qps_egress_line: line buffer holds more than was read");
  assert property (@(posedge clk) disable iff (!rst_n) lb_used <= LB_COUNT_W'(LINE_BUF))
  else $error("qps_egress_line: line lookahead overrun");
  assert property (@(posedge clk) disable iff (!rst_n) fetch_issue |-> !lreq_valid || line_grant)
  else $error("qps_egress_line: line read issued over a waiting one");
`endif

endmodule
