// Egress port

module qps_egress
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter type enq_t = qps_enq_t,
    parameter type takeback_req_t = qps_takeback_req_t,
    parameter type takeback_rsp_t = qps_takeback_rsp_t,
    parameter type live_t = qps_live_t,
    parameter type hdr_rd_req_t = qps_hdr_rd_req_t,
    parameter type hdr_rd_rsp_t = qps_hdr_rd_rsp_t,
    parameter type release_t = qps_release_t,
    parameter type line_ref_t = qps_line_ref_t,
    parameter type line_rd_rsp_t = qps_line_rd_rsp_t,
    parameter type gen_req_t = qps_gen_req_t,
    parameter type log_rec_t = qps_log_rec_t,
    parameter type intx_evt_t = qps_intx_evt_t,
    localparam int unsigned WIDTH = qps_port_width(CFG, PORT),
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned NSRC = NPORTS + 1
) (
    input logic clk,
    input logic rst_n,

    // Transmit to the DLL
    output logic                    tx_valid,
    input  logic                    tx_ready,
    output logic                    tx_sop,
    output logic                    tx_eop,
    output logic                    tx_nullify,
    output logic [       WIDTH-1:0] tx_data,
    output logic [QPS_DWORDS_W-1:0] tx_dwords,
    input  logic                    link_up,

    // Partner credits
    input qps_fc_t     fc_limit,
    input qps_fc_inf_t fc_inf,
    input logic        fc_limit_valid,

    // Port state and settings
    input  logic            port_open,
    output logic            drained,
    output logic            stalled,
    input  qps_snap_t       snap,
    input  logic      [3:0] link_speed[NPORTS],
    input  logic      [5:0] link_width[NPORTS],

    // Tokens from every source, take-back from every ingress
    input  enq_t          enq_in      [  NSRC],
    input  takeback_req_t takeback_req[NPORTS],
    output takeback_rsp_t takeback_rsp[NPORTS],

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

    // Requests of a closed port, and drop records
    output gen_req_t gen_req,
    input  logic     gen_req_ready,
    output log_rec_t log_rec,

    // INTx messages consumed at the head of the posted path (upstream port only)
    output intx_evt_t intx_evt,

    // Closed by containment, so requests get CPL_CA answers; tie to 0 for UR
    input logic port_contained
);

  localparam int unsigned CTX_DEPTH = 4;
  localparam int unsigned LINE_BUF = (WIDTH == QPS_LINE_BITS) ? 8 : 5;
  localparam int unsigned CTX_W = $clog2(CTX_DEPTH);
  localparam int unsigned STALL_W = 24;

  // Order queue
  logic       [QPS_CLASSES-1:0] pop          [NSRC];
  logic       [QPS_CLASSES-1:0] head_valid   [NSRC];
  qps_token_t                   head_token   [NSRC] [QPS_CLASSES];
  logic       [QPS_CLASSES-1:0] head_order_ok[NSRC];
  logic       [QPS_CLASSES-1:0] head_removed [NSRC];
  logic                         queue_empty;
  logic                         queue_fresh;
  enq_t                         enq_stamped  [NSRC];
  logic                         contain_ca;
  logic                         closed_ca_q;
  logic                         drain_ca;
  logic       [QPS_CLASSES-1:0] sched_pop    [NSRC];
  logic       [QPS_CLASSES-1:0] sched_valid  [NSRC];
  logic       [QPS_CLASSES-1:0] consume_pop  [NSRC];
  logic                         consume_idle;

  // Stamp each token with the port state of its enqueue cycle
  assign contain_ca = port_contained && snap[PORT].contain_cpl_ca;

  // Keep CA for fresh requests drained after the release of a contained port, because the
  // release can come before the drain has handed every request to the generator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) closed_ca_q <= 1'b0;
    else closed_ca_q <= !port_open && (closed_ca_q || contain_ca);
  end

  assign drain_ca = closed_ca_q || contain_ca;

  always_comb begin
    for (int s = 0; s < NSRC; s++) begin
      enq_stamped[s] = enq_in[s];
      enq_stamped[s].token.stale = !port_open;
      enq_stamped[s].token.stale_ca = !port_open && contain_ca;
    end
  end

  qps_order_queue #(
      .CFG(CFG),
      .PORT(PORT),
      .enq_t(enq_t),
      .takeback_req_t(takeback_req_t),
      .takeback_rsp_t(takeback_rsp_t),
      .token_t(qps_token_t)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .enq_in(enq_stamped),
      .takeback_req(takeback_req),
      .takeback_rsp(takeback_rsp),
      .pop(pop),
      .head_valid(head_valid),
      .head_token(head_token),
      .head_order_ok(head_order_ok),
      .head_removed(head_removed),
      .empty(queue_empty),
      .fresh(queue_fresh)
  );

  // Open, or closing until every fresh TLP picked has been unwound
  logic closed_q;
  logic open;
  logic closing;
  logic fetch_fresh;
  logic fetch_idle;

  assign open = port_open && (!closed_q || fetch_idle);
  assign closing = !open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) closed_q <= 1'b1;
    else closed_q <= closing;
  end

  // Stale tokens never hold the port closed. A token enqueued in the cycle the port opens is
  // already fresh, so drained is taken from the current state.
  assign drained = !port_open && !queue_fresh && fetch_idle && consume_idle;

  // Scheduler
  logic                         pick_valid;
  logic                         pick_drain;
  logic       [  QPS_SRC_W-1:0] pick_src;
  qps_class_e                   pick_cls;
  qps_token_t                   pick_token;
  logic                         room;
  logic                         restore_valid;
  qps_class_e                   restore_cls;
  logic       [QPS_DCRED_W-1:0] restore_data;

  qps_egress_sched #(
      .CFG(CFG),
      .PORT(PORT),
      .token_t(qps_token_t),
      .live_t(live_t)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid(sched_valid),
      .head_token(head_token),
      .head_order_ok(head_order_ok),
      .head_removed(head_removed),
      .pop(sched_pop),
      .pick_valid(pick_valid),
      .pick_drain(pick_drain),
      .pick_src(pick_src),
      .pick_cls(pick_cls),
      .pick_token(pick_token),
      .open(open),
      .closing(closing),
      .room(room),
      .live_in(live_in),
      .link_speed(link_speed),
      .link_width(link_width),
      .weights(snap[PORT].arb_weight),
      .fc_limit(fc_limit),
      .fc_inf(fc_inf),
      .fc_limit_valid(fc_limit_valid),
      .restore_valid(restore_valid),
      .restore_cls(restore_cls),
      .restore_data(restore_data)
  );

  // Fetch and beat control
  hdr_rd_req_t              fetch_hdr_req;
  release_t                 fetch_release;
  logic                     beat_load;
  logic                     beat_sop;
  logic                     beat_eop;
  logic                     beat_nullify;
  logic                     beat_first;
  logic                     beat_half;
  logic                     beat_use_line;
  logic                     beat_use_inline;
  logic                     beat_hdr4;
  logic                     beat_line_done;
  logic [ QPS_DWORDS_W-1:0] beat_dwords;
  logic [        CTX_W-1:0] beat_ctx;
  logic [ QPS_HDR_BITS-1:0] beat_hdr;
  logic [             31:0] beat_inline;
  logic [QPS_LINE_BITS-1:0] beat_line;
  logic                     beat_ready;
  logic                     accept;
  logic                     accept_eop;
  logic                     accept_nullify;
  logic [        CTX_W-1:0] accept_ctx;

  qps_egress_fetch #(
      .CFG(CFG),
      .PORT(PORT),
      .CTX_DEPTH(CTX_DEPTH),
      .LINE_BUF(LINE_BUF),
      .token_t(qps_token_t),
      .live_t(live_t),
      .hdr_rd_req_t(hdr_rd_req_t),
      .hdr_rd_rsp_t(hdr_rd_rsp_t),
      .release_t(release_t),
      .line_ref_t(line_ref_t),
      .line_rd_rsp_t(line_rd_rsp_t),
      .gen_req_t(gen_req_t),
      .log_rec_t(log_rec_t)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .pick_valid(pick_valid),
      .pick_drain(pick_drain),
      .pick_src(pick_src),
      .pick_cls(pick_cls),
      .pick_token(pick_token),
      .room(room),
      .open(open),
      .closing(closing),
      .contain_ca(drain_ca),
      .fresh_held(fetch_fresh),
      .fresh_idle(fetch_idle),
      .live_in(live_in),
      .hdr_rd_req(fetch_hdr_req),
      .hdr_rd_gnt(hdr_rd_gnt),
      .hdr_rd_rsp(hdr_rd_rsp),
      .release_out(fetch_release),
      .line_rd_req(line_rd_req),
      .line_rd_gnt(line_rd_gnt),
      .line_rd_rsp(line_rd_rsp),
      .line_free(line_free),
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
      .tx_busy(tx_valid),
      .accept(accept),
      .accept_eop(accept_eop),
      .accept_nullify(accept_nullify),
      .accept_ctx(accept_ctx),
      .link_up(link_up),
      .restore_valid(restore_valid),
      .restore_cls(restore_cls),
      .restore_data(restore_data),
      .gen_req(gen_req),
      .gen_req_ready(gen_req_ready),
      .log_rec(log_rec)
  );

  qps_egress_beat #(
      .WIDTH(WIDTH),
      .CTX_W(CTX_W)
  ) u_beat (
      .clk(clk),
      .rst_n(rst_n),
      .load(beat_load),
      .load_sop(beat_sop),
      .load_eop(beat_eop),
      .load_nullify(beat_nullify),
      .load_first(beat_first),
      .load_half(beat_half),
      .load_use_line(beat_use_line),
      .load_use_inline(beat_use_inline),
      .load_hdr4(beat_hdr4),
      .load_line_done(beat_line_done),
      .load_dwords(beat_dwords),
      .load_ctx(beat_ctx),
      .hdr(beat_hdr),
      .inline_dw(beat_inline),
      .line(beat_line),
      .ready(beat_ready),
      .tx_valid(tx_valid),
      .tx_ready(tx_ready),
      .tx_sop(tx_sop),
      .tx_eop(tx_eop),
      .tx_nullify(tx_nullify),
      .tx_data(tx_data),
      .tx_dwords(tx_dwords),
      .accept(accept),
      .accept_eop(accept_eop),
      .accept_nullify(accept_nullify),
      .accept_ctx(accept_ctx)
  );

  // INTx consumption at the head of the posted paths
  if (PORT == 0) begin : g_intx
    localparam int unsigned SRC_IDX_W = $clog2(NSRC);
    localparam int unsigned PORT_IDX_W = $clog2(NPORTS);

    typedef enum logic [2:0] {
      INTX_IDLE,
      INTX_TAIL,
      INTX_READ,
      INTX_WAIT,
      INTX_RELEASE
    } intx_state_e;

    intx_state_e                      state;
    logic        [   NPORTS-1:0]      candidate;
    logic        [   NPORTS-1:0]      choice;
    logic                             take;
    logic        [  QPS_SRC_W-1:0]    src;
    logic        [QPS_ENTRY_W-1:0]    entry;
    logic                             stale;
    logic        [QPS_HDR_RD_LAT-1:0] read_pipe;
    logic                             read_grant;
    logic                             tail_open;
    hdr_rd_rsp_t                      rsp;
    logic        [            7:0]    code;
    logic                             evt_valid;
    logic        [ QPS_PORT_W-1:0]    evt_port;
    logic        [            2:0]    evt_code;

    // Downstream posted heads holding an INTx message
    always_comb begin
      candidate = '0;
      for (int s = 1; s < NPORTS; s++)
      candidate[s] = head_valid[s][QPS_CLS_P] && head_token[s][QPS_CLS_P].intx
          && sched_pop[s] == '0;
      take = state == INTX_IDLE && candidate != '0;
    end

    qps_rr_arb #(
        .N(NPORTS)
    ) u_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(candidate),
        .advance(take),
        .grant(choice)
    );

    // Hide INTx heads from the scheduler
    always_comb begin
      for (int s = 0; s < NSRC; s++) begin
        sched_valid[s] = head_valid[s];
        if (s > 0 && s < NPORTS && head_token[s][QPS_CLS_P].intx)
          sched_valid[s][QPS_CLS_P] = 1'b0;
      end
    end

    // Pop the chosen message. This block stays apart from the one above,
    // because the choice depends on the scheduler's pops.
    always_comb begin
      for (int s = 0; s < NSRC; s++) begin
        consume_pop[s] = '0;
        if (s < NPORTS && take && choice[s]) consume_pop[s][QPS_CLS_P] = 1'b1;
      end
    end

    // Read the header once the tail of the message is final
    assign tail_open = live_in[PORT_IDX_W'(src)].active && live_in[PORT_IDX_W'(src)].entry == entry
        && live_in[PORT_IDX_W'(src)].state == QPS_TAIL_OPEN;
    assign read_grant = state == INTX_READ && !fetch_hdr_req.valid
        && hdr_rd_gnt[SRC_IDX_W'(src)];
    assign rsp = hdr_rd_rsp[SRC_IDX_W'(src)];
    assign code = qps_hdr_dw(rsp.hdr.hdr, 1)[7:0];

    always_comb begin
      hdr_rd_req = fetch_hdr_req;
      if (!fetch_hdr_req.valid && state == INTX_READ) begin
        hdr_rd_req = '0;
        hdr_rd_req.valid = 1'b1;
        hdr_rd_req.store = src;
        hdr_rd_req.entry = entry;
      end
    end

    // The fetch release has the port, so the consumed entry waits a cycle behind it
    always_comb begin
      release_out = fetch_release;
      if (!fetch_release.valid && state == INTX_RELEASE) begin
        release_out = '0;
        release_out.valid = 1'b1;
        release_out.store = src;
        release_out.entry = entry;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state <= INTX_IDLE;
        src <= '0;
        entry <= '0;
        stale <= 1'b0;
        read_pipe <= '0;
        evt_valid <= 1'b0;
      end else begin
        read_pipe <= {read_pipe[QPS_HDR_RD_LAT-2:0], read_grant};
        evt_valid <= 1'b0;
        case (state)
          INTX_IDLE: begin
            if (take) begin
              state <= INTX_TAIL;
              for (int s = 1; s < NPORTS; s++) begin
                if (choice[s]) begin
                  src   <= QPS_SRC_W'(s);
                  entry <= head_token[s][QPS_CLS_P].entry;
                  stale <= head_token[s][QPS_CLS_P].stale;
                end
              end
            end
          end
          INTX_TAIL: if (!tail_open) state <= INTX_READ;
          INTX_READ: if (read_grant) state <= INTX_WAIT;
          INTX_WAIT: begin
            // A tail still open at the read is read again once final
            if (read_pipe[QPS_HDR_RD_LAT-1]) begin
              if (!rsp.final_valid) state <= INTX_TAIL;
              else state <= INTX_RELEASE;
              evt_valid <= rsp.final_valid && rsp.lines.state == QPS_TAIL_GOOD;
            end
          end
          default: if (!fetch_release.valid) state <= INTX_IDLE;
        endcase
      end
    end

    // Event fields, undefined while valid is low
    always_ff @(posedge clk) begin
      if (read_pipe[QPS_HDR_RD_LAT-1]) begin
        evt_port <= QPS_PORT_W'(src);
        evt_code <= code[2:0];
      end
    end

    always_comb begin
      intx_evt = '0;
      intx_evt.valid = evt_valid;
      intx_evt.port = evt_port;
      intx_evt.intx = evt_code[1:0];
      intx_evt.level = !evt_code[2];
    end

    // A stale message being consumed does not hold a closed port
    assign consume_idle = state == INTX_IDLE || stale;

`ifndef SYNTHESIS
    assert property (@(posedge clk) disable iff (!rst_n)
        read_pipe[QPS_HDR_RD_LAT-1] |-> rsp.valid && 32'(rsp.reader) == PORT)
    else $error("qps_egress: INTx header response missing");
    assert property (@(posedge clk) disable iff (!rst_n)
        read_pipe[QPS_HDR_RD_LAT-1] && rsp.final_valid |-> code[7:3] == 5'b00100)
    else $error("qps_egress: consumed message is not Assert_INTx or Deassert_INTx");
`endif

  end else begin : g_no_intx
    assign sched_valid = head_valid;
    assign consume_pop = '{default: '0};
    assign consume_idle = 1'b1;
    assign hdr_rd_req = fetch_hdr_req;
    assign release_out = fetch_release;
    assign intx_evt = '0;

`ifndef SYNTHESIS
    for (genvar s = 0; s < NSRC; s++) begin : g_check
      for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_class
        assert property (@(posedge clk) disable iff (!rst_n)
            head_valid[s][c] |-> !head_token[s][c].intx)
        else $error("qps_egress: INTx message queued toward a downstream port");
      end
    end
`endif

  end

  for (genvar s = 0; s < NSRC; s++) begin : g_pop
    assign pop[s] = sched_pop[s] | consume_pop[s];
  end

  // Stall timer: open, a fresh TLP queued and no beat accepted
  logic [STALL_W-1:0] stall_count;
  logic [STALL_W-1:0] stall_limit;
  logic               waiting;

  assign stall_limit = snap[PORT].stall_timeout;
  assign waiting = open && (queue_fresh || fetch_fresh) && !accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_count <= '0;
      stalled <= 1'b0;
    end else begin
      if (!waiting) stall_count <= '0;
      else if (stall_count != '1) stall_count <= stall_count + 1'b1;
      stalled <= stall_limit != '0 && waiting && stall_count + 1'b1 >= stall_limit;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $rose(port_open) |-> $past(drained))
  else $error("qps_egress: port reopened before the egress drained");
  assert property (@(posedge clk) disable iff (!rst_n) beat_load && beat_sop |-> open)
  else $error("qps_egress: TLP started on a closed port");
  assert property (@(posedge clk) disable iff (!rst_n) queue_fresh |-> !queue_empty)
  else $error("qps_egress: fresh token counted in an empty queue");
  assert property (@(posedge clk) disable iff (!rst_n) !port_open && !queue_fresh |=> !queue_fresh)
  else $error("qps_egress: fresh token enqueued while the port was closed");
  assert property (@(posedge clk) disable iff (!rst_n) $rose(port_open) |-> !queue_fresh && !fetch_fresh)
  else $error("qps_egress: port reopened with a fresh token left");
`endif

endmodule
