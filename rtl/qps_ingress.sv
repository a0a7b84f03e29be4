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
    parameter type rx_event_t = qps_rx_event_t,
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
    output rx_event_t rx_event,

    // Containment triggers enabled on this port
    input logic poison_drop,
    input logic overflow_close,
    input logic malformed_close
);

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
    logic                    dwords_bad;
    logic                    fail_open;
    logic                    fail_cut;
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

  // Credit manager outputs used by the receive checks
  logic [QPS_CLASSES-1:0][HDR_W-1:0] hdr_alloc;
  logic [QPS_CLASSES-1:0][DATA_W-1:0] data_alloc;
  logic [QPS_CLASSES-1:0][HDR_W-1:0] hdr_in_use;
  logic store_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) store_ready <= 1'b0;
    else store_ready <= 1'b1;
  end

  // Receive stages 0 to 5
  logic closing;
  logic count3;
  qps_class_e sel_cls;
  logic [TLP_DATA_W-1:0] sel_credits;
  beat_t s5;
  info_t info5;
  logic [WIDTH-1:0] s5_data;
  logic drop_ahead;
  logic fail_next;
  logic rx_busy;

  qps_ingress_rx #(
      .CFG(CFG),
      .PORT(PORT),
      .route_req_t(route_req_t),
      .beat_t(beat_t),
      .info_t(info_t)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .rx_valid(rx_valid),
      .rx_sop(rx_sop),
      .rx_eop(rx_eop),
      .rx_nullify(rx_nullify),
      .rx_data(rx_data),
      .rx_dwords(rx_dwords),
      .link_up(link_up),
      .fc_valid(fc_valid),
      .contain_drop(contain_drop),
      .closing(closing),
      .max_payload(snap[PORT].max_payload),
      .hdr_alloc(hdr_alloc),
      .data_alloc(data_alloc),
      .count_valid(count3),
      .count_cls(sel_cls),
      .count_data(sel_credits),
      .route_req(route_req),
      .beat5(s5),
      .info5(info5),
      .data5(s5_data),
      .drop_ahead(drop_ahead),
      .fail_next(fail_next),
      .busy(rx_busy)
  );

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

  // A sop in stage 5 that fails the open TLP writes that TLP's record in this cycle, because its
  // trigger counts from the sop. The failed TLP returned its credits and ended any stored copy a
  // cycle earlier, while the sop was in stage 4. The new TLP was open at that trigger, so it is
  // caught in flight when the trigger is enabled.
  logic fail5;
  qps_reason_e fail_reason;
  logic fail_close;

  always_comb begin
    fail5 = s5.valid && s5.sop && s5.fail_open;
    fail_reason = QPS_RSN_MALFORMED;
    if (cur5.info.contained) fail_reason = QPS_RSN_CONTAINED;
    else if (s5.fail_cut) fail_reason = QPS_RSN_TRUNCATED;
    fail_close = PORT != 0 && fail5 && !cur5.info.contained && malformed_close;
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
        || contain_late || fail_close;
    fresh.poison = poison_hit;
    fresh.reason = QPS_RSN_OVERFLOW;
    if (route_rsp.target == QPS_TGT_DROP) fresh.reason = route_rsp.reason;
    if (!early_drop && !drop_ahead) begin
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
    caught_now = contain_late || (!s5.sop && caught5) || fail_close;
    detach = open5 && cur5.stored && (contain_late || fail_next) && !(s5.valid && s5.eop);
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
    else if (s5.dwords_bad || tlp5.info.type_bad) verdict_reason = QPS_RSN_MALFORMED;
    else if (tlp5.info.overflow) verdict_reason = QPS_RSN_OVERFLOW;
    else if (s5.length_bad || tlp5.info.malformed) verdict_reason = QPS_RSN_MALFORMED;
    else if (caught_now) verdict_reason = QPS_RSN_CONTAINED;
    else if (tlp5.poison) verdict_reason = QPS_RSN_POISONED;
    else verdict_drop = 1'b0;
  end

  // Tail decisions. A TLP caught in flight ends its stored copy at once as nullified, so that
  // every egress drops it and the store returns no credits. It then runs on unstored, and its
  // real tail returns the credits and writes the record. A TLP failed by the sop in stage 4 has
  // its real tail now, and its record follows with the sop.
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
    if (fail_next) begin
      drop_hdr[tlp5.info.cls]  = RET_HDR_W'(1);
      drop_data[tlp5.info.cls] = RET_DATA_W'(tlp5.info.credits);
    end else if (s5.valid && s5.eop && !s5.nullify) begin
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

  // Order the records of this cycle. At most two wait: one held from the last cycle and a new
  // one, or the record of a failed TLP and the tail record of the sop that failed it. They leave
  // in arrival order, because the receive events carry the triggers of both in their own cycle.
  typedef struct packed {
    logic                    valid;
    qps_reason_e             reason;
    logic [QPS_HDR_BITS-1:0] hdr;
  } record_t;

  record_t fail_rec;
  record_t tail_rec;
  record_t held;
  record_t older;
  record_t newer;
  logic held_valid;

  always_comb begin
    fail_rec = '{valid: fail5, reason: fail_reason, hdr: cur5.info.hdr};
    tail_rec = '{valid: tail_record, reason: tail_reason, hdr: tlp5.info.hdr};
    older = fail5 ? fail_rec : tail_rec;
    newer = '0;
    if (held_valid) begin
      newer = older;
      older = held;
      older.valid = 1'b1;
    end else if (fail5) begin
      newer = tail_rec;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_valid <= 1'b0;
    else held_valid <= newer.valid;
  end

  always_ff @(posedge clk) begin
    held <= newer;
  end

  // Receive events of the TLPs that end their checks in this cycle. A poisoned TLP counts once it
  // has passed rules 1 to 5, so only the reasons of those rules take it out, and a consumed TLP
  // without a record still counts.
  rx_event_t event_now;
  logic tail_end;
  logic tail_early;
  logic closes_now;

  always_comb begin
    tail_end = s5.valid && s5.eop && !s5.nullify && !fail_next;
    tail_early = tail_record && tail_reason inside {QPS_RSN_MALFORMED, QPS_RSN_OVERFLOW,
        QPS_RSN_CONTAINED, QPS_RSN_TRUNCATED};
    event_now = '0;
    event_now.poisoned = tail_end && tlp5.info.poisoned && !tail_early;
    event_now.poison_drop = tail_record && tlp5.poison && tail_reason == QPS_RSN_POISONED;
    event_now.overflow = tail_record && tail_reason == QPS_RSN_OVERFLOW;
    event_now.malformed = (fail5 && fail_reason != QPS_RSN_CONTAINED)
        || (tail_record && tail_reason inside {QPS_RSN_MALFORMED, QPS_RSN_TRUNCATED});
    closes_now = PORT != 0 && ((event_now.poison_drop && poison_drop)
        || (event_now.overflow && overflow_close) || (event_now.malformed && malformed_close));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rx_event <= '0;
    else rx_event <= event_now;
  end

  // Close the port from an enabled trigger until containment takes over
  logic [1:0] closing_wait;

  // Give up when contain_drop does not follow, which only a write to the trigger enables in
  // the trigger cycle can cause. Otherwise the port would drop everything while it stays open.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closing <= 1'b0;
      closing_wait <= '0;
    end else if (closes_now && !contain_drop) begin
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
      .closed_ready(!older.valid),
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
      log_valid  <= older.valid || closed_valid;
      log_reason <= older.valid ? older.reason : QPS_RSN_PORT_CLOSED;
    end
  end

  always_ff @(posedge clk) begin
    if (older.valid) log_hdr <= older.hdr;
    else if (closed_valid) log_hdr <= closed_hdr;
    log_closed_port <= closed_port;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) log_closed <= 1'b0;
    else log_closed <= !older.valid && closed_valid;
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
          && !rx_busy && !closing;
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

  // Stamp each TLP with the cycle of its sop on the receive port, five cycles before stage 5
  localparam int unsigned NENT = qps_port_entries(CFG, PORT);
  localparam int unsigned ENTRY_ADDR_W = $clog2(NENT);
  localparam int unsigned RX_STAGES = 5;
  localparam int unsigned ENQUEUE_BOUND = 32;
  localparam int unsigned NULLIFY_FREE_BOUND = 18;

  int unsigned cycle;
  int unsigned enq_stamp[NENT];
  int unsigned enq_peak;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  always_ff @(posedge clk) begin
    if (push) enq_stamp[ENTRY_ADDR_W'(alloc_entry)] <= cycle - RX_STAGES;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) enq_peak <= 0;
    else if (enq.valid && cycle - enq_stamp[ENTRY_ADDR_W'(enq.token.entry)] > enq_peak)
      enq_peak <= cycle - enq_stamp[ENTRY_ADDR_W'(enq.token.entry)];
  end

  // Tokens reach the order queues within the bound of the specification
  assert property (@(posedge clk) disable iff (!rst_n)
      enq.valid |-> cycle - enq_stamp[ENTRY_ADDR_W'(enq.token.entry)] <= ENQUEUE_BOUND)
  else
    $error(
        "qps_ingress: token of entry %0d queued %0d cycles after its sop",
        enq.token.entry,
        cycle - enq_stamp[ENTRY_ADDR_W'(enq.token.entry)]
    );

  // Follow every nullified entry from its eop in stage 5 until the store frees it. The age does
  // not count cycles in which a line of the port waits in the buffer skid before the entry's tail
  // is final, because that wait belongs to the skid bound of the buffer.
  logic null_tail;
  logic [1:0] line_offered;
  logic line_late;
  logic [QPS_ENTRY_W-1:0] null_entry;
  logic [NENT-1:0] null_held;
  int unsigned null_age[NENT];
  int unsigned null_lines[NENT];
  int unsigned uncounted_lines;
  int unsigned uncounted_peak;
  int unsigned null_free_peak;

  assign null_tail = tail_stored && tail_state == QPS_TAIL_NULLIFIED;
  assign null_entry = s5.sop ? alloc_entry : hdr_wr_entry;
  // Count the lines offered in the last two cycles, which the buffer reports without a wait
  assign line_late = lines_out > 4'(line_offered[0]) + 4'(line_offered[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) line_offered <= '0;
    else line_offered <= {line_offered[0], line_wr.valid};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      null_held <= '0;
      uncounted_peak <= 0;
      null_free_peak <= 0;
    end else begin
      for (int unsigned e = 0; e < NENT; e++) begin
        if (null_tail && 32'(null_entry) == e) begin
          null_held[e] <= 1'b1;
          null_age[e] <= 1;
          null_lines[e] <= 32'(tlp5.packs ? tail_lines : '0);
        end else if (null_held[e] && u_store.free_map[e]) begin
          null_held[e] <= 1'b0;
          if (null_age[e] - 1 > null_free_peak) null_free_peak <= null_age[e] - 1;
        end else if (!(line_late && !u_store.tail_done[e])) begin
          null_age[e] <= null_age[e] + 1;
        end
      end
      if (uncounted_lines > uncounted_peak) uncounted_peak <= uncounted_lines;
    end
  end

  // Count lines of nullified TLPs not yet freed. Lines that a reader freed count until its release.
  always_comb begin
    uncounted_lines = 32'(u_store.null_remaining) + 32'(u_store.null_flight_lines);
    for (int unsigned e = 0; e < NENT; e++) begin
      if (null_held[e] && !u_store.free_map[e] && null_lines[e] > 32'(u_store.freed[e]))
        uncounted_lines += null_lines[e] - 32'(u_store.freed[e]);
    end
  end

  for (genvar e = 0; e < NENT; e++) begin : g_nullified
    assert property (@(posedge clk) disable iff (!rst_n)
        (null_held[e] && !u_store.free_map[e]) |-> null_age[e] <= NULLIFY_FREE_BOUND)
    else $error("qps_ingress: nullified entry %0d held %0d cycles after its eop", e, null_age[e]);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      uncounted_lines <= qps_nullify_reserve(CFG, PORT))
  else
    $error(
        "qps_ingress: %0d lines of nullified TLPs held against a reserve of %0d",
        uncounted_lines,
        qps_nullify_reserve(CFG, PORT)
    );

  final
    $display(
        "qps_ingress: port %0d: tokens queued up to %0d cycles after sop, nullified entries freed up to %0d cycles after eop, up to %0d lines of nullified TLPs (reserve %0d)",
        PORT,
        enq_peak,
        null_free_peak,
        uncounted_peak,
        qps_nullify_reserve(CFG, PORT)
    );

  assert property (@(posedge clk) disable iff (!rst_n) lines_out <= 4'd12)
  else $error("qps_ingress: too many lines waiting for the buffer");

  // A TLP failed by a sop is open in stage 5 while the sop is in stage 4, and unstored after
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_next |-> (open5 || (s5.valid && s5.sop)) && !(s5.valid && s5.eop))
  else $error("qps_ingress: failing sop without an open TLP");
  assert property (@(posedge clk) disable iff (!rst_n) fail5 |-> !cur5.stored)
  else $error("qps_ingress: failed TLP still stored");
  assert property (@(posedge clk) disable iff (!rst_n) !(held_valid && fail5 && tail_record))
  else $error("qps_ingress: three records in one cycle");

  // Match the receive events with the records. A record waits at most one cycle, so its event
  // came in its own cycle or the one before, and an event finds its record leaving or held.
  logic own_record;
  logic record_malformed;
  logic record_overflow;
  logic record_poisoned;
  logic held_malformed;
  logic held_overflow;
  logic held_poisoned;

  always_comb begin
    own_record = log_valid && !log_closed;
    record_malformed = own_record && log_reason inside {QPS_RSN_MALFORMED, QPS_RSN_TRUNCATED};
    record_overflow = own_record && log_reason == QPS_RSN_OVERFLOW;
    record_poisoned = own_record && log_reason == QPS_RSN_POISONED;
    held_malformed = held_valid && held.reason inside {QPS_RSN_MALFORMED, QPS_RSN_TRUNCATED};
    held_overflow = held_valid && held.reason == QPS_RSN_OVERFLOW;
    held_poisoned = held_valid && held.reason == QPS_RSN_POISONED;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      record_malformed |-> rx_event.malformed || $past(rx_event.malformed))
  else $error("qps_ingress: malformed record without its event");
  assert property (@(posedge clk) disable iff (!rst_n)
      record_overflow |-> rx_event.overflow || $past(rx_event.overflow))
  else $error("qps_ingress: overflow record without its event");
  assert property (@(posedge clk) disable iff (!rst_n)
      record_poisoned |-> rx_event.poisoned || $past(rx_event.poisoned))
  else $error("qps_ingress: poisoned record without its event");
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_event.malformed |-> record_malformed || held_malformed)
  else $error("qps_ingress: malformed event without its record");
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_event.overflow |-> record_overflow || held_overflow)
  else $error("qps_ingress: overflow event without its record");
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_event.poison_drop |-> rx_event.poisoned && (record_poisoned || held_poisoned))
  else $error("qps_ingress: poisoned drop without its record");
  if (PORT == 0) begin : g_upstream_events
    assert property (@(posedge clk) disable iff (!rst_n) !rx_event.poison_drop)
    else $error("qps_ingress: poisoned drop on the upstream port");
  end
`endif

endmodule
