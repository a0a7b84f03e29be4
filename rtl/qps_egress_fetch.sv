// Egress context ring, unwind and release

module qps_egress_fetch
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter int unsigned CTX_DEPTH = 4,
    parameter int unsigned LINE_BUF = 4,
    parameter type token_t = qps_token_t,
    parameter type live_t = qps_live_t,
    parameter type hdr_rd_req_t = qps_hdr_rd_req_t,
    parameter type hdr_rd_rsp_t = qps_hdr_rd_rsp_t,
    parameter type release_t = qps_release_t,
    parameter type line_ref_t = qps_line_ref_t,
    parameter type line_rd_rsp_t = qps_line_rd_rsp_t,
    parameter type gen_req_t = qps_gen_req_t,
    parameter type log_rec_t = qps_log_rec_t,
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned NSRC = NPORTS + 1,
    localparam int unsigned CTX_W = $clog2(CTX_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Picked tokens
    input  logic                       pick_valid,
    input  logic                       pick_drain,
    input  logic       [QPS_SRC_W-1:0] pick_src,
    input  qps_class_e                 pick_cls,
    input  token_t                     pick_token,
    output logic                       room,

    // Mode
    input  logic open,
    input  logic closing,
    input  logic contain_ca,
    output logic fresh_held,
    output logic fresh_idle,

    // Source header stores
    input  live_t       live_in    [NPORTS],
    output hdr_rd_req_t hdr_rd_req,
    input  logic        hdr_rd_gnt [  NSRC],
    input  hdr_rd_rsp_t hdr_rd_rsp [  NSRC],
    output release_t    release_out,

    // Line store
    output line_ref_t    line_rd_req,
    input  logic         line_rd_gnt,
    input  line_rd_rsp_t line_rd_rsp,
    output line_ref_t    line_free,

    // Beat assembly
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
    input  logic                     tx_busy,
    input  logic                     accept,
    input  logic                     accept_eop,
    input  logic                     accept_nullify,
    input  logic [        CTX_W-1:0] accept_ctx,
    input  logic                     link_up,

    // Credits to restore
    output logic                         restore_valid,
    output qps_class_e                   restore_cls,
    output logic       [QPS_DCRED_W-1:0] restore_data,

    // Closed port
    output gen_req_t gen_req,
    input  logic     gen_req_ready,
    output log_rec_t log_rec
);

  localparam int unsigned GEN = NSRC - 1;
  localparam int unsigned PORT_IDX_W = $clog2(NPORTS);
  localparam int unsigned PTR_W = CTX_W + 1;
  localparam int unsigned BEAT_CNT_W = 5;
  localparam int unsigned LB_COUNT_W = $clog2(LINE_BUF + 1);
  localparam logic [QPS_PORT_W-1:0] GEN_LOG_PORT = '1;

  typedef struct packed {
    logic [QPS_SRC_W-1:0]                         src;
    qps_class_e                                   cls;
    token_t                                       token;
    logic                                         drain;
    logic                                         hdr_granted;
    logic                                         hdr_valid;
    logic                                         seen;
    logic                                         hdr4;
    logic                                         inline_body;
    logic                                         cfg_write;
    logic [BEAT_CNT_W-1:0]                        beats;
    logic [QPS_DWORDS_W-1:0]                      last_dwords;
    logic                                         tail_seen;
    qps_tail_e                                    state;
    logic [QPS_LCOUNT_W-1:0]                      count;
    logic [QPS_MAX_TLP_LINES-1:0][QPS_LINE_W-1:0] lines;
    logic [QPS_LCOUNT_W-1:0]                      issued;
    logic [QPS_LCOUNT_W-1:0]                      responded;
    logic [QPS_LCOUNT_W-1:0]                      consumed;
    logic [QPS_LCOUNT_W-1:0]                      freed;
    logic                                         done;
    logic                                         lost;
  } ctx_t;

  // Flags and counters of a context, reset
  typedef struct packed {
    logic                    drain;
    logic                    hdr_granted;
    logic                    hdr_valid;
    logic                    seen;
    logic                    tail_seen;
    qps_tail_e               state;
    logic [QPS_LCOUNT_W-1:0] count;
    logic [QPS_LCOUNT_W-1:0] issued;
    logic [QPS_LCOUNT_W-1:0] responded;
    logic [QPS_LCOUNT_W-1:0] consumed;
    logic [QPS_LCOUNT_W-1:0] freed;
    logic                    done;
    logic                    lost;
  } ctx_state_t;

  // Token and header fields of a context, written before they are read
  typedef struct packed {
    logic [QPS_SRC_W-1:0]                         src;
    qps_class_e                                   cls;
    token_t                                       token;
    logic                                         hdr4;
    logic                                         inline_body;
    logic                                         cfg_write;
    logic [BEAT_CNT_W-1:0]                        beats;
    logic [QPS_DWORDS_W-1:0]                      last_dwords;
    logic [QPS_MAX_TLP_LINES-1:0][QPS_LINE_W-1:0] lines;
  } ctx_data_t;

  typedef struct packed {
    logic [QPS_LINE_BITS-1:0] data;
    logic [CTX_W-1:0]         ctx;
  } lb_entry_t;

  // The wrap bit of a ring pointer only tells full from empty
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CTX_W-1:0] slot(logic [PTR_W-1:0] ptr);
    return ptr[CTX_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic bad_state(qps_tail_e state);
    return state != QPS_TAIL_OPEN && state != QPS_TAIL_GOOD;
  endfunction

  // Context ring
  logic [   CTX_DEPTH-1:0] ctx_valid;
  ctx_state_t              ctx_state      [CTX_DEPTH];
  ctx_data_t               ctx_data       [CTX_DEPTH];
  ctx_t                    ctx            [CTX_DEPTH];
  logic [QPS_HDR_BITS-1:0] ctx_hdr        [CTX_DEPTH];
  logic [            31:0] ctx_inline     [CTX_DEPTH];
  logic [       PTR_W-1:0] alloc_ptr;
  logic [       PTR_W-1:0] head_ptr;
  logic [       PTR_W-1:0] hdr_ptr;
  logic [       PTR_W-1:0] fetch_ptr;
  logic [       PTR_W-1:0] build_ptr;
  logic                    retire;
  logic [       PTR_W-1:0] alloc_ptr_next;
  logic [       PTR_W-1:0] head_ptr_next;

  assign alloc_ptr_next = alloc_ptr + PTR_W'(pick_valid);
  assign head_ptr_next  = head_ptr + PTR_W'(retire);

  // Join the two halves of each context
  always_comb begin
    for (int i = 0; i < CTX_DEPTH; i++) begin
      ctx[i].src = ctx_data[i].src;
      ctx[i].cls = ctx_data[i].cls;
      ctx[i].token = ctx_data[i].token;
      ctx[i].drain = ctx_state[i].drain;
      ctx[i].hdr_granted = ctx_state[i].hdr_granted;
      ctx[i].hdr_valid = ctx_state[i].hdr_valid;
      ctx[i].seen = ctx_state[i].seen;
      ctx[i].hdr4 = ctx_data[i].hdr4;
      ctx[i].inline_body = ctx_data[i].inline_body;
      ctx[i].cfg_write = ctx_data[i].cfg_write;
      ctx[i].beats = ctx_data[i].beats;
      ctx[i].last_dwords = ctx_data[i].last_dwords;
      ctx[i].tail_seen = ctx_state[i].tail_seen;
      ctx[i].state = ctx_state[i].state;
      ctx[i].count = ctx_state[i].count;
      ctx[i].lines = ctx_data[i].lines;
      ctx[i].issued = ctx_state[i].issued;
      ctx[i].responded = ctx_state[i].responded;
      ctx[i].consumed = ctx_state[i].consumed;
      ctx[i].freed = ctx_state[i].freed;
      ctx[i].done = ctx_state[i].done;
      ctx[i].lost = ctx_state[i].lost;
    end
  end

  // Header reads and the fields the beat stage needs
  logic                    hdr_grant;
  logic                    hdr_load;
  logic                    hdr_pending;
  logic [       CTX_W-1:0] hreq_ctx;
  logic                    hrsp_now;
  logic [       CTX_W-1:0] hrsp_ctx;
  hdr_rd_rsp_t             hrsp;
  logic [QPS_HDR_BITS-1:0] rsp_hdr;
  logic                    rsp_hdr4;
  logic [            11:0] rsp_body;
  logic [  BEAT_CNT_W-1:0] rsp_beats;
  logic [QPS_DWORDS_W-1:0] rsp_last;
  logic                    rsp_cfg_write;

  assign hdr_pending = hdr_ptr != alloc_ptr;

  qps_egress_header #(
      .CFG(CFG),
      .PORT(PORT),
      .CTX_DEPTH(CTX_DEPTH),
      .BEAT_CNT_W(BEAT_CNT_W),
      .hdr_rd_req_t(hdr_rd_req_t),
      .hdr_rd_rsp_t(hdr_rd_rsp_t)
  ) u_header (
      .clk(clk),
      .rst_n(rst_n),
      .pick_valid(pick_valid),
      .pick_src(pick_src),
      .pick_entry(pick_token.entry),
      .hdr_pending(hdr_pending),
      .pending_ctx(slot(hdr_ptr)),
      .pending_src(ctx[slot(hdr_ptr)].src),
      .pending_entry(ctx[slot(hdr_ptr)].token.entry),
      .hdr_rd_req(hdr_rd_req),
      .hdr_rd_gnt(hdr_rd_gnt),
      .hdr_rd_rsp(hdr_rd_rsp),
      .rsp_src(ctx[hrsp_ctx].src),
      .hdr_grant(hdr_grant),
      .hdr_load(hdr_load),
      .hreq_ctx(hreq_ctx),
      .hrsp_now(hrsp_now),
      .hrsp_ctx(hrsp_ctx),
      .hrsp(hrsp),
      .rsp_hdr(rsp_hdr),
      .rsp_hdr4(rsp_hdr4),
      .rsp_body(rsp_body),
      .rsp_beats(rsp_beats),
      .rsp_last(rsp_last),
      .rsp_cfg_write(rsp_cfg_write)
  );

  // Live-context snoop from the header grant until the tail is final
  logic  [CTX_DEPTH-1:0] snoop_hit;
  live_t                 snoop_live[CTX_DEPTH];

  always_comb begin
    for (int i = 0; i < CTX_DEPTH; i++) begin
      snoop_live[i] = live_in[(32'(ctx[i].src)<NPORTS)?PORT_IDX_W'(ctx[i].src) : '0];
      snoop_hit[i] = ctx_valid[i] && 32'(ctx[i].src) < NPORTS && !ctx[i].tail_seen
          && (ctx[i].hdr_granted || (hdr_grant && hreq_ctx == CTX_W'(i)))
          && snoop_live[i].active && snoop_live[i].entry == ctx[i].token.entry;
    end
  end

  // Line reads with lookahead
  logic                      lreq_valid;
  logic [         CTX_W-1:0] lreq_ctx;
  logic [    LB_COUNT_W-1:0] lb_used;
  logic                      line_grant;
  logic                      fetch_exists;
  logic                      fetch_skip;
  logic                      fetch_issue;
  logic                      fetch_advance;
  logic [         CTX_W-1:0] fetch_ctx;
  logic                      lrsp_now;
  logic [         CTX_W-1:0] lrsp_ctx;
  logic                      free_now;

  assign fetch_ctx = slot(fetch_ptr);
  assign fetch_exists = fetch_ptr != alloc_ptr;

  always_comb begin
    // Each stage reads only some fields of its context
    /* verilator lint_off UNUSEDSIGNAL */
    ctx_t fc;
    /* verilator lint_on UNUSEDSIGNAL */
    fc = ctx[fetch_ctx];
    fetch_skip = fc.issued == fc.token.lines || fc.done || fc.drain ||
        (fc.tail_seen && bad_state(fc.state));
    fetch_issue = open && fetch_exists && !fetch_skip && fc.issued < fc.count
        && lb_used < LB_COUNT_W'(LINE_BUF) && (!lreq_valid || line_grant);
    fetch_advance = fetch_exists
        && (fetch_skip || (fetch_issue && fc.issued + 1'b1 == fc.token.lines));
    free_now = lrsp_now && !ctx[lrsp_ctx].done && !ctx[lrsp_ctx].token.shared
        && ctx[lrsp_ctx].cls != QPS_CLS_NP;
  end

  // Line buffer
  lb_entry_t                          lb_head;
  logic                               lb_empty;
  logic                               lb_pop;
  logic                               lb_discard;
  logic                               build_pop;
  logic      [$clog2(LINE_BUF+1)-1:0] lb_count;

  assign lb_discard = !lb_empty && ctx[lb_head.ctx].done;
  assign lb_pop = lb_discard || build_pop;

  qps_egress_line #(
      .CTX_DEPTH(CTX_DEPTH),
      .LINE_BUF(LINE_BUF),
      .line_ref_t(line_ref_t),
      .line_rd_rsp_t(line_rd_rsp_t)
  ) u_line (
      .clk(clk),
      .rst_n(rst_n),
      .fetch_issue(fetch_issue),
      .fetch_ctx(fetch_ctx),
      .fetch_line(ctx[fetch_ctx].lines[ctx[fetch_ctx].issued]),
      .lreq_valid(lreq_valid),
      .lreq_ctx(lreq_ctx),
      .line_grant(line_grant),
      .lb_used(lb_used),
      .lrsp_now(lrsp_now),
      .lrsp_ctx(lrsp_ctx),
      .free_now(free_now),
      .lb_data(lb_head.data),
      .lb_ctx(lb_head.ctx),
      .lb_empty(lb_empty),
      .lb_count(lb_count),
      .lb_pop(lb_pop),
      .line_rd_req(line_rd_req),
      .line_rd_gnt(line_rd_gnt),
      .line_rd_rsp(line_rd_rsp),
      .line_free(line_free)
  );

  // Beat stage
  logic             build_started;
  logic [CTX_W-1:0] build_ctx;
  logic             build_exists;
  logic             build_advance;
  logic             deliver;
  logic             deliver_miss;
  logic             bad_release;
  logic [CTX_W-1:0] bad_ctx;
  logic             nullify_owed;

  assign build_ctx = slot(build_ptr);
  assign build_exists = build_ptr != alloc_ptr;

  qps_egress_build #(
      .CFG(CFG),
      .PORT(PORT),
      .CTX_DEPTH(CTX_DEPTH),
      .LINE_BUF(LINE_BUF),
      .BEAT_CNT_W(BEAT_CNT_W),
      .ctx_t(ctx_t)
  ) u_build (
      .clk(clk),
      .rst_n(rst_n),
      .open(open),
      .closing(closing),
      .link_up(link_up),
      .ctx_valid(ctx_valid),
      .ctx(ctx),
      .ctx_hdr(ctx_hdr),
      .ctx_inline(ctx_inline),
      .head_ctx(slot(head_ptr)),
      .build_ctx(build_ctx),
      .build_exists(build_exists),
      .lreq_valid(lreq_valid),
      .lreq_ctx(lreq_ctx),
      .lb_empty(lb_empty),
      .lb_ctx(lb_head.ctx),
      .lb_data(lb_head.data),
      .lb_count(lb_count),
      .beat_load(beat_load),
      .beat_sop(beat_sop),
      .beat_eop(beat_eop),
      .beat_nullify(beat_nullify),
      .beat_first(beat_first),
      .beat_half(beat_half),
      .beat_use_line(beat_use_line),
      .beat_use_inline(beat_use_inline),
      .beat_hdr4(beat_hdr4),
      .beat_line_done(beat_line_done),
      .beat_dwords(beat_dwords),
      .beat_ctx(beat_ctx),
      .beat_hdr(beat_hdr),
      .beat_inline(beat_inline),
      .beat_line(beat_line),
      .beat_ready(beat_ready),
      .accept(accept),
      .accept_eop(accept_eop),
      .accept_nullify(accept_nullify),
      .accept_ctx(accept_ctx),
      .build_pop(build_pop),
      .build_advance(build_advance),
      .build_started(build_started),
      .nullify_owed(nullify_owed),
      .deliver(deliver),
      .deliver_miss(deliver_miss),
      .bad_release(bad_release),
      .bad_ctx(bad_ctx)
  );

  // Unwind of a closed port, one context per cycle from the oldest
  logic                          release_valid;
  logic [         QPS_SRC_W-1:0] release_store;
  logic [       QPS_ENTRY_W-1:0] release_entry;
  logic [      QPS_LCOUNT_W-1:0] release_freed;
  logic                          release_abandoned;
  logic                          gen_valid;
  logic [        QPS_PORT_W-1:0] gen_src;
  logic [       QPS_ENTRY_W-1:0] gen_entry;
  qps_cpl_status_e               gen_status;
  logic                          gen_passes_posted;
  logic                          log_valid;
  logic [        QPS_PORT_W-1:0] log_port;
  logic [      QPS_HDR_BITS-1:0] log_hdr;
  logic [CTX_W-1:0] head_ctx;
  logic             head_exists;
  logic             unwind;
  logic             unwind_gen;
  logic             unwind_log;
  logic             gen_busy;
  logic             gen_fresh;
  logic             tx_idle;
  logic             unwind_ready;

  assign head_ctx = slot(head_ptr);
  assign head_exists = head_ptr != alloc_ptr;
  assign gen_busy = gen_valid && !gen_req_ready;
  assign tx_idle = !tx_busy && !build_started && !nullify_owed;

  // Every request goes to the generator, which waits for its tail. Only a request waits for a
  // busy generator. An unwound context with no line in flight or buffered retires in the same
  // cycle, so that a closed port drains close to one token per cycle. An open port unwinds a
  // stale context only in a cycle without another release, because the release port is shared.
  always_comb begin
    // Each stage reads only some fields of its context
    /* verilator lint_off UNUSEDSIGNAL */
    ctx_t hc;
    /* verilator lint_on UNUSEDSIGNAL */
    hc = ctx[head_ctx];
    unwind_ready = head_exists && !hc.done && hc.hdr_valid && hc.issued == hc.responded
        && !(gen_busy && hc.cls == QPS_CLS_NP);
    unwind = unwind_ready && (closing ? tx_idle : (hc.drain && !deliver && !bad_release));
    unwind_gen = unwind && hc.cls == QPS_CLS_NP;
    unwind_log = unwind && !unwind_gen && hc.tail_seen && hc.state == QPS_TAIL_GOOD
        && !hc.token.shared;
    retire = head_exists && (hc.done || unwind) && hc.consumed == hc.issued;
  end

  // Release, restore, answer and record

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid <= 1'b0;
      restore_valid <= 1'b0;
      gen_valid <= 1'b0;
      gen_fresh <= 1'b0;
      log_valid <= 1'b0;
    end else begin
      release_valid <= deliver || bad_release || (unwind && !unwind_gen);
      restore_valid <= (bad_release && !ctx[bad_ctx].drain) || (unwind && !ctx[head_ctx].drain);
      if (unwind_gen) begin
        gen_valid <= 1'b1;
        gen_fresh <= !ctx[head_ctx].token.stale;
      end else if (gen_req_ready) begin
        gen_valid <= 1'b0;
        gen_fresh <= 1'b0;
      end
      log_valid <= unwind_log;
    end
  end

  always_ff @(posedge clk) begin
    if (deliver) begin
      release_store <= ctx[accept_ctx].src;
      release_entry <= ctx[accept_ctx].token.entry;
      release_freed <= ctx[accept_ctx].freed;
      release_abandoned <= 1'b0;
    end else if (bad_release) begin
      release_store <= ctx[bad_ctx].src;
      release_entry <= ctx[bad_ctx].token.entry;
      release_freed <= ctx[bad_ctx].freed + QPS_LCOUNT_W'(free_now && lrsp_ctx == bad_ctx);
      release_abandoned <= 1'b0;
    end else if (unwind && !unwind_gen) begin
      release_store <= ctx[head_ctx].src;
      release_entry <= ctx[head_ctx].token.entry;
      release_freed <= ctx[head_ctx].freed;
      release_abandoned <= !ctx[head_ctx].tail_seen;
    end

    if (bad_release) begin
      restore_cls  <= ctx[bad_ctx].cls;
      restore_data <= ctx[bad_ctx].token.data_credits;
    end else if (unwind) begin
      restore_cls  <= ctx[head_ctx].cls;
      restore_data <= ctx[head_ctx].token.data_credits;
    end

    if (unwind_gen) begin
      gen_src <= QPS_PORT_W'(ctx[head_ctx].src);
      gen_entry <= ctx[head_ctx].token.entry;
      if (ctx[head_ctx].token.stale)
        gen_status <= ctx[head_ctx].token.stale_ca ? QPS_CPL_CA : QPS_CPL_UR;
      else gen_status <= contain_ca ? QPS_CPL_CA : QPS_CPL_UR;
      gen_passes_posted <= ctx[head_ctx].cfg_write;
    end

    if (unwind_log) begin
      log_port <= (32'(ctx[head_ctx].src) == GEN) ? GEN_LOG_PORT : QPS_PORT_W'(ctx[head_ctx].src);
      log_hdr  <= ctx_hdr[head_ctx];
    end
  end

  always_comb begin
    release_out = '0;
    release_out.valid = release_valid;
    release_out.store = release_store;
    release_out.entry = release_entry;
    release_out.freed = release_freed;
    release_out.abandoned = release_abandoned;

    gen_req = '0;
    gen_req.valid = gen_valid;
    gen_req.src = gen_src;
    gen_req.entry = gen_entry;
    gen_req.status = gen_status;
    gen_req.passes_posted = gen_passes_posted;

    log_rec = '0;
    log_rec.valid = log_valid;
    log_rec.port = log_port;
    log_rec.reason = QPS_RSN_PORT_CLOSED;
    log_rec.hdr = log_hdr;
  end

  // Context state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid <= '0;
      for (int i = 0; i < CTX_DEPTH; i++) ctx_state[i] <= '0;
    end else begin
      for (int i = 0; i < CTX_DEPTH; i++) begin
        if (pick_valid && slot(alloc_ptr) == CTX_W'(i)) begin
          ctx_valid[i] <= 1'b1;
          ctx_state[i] <= '0;
          ctx_state[i].drain <= pick_drain;
          ctx_state[i].state <= QPS_TAIL_OPEN;
        end else begin
          if (hdr_grant && hreq_ctx == CTX_W'(i)) ctx_state[i].hdr_granted <= 1'b1;

          if (snoop_hit[i]) begin
            ctx_state[i].seen <= 1'b1;
            ctx_state[i].count <= snoop_live[i].count;
            ctx_state[i].state <= snoop_live[i].state;
            ctx_state[i].tail_seen <= snoop_live[i].state != QPS_TAIL_OPEN;
          end

          if (hrsp_now && hrsp_ctx == CTX_W'(i)) begin
            ctx_state[i].hdr_valid <= 1'b1;
            if (32'(ctx[i].src) == GEN) begin
              // Generator entries are complete when enqueued
              ctx_state[i].tail_seen <= 1'b1;
              ctx_state[i].state <= QPS_TAIL_GOOD;
              ctx_state[i].count <= '0;
            end else if (hrsp.final_valid && !ctx[i].tail_seen) begin
              ctx_state[i].tail_seen <= 1'b1;
              ctx_state[i].state <= hrsp.lines.state;
              ctx_state[i].count <= hrsp.lines.count;
            end
          end

          if (fetch_issue && fetch_ctx == CTX_W'(i))
            ctx_state[i].issued <= ctx_state[i].issued + 1'b1;
          if (lrsp_now && lrsp_ctx == CTX_W'(i)) begin
            ctx_state[i].responded <= ctx_state[i].responded + 1'b1;
            if (free_now) ctx_state[i].freed <= ctx_state[i].freed + 1'b1;
          end
          if (lb_pop && lb_head.ctx == CTX_W'(i))
            ctx_state[i].consumed <= ctx_state[i].consumed + 1'b1;

          if ((deliver && accept_ctx == CTX_W'(i)) || (bad_release && bad_ctx == CTX_W'(i))
              || (unwind && head_ctx == CTX_W'(i)))
            ctx_state[i].done <= 1'b1;
          if (deliver_miss && accept_ctx == CTX_W'(i)) ctx_state[i].lost <= 1'b1;

          if (retire && head_ctx == CTX_W'(i)) ctx_valid[i] <= 1'b0;
        end
      end
    end
  end

  // Context data, header copy and inline dword
  always_ff @(posedge clk) begin
    for (int i = 0; i < CTX_DEPTH; i++) begin
      if (pick_valid && slot(alloc_ptr) == CTX_W'(i)) begin
        ctx_data[i].src   <= pick_src;
        ctx_data[i].cls   <= pick_cls;
        ctx_data[i].token <= pick_token;
      end else begin
        if (snoop_hit[i]) ctx_data[i].lines <= snoop_live[i].lines;

        if (hrsp_now && hrsp_ctx == CTX_W'(i)) begin
          ctx_data[i].hdr4 <= rsp_hdr4;
          ctx_data[i].beats <= rsp_beats;
          ctx_data[i].last_dwords <= rsp_last;
          ctx_data[i].inline_body <= ctx[i].token.lines == '0 && rsp_body == 12'd1;
          ctx_data[i].cfg_write <= rsp_cfg_write;
          if (32'(ctx[i].src) != GEN && hrsp.final_valid && !ctx[i].tail_seen)
            ctx_data[i].lines <= hrsp.lines.lines;
        end
      end

      if (hrsp_now && hrsp_ctx == CTX_W'(i)) begin
        ctx_hdr[i] <= hrsp.hdr.hdr;
        ctx_inline[i] <= hrsp.hdr.inline_dw;
      end
    end
  end

  // Ring pointers; a pointer resting on a retiring context moves with the head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr <= '0;
      head_ptr <= '0;
      hdr_ptr <= '0;
      fetch_ptr <= '0;
      build_ptr <= '0;
      room <= 1'b0;
    end else begin
      alloc_ptr <= alloc_ptr_next;
      head_ptr  <= head_ptr_next;
      if (hdr_load || (retire && hdr_ptr == head_ptr)) hdr_ptr <= hdr_ptr + 1'b1;
      if (fetch_advance || (retire && fetch_ptr == head_ptr)) fetch_ptr <= fetch_ptr + 1'b1;
      if (build_advance || (retire && build_ptr == head_ptr)) build_ptr <= build_ptr + 1'b1;
      room <= (alloc_ptr_next - head_ptr_next) < PTR_W'(CTX_DEPTH);
    end
  end

  // Track fresh contexts and what they leave behind
  always_comb begin
    fresh_held = 1'b0;
    for (int i = 0; i < CTX_DEPTH; i++) if (ctx_valid[i] && !ctx[i].token.stale) fresh_held = 1'b1;
  end

  assign fresh_idle = !fresh_held && !tx_busy && !nullify_owed && !(gen_valid && gen_fresh);

`ifndef SYNTHESIS
  logic [PTR_W-1:0] ring_count;
  assign ring_count = alloc_ptr - head_ptr;

  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> ring_count < PTR_W'(CTX_DEPTH))
  else $error("qps_egress_fetch: pick into a full ring");
  assert property (@(posedge clk) disable iff (!rst_n)
      hrsp_now |-> hrsp.valid && 32'(hrsp.reader) == PORT)
  else $error("qps_egress_fetch: header response missing");
  assert property (@(posedge clk) disable iff (!rst_n)
      hrsp_now && !hrsp.final_valid && 32'(ctx[hrsp_ctx].src) != GEN |->
      ctx[hrsp_ctx].seen || snoop_hit[hrsp_ctx])
  else $error("qps_egress_fetch: tail not recorded and entry not live at the grant");
  assert property (@(posedge clk) disable iff (!rst_n)
      hrsp_now && 32'(ctx[hrsp_ctx].src) == GEN |-> ctx[hrsp_ctx].token.lines == '0)
  else $error("qps_egress_fetch: generator TLP with lines");
  assert property (@(posedge clk) disable iff (!rst_n)
      hrsp_now && ctx[hrsp_ctx].token.lines == '0 |-> rsp_body <= 12'd1)
  else $error("qps_egress_fetch: body without lines");
  assert property (@(posedge clk) disable iff (!rst_n)
      hrsp_now && ctx[hrsp_ctx].token.lines != '0 |->
      ctx[hrsp_ctx].token.lines == qps_payload_lines(
      qps_hdr_payload_dw(rsp_hdr), qps_hdr_td(rsp_hdr)
  ))
  else $error("qps_egress_fetch: token line count does not match the header");
  assert property (@(posedge clk) disable iff (!rst_n) gen_req.valid && !gen_req_ready |=> gen_req.valid && $stable(
      gen_req
  ))
  else $error("qps_egress_fetch: generator request changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) accept && accept_eop && !accept_nullify |-> !ctx[accept_ctx].done)
  else $error("qps_egress_fetch: eop of a context already ended");
  assert property (@(posedge clk) disable iff (!rst_n) accept && !accept_nullify |-> !ctx[accept_ctx].token.stale)
  else $error("qps_egress_fetch: stale token reached the link");
  assert property (@(posedge clk) disable iff (!rst_n) fetch_issue |-> !ctx[fetch_ctx].drain)
  else $error("qps_egress_fetch: line read for a drained token");
  for (genvar i = 0; i < CTX_DEPTH; i++) begin : g_ctx_check
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_valid[i] |-> ctx[i].freed <= ctx[i].responded && ctx[i].responded <= ctx[i].issued
        && ctx[i].consumed <= ctx[i].responded && ctx[i].issued <= ctx[i].token.lines)
    else $error("qps_egress_fetch: line counters out of order");
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_valid[i] && (ctx[i].token.shared || ctx[i].cls == QPS_CLS_NP) |-> ctx[i].freed == '0)
    else $error("qps_egress_fetch: line freed for a shared token or a request");
    assert property (@(posedge clk) disable iff (!rst_n) ctx_valid[i] && ctx[i].token.stale |-> ctx[i].drain)
    else $error("qps_egress_fetch: stale token picked for the link");
  end
`endif

endmodule
