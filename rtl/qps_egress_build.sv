// Egress beat control

module qps_egress_build
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter int unsigned CTX_DEPTH = 4,
    parameter int unsigned LINE_BUF = 4,
    parameter int unsigned BEAT_CNT_W = 5,
    parameter type ctx_t = logic,
    localparam int unsigned WIDTH = qps_port_width(CFG, PORT),
    localparam int unsigned CTX_W = $clog2(CTX_DEPTH),
    localparam int unsigned LB_COUNT_W = $clog2(LINE_BUF + 1)
) (
    input logic clk,
    input logic rst_n,

    // Mode and link
    input logic open,
    input logic closing,
    input logic link_up,

    // Context ring
    input logic [   CTX_DEPTH-1:0] ctx_valid,
    input ctx_t                    ctx       [CTX_DEPTH],
    input logic [QPS_HDR_BITS-1:0] ctx_hdr   [CTX_DEPTH],
    input logic [            31:0] ctx_inline[CTX_DEPTH],
    input logic [       CTX_W-1:0] head_ctx,
    input logic [       CTX_W-1:0] build_ctx,
    input logic                    build_exists,

    // Line reads and buffered lines
    input logic                     lreq_valid,
    input logic [        CTX_W-1:0] lreq_ctx,
    input logic                     lb_empty,
    input logic [        CTX_W-1:0] lb_ctx,
    input logic [QPS_LINE_BITS-1:0] lb_data,
    input logic [   LB_COUNT_W-1:0] lb_count,

    // Beat command
    output logic                     beat_load,
    output logic                     beat_sop,
    output logic                     beat_eop,
    output logic                     beat_nullify,
    output logic                     beat_first,
    output logic                     beat_half,
    output logic                     beat_use_line,
    output logic                     beat_use_inline,
    output logic                     beat_hdr4,
    output logic                     beat_line_done,
    output logic [ QPS_DWORDS_W-1:0] beat_dwords,
    output logic [        CTX_W-1:0] beat_ctx,
    output logic [ QPS_HDR_BITS-1:0] beat_hdr,
    output logic [             31:0] beat_inline,
    output logic [QPS_LINE_BITS-1:0] beat_line,
    input  logic                     beat_ready,

    // Accepted beat
    input logic             accept,
    input logic             accept_eop,
    input logic             accept_nullify,
    input logic [CTX_W-1:0] accept_ctx,

    // Stage progress and releases
    output logic             build_pop,
    output logic             build_advance,
    output logic             build_started,
    output logic             nullify_owed,
    output logic             deliver,
    output logic             deliver_miss,
    output logic             bad_release,
    output logic [CTX_W-1:0] bad_ctx
);

  localparam int unsigned BEAT_DWORDS = WIDTH / 32;
  localparam int unsigned SOP_LINES = qps_sop_lines(WIDTH);

  function automatic logic bad_state(qps_tail_e state);
    return state != QPS_TAIL_OPEN && state != QPS_TAIL_GOOD;
  endfunction

  logic [BEAT_CNT_W-1:0] beat_idx;
  logic                  release_busy;
  logic [ CTX_DEPTH-1:0] bad_ready;
  logic                  build_bad;
  logic                  nullify_due;
  logic                  nullify_load;

  // Delivered only if link_up was high at the eop handshake
  assign deliver = accept && accept_eop && !accept_nullify && link_up && !ctx[accept_ctx].lost;
  assign deliver_miss = accept && !accept_nullify && !link_up;
  assign release_busy = deliver;

  // Release a bad context at once, oldest first, without waiting for the transmit register.
  // An ungranted line read still names the entry, so that context waits for its grant.
  always_comb begin
    for (int i = 0; i < CTX_DEPTH; i++)
    bad_ready[i] = ctx_valid[i] && !ctx[i].done && ctx[i].hdr_valid && ctx[i].tail_seen
        && bad_state(ctx[i].state) && !(lreq_valid && lreq_ctx == CTX_W'(i));
    bad_ctx = head_ctx;
    for (int k = CTX_DEPTH - 1; k >= 0; k--) begin
      if (bad_ready[head_ctx+CTX_W'(k)]) bad_ctx = head_ctx + CTX_W'(k);
    end
    bad_release = open && !release_busy && |bad_ready;
    build_bad   = bad_release && build_exists && bad_ctx == build_ctx;
  end

  // A released TLP whose sop went out still owes its nullified eop beat
  assign nullify_due = nullify_owed || (build_bad && build_started);

  always_comb begin
    // Each stage reads only some fields of its context
    /* verilator lint_off UNUSEDSIGNAL */
    ctx_t bc;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [BEAT_CNT_W-1:0] chunk;
    logic last;
    logic need_line;
    logic line_ok;
    logic tail_ok;
    logic [QPS_LCOUNT_W-1:0] sop_lines;
    logic primed;
    logic bad;
    bc = ctx[build_ctx];
    chunk = (WIDTH == QPS_LINE_BITS) ? beat_idx : (beat_idx >> 1);
    last = beat_idx == bc.beats - 1'b1;
    need_line = chunk < BEAT_CNT_W'(bc.token.lines);
    line_ok = !need_line || (!lb_empty && lb_ctx == build_ctx);
    tail_ok = !last || (bc.tail_seen && bc.state == QPS_TAIL_GOOD);
    bad = bc.tail_seen && bad_state(bc.state);

    // Hold the sop until the first lines are buffered, so that a line read that
    // waits for its bank later in the TLP does not leave a beat without data
    sop_lines = (32'(bc.token.lines) < SOP_LINES) ? bc.token.lines : QPS_LCOUNT_W'(SOP_LINES);
    primed = beat_idx != '0 || 32'(lb_count) >= 32'(sop_lines);

    beat_load = 1'b0;
    beat_sop = beat_idx == '0;
    beat_eop = last;
    beat_nullify = 1'b0;
    beat_first = chunk == '0;
    beat_half = (WIDTH != QPS_LINE_BITS) && beat_idx[0];
    beat_use_line = need_line;
    beat_use_inline = chunk == '0 && bc.inline_body;
    beat_hdr4 = bc.hdr4;
    beat_line_done = need_line && ((WIDTH == QPS_LINE_BITS) || beat_idx[0] || last);
    beat_dwords = last ? bc.last_dwords : QPS_DWORDS_W'(BEAT_DWORDS);
    beat_ctx = build_ctx;
    beat_hdr = ctx_hdr[build_ctx];
    beat_inline = ctx_inline[build_ctx];
    beat_line = lb_data;
    build_pop = 1'b0;
    build_advance = 1'b0;
    nullify_load = 1'b0;

    // Skip a context released ahead of the build stage, and a stale one
    if (open && build_exists && (bc.drain || (bc.hdr_valid && (bc.done || build_bad))))
      build_advance = 1'b1;

    if (nullify_due || (closing && build_started)) begin
      // Close the framing of a released or unwound TLP before the next one starts
      if (beat_ready) begin
        beat_load = 1'b1;
        nullify_load = 1'b1;
        beat_sop = 1'b0;
        beat_eop = 1'b1;
        beat_nullify = 1'b1;
        beat_line_done = 1'b0;
        beat_dwords = QPS_DWORDS_W'(BEAT_DWORDS);
      end
    end else if (open && build_exists && bc.hdr_valid && !bc.done && !bc.drain && !bad && line_ok
                 && tail_ok && primed && beat_ready && (beat_idx != '0 || link_up)) begin
      // No TLP starts in the cycle the link falls, before the port closes,
      // because a hot reset could cut it before its nullified eop
      beat_load = 1'b1;
      build_pop = beat_line_done;
      build_advance = last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_idx <= '0;
      build_started <= 1'b0;
      nullify_owed <= 1'b0;
    end else begin
      nullify_owed <= nullify_due && !nullify_load;
      if (build_advance || nullify_load) begin
        beat_idx <= '0;
        build_started <= 1'b0;
      end else if (beat_load) begin
        beat_idx <= beat_idx + 1'b1;
        build_started <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !(deliver && bad_release))
  else $error("qps_egress_build: two releases in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) nullify_owed |-> !build_started)
  else $error("qps_egress_build: TLP started before the nullified eop owed ahead of it");
  assert property (@(posedge clk) disable iff (!rst_n)
      nullify_owed && beat_ready |-> beat_load && beat_nullify && beat_eop)
  else $error("qps_egress_build: owed nullified eop not sent when ready");
  assert property (@(posedge clk) disable iff (!rst_n) beat_load && !beat_nullify |-> !ctx[beat_ctx].token.stale)
  else $error("qps_egress_build: beat of a stale token");
`endif

endmodule
