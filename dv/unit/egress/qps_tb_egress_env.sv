// Egress test environment for one port

module qps_tb_egress_env
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter string NAME = "storage",
    parameter int unsigned CYCLES = 30000
) (
    input  logic clk,
    output int   passed,
    output int   failed,
    output bit   finished
);

  localparam int unsigned NPORTS = qps_num_ports(CFG);
  localparam int unsigned NSRC = NPORTS + 1;
  localparam int unsigned GEN = NSRC - 1;
  localparam int unsigned WIDTH = qps_port_width(CFG, PORT);
  localparam int unsigned BEAT_DW = WIDTH / 32;
  localparam int unsigned ENTRIES = 1 << QPS_ENTRY_W;
  localparam int unsigned MAXT = 16000;
  localparam int unsigned MAX_BYTES = 16 + QPS_MAX_PAYLOAD_BYTES + 4;
  localparam int unsigned STALL_TIMEOUT = 300;
  localparam int unsigned BAD_RELEASE_CYCLES = 40;
  localparam real SHARE_TOLERANCE = 0.05;
  localparam int unsigned SHARE_WINDOW = 600;
  localparam int unsigned BANK_WAITS = (WIDTH == QPS_LINE_BITS) ? 2 : 1;
  localparam int unsigned CONTAIN_BOUND = 256;
  localparam int unsigned REOPEN_SLACK = 8;

  // DUT
  logic                                 rst_n;
  logic                                 tx_valid;
  logic                                 tx_ready;
  logic                                 tx_sop;
  logic                                 tx_eop;
  logic                                 tx_nullify;
  logic              [       WIDTH-1:0] tx_data;
  logic              [QPS_DWORDS_W-1:0] tx_dwords;
  logic                                 link_up;
  qps_fc_t                              fc_limit;
  qps_fc_inf_t                          fc_inf;
  logic                                 fc_limit_valid;
  logic                                 port_open;
  logic                                 drained;
  logic                                 stalled;
  qps_snap_t                            snap;
  logic              [             3:0] link_speed     [NPORTS];
  logic              [             5:0] link_width     [NPORTS];
  qps_enq_t                             enq_in         [  NSRC];
  qps_takeback_req_t                    takeback_req   [NPORTS];
  qps_takeback_rsp_t                    takeback_rsp   [NPORTS];
  qps_live_t                            live_in        [NPORTS];
  qps_hdr_rd_req_t                      hdr_rd_req;
  logic                                 hdr_rd_gnt     [  NSRC];
  qps_hdr_rd_rsp_t                      hdr_rd_rsp     [  NSRC];
  qps_release_t                         release_out;
  qps_line_ref_t                        line_rd_req;
  logic                                 line_rd_gnt;
  qps_line_rd_rsp_t                     line_rd_rsp;
  qps_line_ref_t                        line_free;
  qps_gen_req_t                         gen_req;
  logic                                 gen_req_ready;
  qps_log_rec_t                         log_rec;
  qps_intx_evt_t                        intx_evt;
  logic                                 port_contained;

  qps_egress #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .tx_valid(tx_valid),
      .tx_ready(tx_ready),
      .tx_sop(tx_sop),
      .tx_eop(tx_eop),
      .tx_nullify(tx_nullify),
      .tx_data(tx_data),
      .tx_dwords(tx_dwords),
      .link_up(link_up),
      .fc_limit(fc_limit),
      .fc_inf(fc_inf),
      .fc_limit_valid(fc_limit_valid),
      .port_open(port_open),
      .drained(drained),
      .stalled(stalled),
      .snap(snap),
      .link_speed(link_speed),
      .link_width(link_width),
      .enq_in(enq_in),
      .takeback_req(takeback_req),
      .takeback_rsp(takeback_rsp),
      .live_in(live_in),
      .hdr_rd_req(hdr_rd_req),
      .hdr_rd_gnt(hdr_rd_gnt),
      .hdr_rd_rsp(hdr_rd_rsp),
      .release_out(release_out),
      .line_rd_req(line_rd_req),
      .line_rd_gnt(line_rd_gnt),
      .line_rd_rsp(line_rd_rsp),
      .line_free(line_free),
      .gen_req(gen_req),
      .gen_req_ready(gen_req_ready),
      .log_rec(log_rec),
      .intx_evt(intx_evt),
      .port_contained(port_contained)
  );

  // TLP records, indexed by a serial number carried in header bytes 10 and 11
  int                 t_count;
  int                 t_src          [       MAXT];
  qps_class_e         t_cls          [       MAXT];
  qps_token_t         t_token        [       MAXT];
  logic       [127:0] t_hdr          [       MAXT];
  logic       [ 31:0] t_inline       [       MAXT];
  logic       [ 15:0] t_id           [       MAXT];
  int                 t_total_dw     [       MAXT];
  logic       [  7:0] t_bytes        [       MAXT] [        MAX_BYTES];
  int                 t_nlines       [       MAXT];
  int                 t_lines        [       MAXT] [QPS_MAX_TLP_LINES];
  int                 t_listed       [       MAXT];
  qps_tail_e          t_plan         [       MAXT];
  int                 t_bad_at       [       MAXT];
  qps_tail_e          t_state        [       MAXT];
  bit                 t_final        [       MAXT];
  longint             t_final_cycle  [       MAXT];
  bit                 t_in_dut       [       MAXT];
  bit                 t_taken        [       MAXT];
  bit                 t_released     [       MAXT];
  longint             t_release_cycle[       MAXT];
  longint             t_hdr_cycle    [       MAXT];
  bit                 t_stall_held   [       MAXT];
  bit                 t_rel_abandoned[       MAXT];
  bit                 t_logged       [       MAXT];
  bit                 t_gen          [       MAXT];
  bit                 t_delivered    [       MAXT];
  bit                 t_sop          [       MAXT];
  bit                 t_nullified    [       MAXT];
  bit                 t_lost         [       MAXT];
  bit                 t_closed       [       MAXT];
  bit                 t_stale        [       MAXT];
  bit                 t_stale_ca     [       MAXT];
  bit                 t_discarded    [       MAXT];
  bit                 t_src_done     [       MAXT];
  int                 t_freed        [       MAXT];
  bit                 t_cfg_write    [       MAXT];
  bit                 t_rate         [       MAXT];
  bit                 t_gap          [       MAXT];
  int                 t_waits        [       MAXT];
  bit                 t_buffered     [       MAXT];
  longint             t_enq_cycle    [       MAXT];
  bit                 t_intx         [       MAXT];
  bit                 t_evt          [       MAXT];
  longint             t_pop_cycle    [       MAXT];
  int                 t_head_delay   [       MAXT];
  longint             t_gen_cycle    [       MAXT];
  int                 pop_src        [          $];
  int                 pop_cls        [          $];
  int                 pop_entry      [          $];

  // Source models
  int                 entry_tlp      [       NSRC] [          ENTRIES];
  int                 line_owner     [  QPS_LINES];
  logic       [511:0] line_data      [  QPS_LINES];
  int                 lines_free;
  int                 cur            [       NSRC];
  longint             next_line      [       NSRC];
  longint             tail_at        [       NSRC];
  int                 live_hold      [       NSRC];
  longint             next_start     [       NSRC];
  bit                 tb_wait        [       NSRC];
  int                 tb_tlp         [       NSRC];
  int                 outstanding    [       NSRC] [      QPS_CLASSES];
  int                 depth          [       NSRC] [      QPS_CLASSES];
  int                 pending        [       NSRC] [                $];
  int                 src_speed      [     NPORTS];
  int                 src_gap        [       NSRC];
  int                 src_bits       [     NPORTS];

  // Stores and line buffer models
  bit                 hdr_due        [       NSRC] [                2];
  int                 hdr_due_tlp    [       NSRC] [                2];
  bit                 hdr_due_final  [       NSRC] [                2];
  bit                 line_due       [QPS_BUF_RD_LAT];
  int                 line_due_line  [QPS_BUF_RD_LAT];

  // Transmit monitor and partner credits
  int                 tx_tlp;
  int                 tx_dw;
  int                 hdr_consumed   [QPS_CLASSES];
  int                 data_consumed  [QPS_CLASSES];
  int                 hdr_limit      [QPS_CLASSES];
  int                 data_limit     [QPS_CLASSES];
  bit                 hdr_infinite   [QPS_CLASSES];
  bit                 data_infinite  [QPS_CLASSES];
  bit                 infinite_next;
  longint             return_cycle   [          $];
  int                 return_cls     [          $];
  int                 return_data    [          $];

  // Sequence state
  event        stepped;
  bit          models_on;
  bit          traffic_on;
  int          reset_hold;
  longint      next_close;
  longint      reset_cycle;
  bit          ended;

  // Port state
  typedef enum int {
    PORT_OPEN,
    PORT_CLOSED_STATE
  } port_state_e;
  port_state_e port_state;
  longint      close_cycle;
  bit          close_bounded;
  int          ready_percent;
  int          grant_percent;
  int          line_grant_percent;
  int          gen_ready_percent;
  bit          generate_on;
  longint      last_accept;
  bit          stall_episode;
  bit          stall_seen;
  longint      cycle;
  bit          prev_tx_valid;
  bit          prev_accept;
  longint      sop_shown;
  bit          prev_port_open;
  bit          drained_last;
  longint      fresh_gone;
  bit          lag_counted;
  int          drain_lag_max;
  int          n_stale_after_open;

  // Statistics
  int          n_delivered;
  int          n_nullified;
  int          n_taken;
  int          n_logged;
  int          n_gen;
  int          n_closes;
  int          n_gaps;
  int          n_wraps;
  int          n_stall_bad;
  int          n_intx;
  int          n_intx_evt;
  int          n_bad_pairs;
  longint      last_bad_release;

  // Bad tails timed to the header read
  bit          head_window;

  // Weighted share windows
  bit          src_on         [NSRC];
  int          fixed_payload;
  bit          rate_on;
  bit          wait_on;
  int          wait_line;
  bit          share_on;
  int          share_count    [NSRC];
  int          share_total;
  int          share_starts_full;

  function automatic void check(bit condition, string text);
    if (condition) passed++;
    else begin
      failed++;
      if (failed <= 30) $display("egress %s port %0d [%0d] ERROR: %s", NAME, PORT, cycle, text);
    end
  endfunction

  function automatic bit credit_fits(int limit, int consumed, int need, int bits);
    int mask = (1 << bits) - 1;
    return ((limit - consumed - need) & mask) <= (1 << (bits - 1));
  endfunction

  function automatic bit bad_state(qps_tail_e s);
    return s != QPS_TAIL_OPEN && s != QPS_TAIL_GOOD;
  endfunction

  // Cycles until a port source has written its next line at its link rate
  function automatic int line_delay(int s);
    int lanes = (s == 0) ? 8 : int'(CFG.down_lanes);
    int rate = (438 * lanes / 8) >> (5 - src_speed[s]);
    int cycles = 0;
    while (src_bits[s] < 512) begin
      src_bits[s] += rate;
      cycles++;
    end
    src_bits[s] -= 512;
    return cycles;
  endfunction

  function automatic void take_lines(int id);
    int hdr_bytes = qps_hdr_is_4dw(t_hdr[id]) ? 16 : 12;
    int body_bytes = 4 * t_total_dw[id] - hdr_bytes;
    for (int k = 0; k < t_nlines[id]; k++) begin
      int line;
      do line = $urandom_range(QPS_LINES - 1); while (line_owner[line] >= 0);
      line_owner[line] = id;
      lines_free--;
      t_lines[id][k] = line;
      // Keep the byte loop rolled, because unrolled it was the largest part of the generated C++
      /*verilator unroll_disable*/
      for (int b = 0; b < 64; b++) begin
        int index = 64 * k + b;
        line_data[line][8*b+:8] = (index < body_bytes) ? t_bytes[id][hdr_bytes+index] : 8'($urandom);
      end
    end
  endfunction

  // A tail timed to the header read waits for it, or comes 400 cycles after the enqueue
  function automatic bit tail_free(int id);
    if (t_head_delay[id] < 0) return 1'b1;
    if (t_hdr_cycle[id] >= 0) return cycle >= t_hdr_cycle[id] + t_head_delay[id];
    return cycle >= t_enq_cycle[id] + 400;
  endfunction

  // The source gives back what the egress did not free
  function automatic void source_dispose(int id);
    for (int k = 0; k < t_nlines[id]; k++) begin
      int line = t_lines[id][k];
      if (line_owner[line] == id) begin
        line_owner[line] = -1;
        lines_free++;
      end
    end
    entry_tlp[t_src[id]][t_token[id].entry] = -1;
    outstanding[t_src[id]][t_cls[id]]--;
    t_src_done[id] = 1'b1;
    for (int i = 0; i < pending[t_src[id]].size(); i++) begin
      if (pending[t_src[id]][i] == id) begin
        pending[t_src[id]].delete(i);
        break;
      end
    end
  endfunction

  // Build one TLP of a source
  function automatic int new_tlp(int s);
    int id = t_count;
    int c;
    int payload;
    bit td;
    bit hdr4;
    int kind;
    logic [2:0] fmt;
    logic [4:0] tlp_type;
    logic [31:0] dw0;
    logic [127:0] hdr;
    logic [15:0] ids[4] = '{16'h0100, 16'h0108, 16'h0201, 16'h0900};
    int hdr_dw;
    int body_dw;
    int entry;

    // Class with room in the FIFO
    c = (fixed_payload > 0) ? int'(QPS_CLS_P) : $urandom_range(QPS_CLASSES - 1);
    if (depth[s][c] == 0 || outstanding[s][c] >= depth[s][c]) return -1;
    do entry = $urandom_range(ENTRIES - 1); while (entry_tlp[s][entry] >= 0);

    td = (s != GEN) && ($urandom_range(3) == 0);
    hdr4 = $urandom_range(1);
    payload = 0;
    kind = $urandom_range(3);
    if (s == GEN) begin
      if (c == QPS_CLS_P) begin
        if (kind < 2) begin
          fmt = 3'b001;
          tlp_type = 5'b10000;
          hdr4 = 1'b1;
        end else begin
          fmt = hdr4 ? 3'b011 : 3'b010;
          tlp_type = 5'b00000;
          payload = 1;
        end
      end else begin
        tlp_type = 5'b01010;
        if (kind < 2) fmt = 3'b000;
        else begin
          fmt = 3'b010;
          payload = 1;
        end
        hdr4 = 1'b0;
      end
    end else begin
      case (c)
        QPS_CLS_P: begin
          if (kind == 0) begin
            fmt = 3'b001;
            tlp_type = 5'b10100;
            hdr4 = 1'b1;
          end else begin
            fmt = hdr4 ? 3'b011 : 3'b010;
            tlp_type = 5'b00000;
            payload = ($urandom_range(2) == 0) ? 128 : $urandom_range(1, 128);
          end
        end
        QPS_CLS_NP: begin
          if (kind < 2) begin
            fmt = hdr4 ? 3'b001 : 3'b000;
            tlp_type = 5'b00000;
          end else if (kind == 2) begin
            fmt = 3'b010;
            tlp_type = 5'b00100;
            hdr4 = 1'b0;
            payload = 1;
          end else begin
            fmt = hdr4 ? 3'b011 : 3'b010;
            tlp_type = 5'b01100;
            payload = $urandom_range(1, 2);
          end
        end
        default: begin
          hdr4 = 1'b0;
          tlp_type = 5'b01010;
          if (kind == 0) fmt = 3'b000;
          else begin
            fmt = 3'b010;
            payload = ($urandom_range(1) == 0) ? 128 : $urandom_range(1, 128);
          end
        end
      endcase
    end

    // Memory writes of one size in a share window
    if (fixed_payload > 0) begin
      fmt = 3'b010;
      tlp_type = 5'b00000;
      hdr4 = 1'b0;
      td = 1'b0;
      payload = fixed_payload;
    end

    // Short TLPs in the head window, so that bad ones meet in the context ring
    if (head_window && payload > 16) payload = $urandom_range(1, 16);

    // Header dwords in specification order
    hdr = {$urandom, $urandom, $urandom, $urandom};
    dw0 = $urandom;
    dw0[31:29] = fmt;
    dw0[28:24] = tlp_type;
    dw0[15] = td;
    dw0[9:0] = (payload != 0) ? 10'(payload) : 10'($urandom_range(1, 64));
    if (payload == 128) dw0[9:0] = 10'd128;
    hdr = qps_hdr_set_dw(hdr, 0, dw0);
    t_id[id] = ids[$urandom_range(3)];
    hdr = qps_hdr_set_dw(hdr, 1, {t_id[id], 16'(qps_hdr_dw(hdr, 1))});
    hdr = qps_hdr_set_dw(hdr, 2, {qps_hdr_dw(hdr, 2) [31:16], 16'(id)});
    if (!hdr4) hdr[127:96] = $urandom;
    t_intx[id] = PORT == 0 && s > 0 && s < NPORTS && c == QPS_CLS_P && tlp_type == 5'b10100
        && $urandom_range(1) == 0;
    if (t_intx[id])
      hdr = qps_hdr_set_dw(hdr, 1, {qps_hdr_dw(hdr, 1) [31:8], 8'h20 + 8'($urandom_range(7))});
    t_hdr[id] = hdr;
    t_src[id] = s;
    t_cls[id] = qps_class_e'(c);
    t_cfg_write[id] = (tlp_type == 5'b00100 && fmt[1]);

    // Bytes on the wire: header, payload, digest
    hdr_dw = hdr4 ? 4 : 3;
    body_dw = payload + (td ? 1 : 0);
    t_total_dw[id] = hdr_dw + body_dw;
    for (int b = 0; b < 4 * hdr_dw; b++) t_bytes[id][b] = hdr[8*b+:8];
    for (int b = 4 * hdr_dw; b < 4 * t_total_dw[id]; b++) t_bytes[id][b] = 8'($urandom);
    t_inline[id] = $urandom;
    if (payload == 0 && td) t_nlines[id] = 0;
    else if (s == GEN) t_nlines[id] = 0;
    else t_nlines[id] = qps_payload_lines(11'(payload), td);
    if (t_nlines[id] == 0 && body_dw == 1)
      for (int b = 0; b < 4; b++) t_inline[id][8*b+:8] = t_bytes[id][4*hdr_dw+b];
    if (lines_free < t_nlines[id] + 16) return -1;

    // Token
    t_token[id] = '0;
    t_token[id].entry = QPS_ENTRY_W'(entry);
    t_token[id].data_credits = qps_payload_credits(11'(payload));
    t_token[id].lines = QPS_LCOUNT_W'(t_nlines[id]);
    t_token[id].relaxed = (c == QPS_CLS_CPL) && (s != GEN) && ($urandom_range(4) == 0);
    t_token[id].id_based = (s != GEN) && ($urandom_range(4) == 0);
    t_token[id].passes_posted = (s == GEN) && (c == QPS_CLS_CPL) && ($urandom_range(3) == 0);
    t_token[id].shared = (s == 0) && (c == QPS_CLS_P) && ($urandom_range(15) == 0)
        && (fixed_payload == 0);
    t_token[id].id_hash = qps_id_hash(t_id[id]);
    t_token[id].intx = t_intx[id];

    // Tail plan
    t_plan[id] = QPS_TAIL_GOOD;
    t_bad_at[id] = t_nlines[id];
    t_head_delay[id] = -1;
    if (head_window && s != GEN && !t_intx[id] && $urandom_range(1) == 0) begin
      // Every line written, the tail turns bad 0 to 8 cycles after the header read. An INTx
      // message is left out, because its header is read only once its tail is final.
      case ($urandom_range(
          2
      ))
        0: t_plan[id] = QPS_TAIL_NULLIFIED;
        1: t_plan[id] = QPS_TAIL_MALFORMED;
        default: t_plan[id] = QPS_TAIL_BAD;
      endcase
      t_head_delay[id] = $urandom_range(8);
    end else if (s != GEN && fixed_payload == 0 && !rate_on && $urandom_range(11) == 0) begin
      case ($urandom_range(
          2
      ))
        0: t_plan[id] = QPS_TAIL_NULLIFIED;
        1: t_plan[id] = QPS_TAIL_MALFORMED;
        default: t_plan[id] = QPS_TAIL_BAD;
      endcase
      // Half of the bad tails come after the last line, so that some turn bad
      // after the egress has started them under the start rule
      t_bad_at[id] = $urandom_range(1) ? t_nlines[id] : $urandom_range(t_nlines[id]);
    end

    t_listed[id] = 0;
    t_state[id]  = QPS_TAIL_OPEN;
    t_final[id]  = (s == GEN);
    if (s == GEN) t_state[id] = QPS_TAIL_GOOD;
    t_final_cycle[id] = cycle;
    t_hdr_cycle[id] = -1;
    t_stall_held[id] = 1'b0;
    t_in_dut[id] = 1'b1;
    t_taken[id] = 1'b0;
    t_released[id] = 1'b0;
    t_rel_abandoned[id] = 1'b0;
    t_logged[id] = 1'b0;
    t_gen[id] = 1'b0;
    t_delivered[id] = 1'b0;
    t_sop[id] = 1'b0;
    t_nullified[id] = 1'b0;
    t_lost[id] = 1'b0;
    t_closed[id] = (port_state != PORT_OPEN);
    t_stale[id] = !port_open;
    t_stale_ca[id] = !port_open && port_contained && snap[PORT].contain_cpl_ca;
    t_discarded[id] = 1'b0;
    t_src_done[id] = 1'b0;
    t_freed[id] = 0;
    t_enq_cycle[id] = cycle;
    t_evt[id] = 1'b0;
    t_pop_cycle[id] = -1;
    t_gen_cycle[id] = -1;
    t_rate[id] = rate_on;
    t_gap[id] = 1'b0;
    t_waits[id] = -1;
    t_buffered[id] = 1'b0;
    take_lines(id);
    entry_tlp[s][entry] = id;
    outstanding[s][c]++;
    pending[s].push_back(id);
    t_count++;
    return id;
  endfunction

  // Ordering rules of one path at the sop of a TLP
  function automatic void check_order(int id);
    int s = t_src[id];
    for (int i = 0; i < pending[s].size(); i++) begin
      int u = pending[s][i];
      if (u >= id) break;
      if (t_sop[u] || t_taken[u] || t_released[u] || t_gen[u]) continue;
      if (t_intx[u] && t_pop_cycle[u] >= 0) continue;

      // A stale TLP is never sent, so a later TLP of its path may go first
      if (t_stale[u]) continue;
      if (t_cls[u] == t_cls[id]) begin
        check(1'b0, $sformatf("TLP %0d passes TLP %0d of its class on path %0d", id, u, s));
      end else if (t_cls[u] == QPS_CLS_P) begin
        if (t_token[id].passes_posted) continue;
        if (t_cls[id] == QPS_CLS_CPL && t_token[id].relaxed) continue;
        if (t_token[id].id_based && t_id[u] != t_id[id]) continue;
        check(1'b0, $sformatf("TLP %0d passes posted TLP %0d on path %0d", id, u, s));
      end
    end
    passed++;
  endfunction

  function automatic void reset_credits();
    for (int c = 0; c < QPS_CLASSES; c++) begin
      hdr_consumed[c] = 0;
      data_consumed[c] = 0;
      hdr_infinite[c] = infinite_next || ($urandom_range(4) == 0);
      data_infinite[c] = infinite_next || ($urandom_range(4) == 0);
      hdr_limit[c] = hdr_infinite[c] ? 0 : $urandom_range(2, 24);
      data_limit[c] = data_infinite[c] ? 0 : $urandom_range(64, 400);
    end
    infinite_next = 1'b0;
    return_cycle.delete();
    return_cls.delete();
    return_data.delete();
  endfunction

  function automatic void drive_credits();
    fc_limit.ph = 8'(hdr_limit[0]);
    fc_limit.nph = 8'(hdr_limit[1]);
    fc_limit.cplh = 8'(hdr_limit[2]);
    fc_limit.pd = 12'(data_limit[0]);
    fc_limit.npd = 12'(data_limit[1]);
    fc_limit.cpld = 12'(data_limit[2]);
    fc_inf = {
      hdr_infinite[0],
      hdr_infinite[1],
      hdr_infinite[2],
      data_infinite[0],
      data_infinite[1],
      data_infinite[2]
    };
  endfunction

  // Forget everything the DUT held, as a reset does
  function automatic void model_reset();
    for (int id = 0; id < t_count; id++) begin
      if (!t_src_done[id]) begin
        t_discarded[id] = 1'b1;
        source_dispose(id);
      end
    end
    for (int s = 0; s < NSRC; s++) begin
      cur[s] = -1;
      tb_wait[s] = 1'b0;
      live_hold[s] = 0;
      hdr_due[s] = '{default: 1'b0};
    end
    line_due = '{default: 1'b0};
    pop_src.delete();
    pop_cls.delete();
    pop_entry.delete();
    tx_tlp = -1;
    tx_dw = 0;
    reset_credits();
  endfunction

  // Refuse a line read for one cycle, as a bank taken by another reader does
  // A TLP whose tail is good at its first line read takes BANK_WAITS refusals
  // at random lines, and the read of a refused line is granted in the next cycle.
  function automatic bit bank_wait(int line);
    int id = line_owner[line];
    if (id < 0 || line == wait_line) return 1'b0;
    if (t_waits[id] < 0) begin
      t_buffered[id] = t_final[id] && t_state[id] == QPS_TAIL_GOOD;
      t_waits[id] = t_buffered[id] ? BANK_WAITS : 0;
    end
    if (t_waits[id] == 0 || $urandom_range(2) != 0) return 1'b0;
    t_waits[id]--;
    return 1'b1;
  endfunction

  // One cycle of every model, at the falling edge
  function automatic void step();
    int hdr_store;

    // Credits returned by the partner
    while (return_cycle.size() != 0 && return_cycle[0] <= cycle) begin
      int c = return_cls[0];
      if (!hdr_infinite[c]) begin
        hdr_limit[c] = (hdr_limit[c] + 1) & 8'hff;
        if (hdr_limit[c] == 0) n_wraps++;
      end
      if (!data_infinite[c]) data_limit[c] = (data_limit[c] + return_data[0]) & 12'hfff;
      void'(return_cycle.pop_front());
      void'(return_cls.pop_front());
      void'(return_data.pop_front());
    end

    // Frees, then releases, records and answers of the last cycle
    if (line_free.valid) begin
      int line = line_free.line;
      int id = line_owner[line];
      check(id >= 0, $sformatf("free of line %0d that nobody holds", line));
      if (id >= 0) begin
        check(t_in_dut[id] && t_freed[id] < t_nlines[id] && t_lines[id][t_freed[id]] == line,
              $sformatf("free of line %0d out of order for TLP %0d", line, id));
        check(!t_token[id].shared && t_cls[id] != QPS_CLS_NP, $sformatf(
              "line of shared or non-posted TLP %0d freed", id));
        t_freed[id]++;
        line_owner[line] = -1;
        lines_free++;
      end
    end

    // Each event belongs to the oldest good INTx message of its port without one
    if (intx_evt.valid) begin
      int found = -1;
      check(PORT == 0, "INTx event from a downstream egress");
      foreach (pending[intx_evt.port][i]) begin
        int u = pending[intx_evt.port][i];
        if (found < 0 && t_intx[u] && !t_evt[u] && !t_taken[u] && t_final[u]
            && t_state[u] == QPS_TAIL_GOOD)
          found = u;
      end
      check(found >= 0, $sformatf("INTx event of port %0d without a good message", intx_evt.port));
      if (found >= 0) begin
        logic [7:0] code = qps_hdr_dw(t_hdr[found], 1) [7:0];
        check(t_in_dut[found] && t_pop_cycle[found] >= 0, $sformatf(
              "INTx event of TLP %0d before it left the order queue", found));
        check(intx_evt.intx == code[1:0] && intx_evt.level == !code[2], $sformatf(
              "INTx event of TLP %0d names wire %0d level %0d, message code %02h", found,
              intx_evt.intx, intx_evt.level, code));
        t_evt[found] = 1'b1;
        n_intx_evt++;
      end
    end

    if (release_out.valid) begin
      int id = entry_tlp[release_out.store][release_out.entry];
      check(id >= 0 && t_in_dut[id], $sformatf(
            "release of store %0d entry %0d not held", release_out.store, release_out.entry));
      if (id >= 0 && t_in_dut[id]) begin
        check(32'(release_out.freed) == t_freed[id], $sformatf(
              "release of TLP %0d states %0d freed lines, %0d seen",
              id,
              release_out.freed,
              t_freed[id]
              ));
        if (release_out.abandoned)
          check(!t_final[id] || t_final_cycle[id] >= cycle - 3, $sformatf(
                "TLP %0d released as abandoned after its tail", id));
        else check(t_final[id], $sformatf("TLP %0d released before its tail", id));
        if (stall_episode && bad_state(t_state[id]) && t_hdr_cycle[id] >= 0) n_stall_bad++;
        if (t_intx[id]) begin
          check(!release_out.abandoned && t_pop_cycle[id] >= 0, $sformatf(
                "INTx message %0d released as abandoned or before it left the order queue", id));
          check(t_evt[id] == (t_state[id] == QPS_TAIL_GOOD), $sformatf(
                "INTx message %0d with tail %0d released with %0d events", id, t_state[id],
                t_evt[id]));
          n_intx++;
        end
        if (bad_state(t_state[id]) && !release_out.abandoned) begin
          if (cycle == last_bad_release + 1) n_bad_pairs++;
          last_bad_release = cycle;
        end
        t_released[id] = 1'b1;
        t_release_cycle[id] = cycle;
        t_rel_abandoned[id] = release_out.abandoned;
        t_in_dut[id] = 1'b0;
      end
    end

    if (log_rec.valid) begin
      int id = int'(qps_hdr_dw(log_rec.hdr, 2) [15:0]);
      check(id < t_count && log_rec.hdr == t_hdr[id], "log record with an unknown header");
      if (id < t_count && log_rec.hdr == t_hdr[id]) begin
        check(log_rec.reason == QPS_RSN_PORT_CLOSED, "log reason is not PORT_CLOSED");
        check(32'(log_rec.port) == ((t_src[id] == GEN) ? 7 : t_src[id]), "log source port");
        check(t_released[id] && t_release_cycle[id] == cycle && !t_logged[id], $sformatf(
              "log record of TLP %0d without its release", id));
        check(
            t_closed[id] && t_cls[id] != QPS_CLS_NP && !t_token[id].shared
              && t_state[id] == QPS_TAIL_GOOD,
            $sformatf("TLP %0d logged wrongly", id));
        t_logged[id] = 1'b1;
        n_logged++;
      end
    end

    for (int s = 0; s < NPORTS; s++) begin
      if (tb_wait[s] && tb_tlp[s] >= 0) begin
        int id = tb_tlp[s];
        check(takeback_rsp[s].valid, $sformatf("no take-back answer to source %0d", s));
        if (takeback_rsp[s].taken) begin
          check(t_in_dut[id] && !t_sop[id] && !t_released[id] && !t_gen[id], $sformatf(
                "TLP %0d taken back after a reader had it", id));
          t_taken[id]  = 1'b1;
          t_in_dut[id] = 1'b0;
          n_taken++;
        end
        tb_wait[s] = 1'b0;
        tb_tlp[s]  = -1;
      end else begin
        check(!takeback_rsp[s].valid, "take-back answer without a request");
      end
    end

    // Generator hand-off
    gen_req_ready = ($urandom_range(99) < gen_ready_percent);
    if (gen_req.valid && gen_req_ready) begin
      int id = entry_tlp[gen_req.src][gen_req.entry];
      check(id >= 0 && t_in_dut[id] && t_cls[id] == QPS_CLS_NP && t_closed[id],
            "generator request for a TLP that is not a queued request of a closed port");
      if (id >= 0 && t_in_dut[id]) begin
        if (t_stale[id])
          check(gen_req.status == (t_stale_ca[id] ? QPS_CPL_CA : QPS_CPL_UR), $sformatf(
                "generator request status of stale request %0d", id));
        else
          check(gen_req.status == ((port_contained && snap[PORT].contain_cpl_ca) ? QPS_CPL_CA
                                                                                 : QPS_CPL_UR),
                "generator request status");
        if (t_stale[id] && port_state == PORT_OPEN) n_stale_after_open++;
        check(gen_req.passes_posted == t_cfg_write[id], "generator request passes_posted");
        t_gen[id] = 1'b1;
        t_gen_cycle[id] = cycle;
        t_in_dut[id] = 1'b0;
        n_gen++;
      end
    end

    // Order-queue pops, and the posted TLPs ahead of a consumed INTx message
    while (pop_src.size() != 0) begin
      int s = pop_src.pop_front();
      int c = pop_cls.pop_front();
      int id = entry_tlp[s][pop_entry.pop_front()];
      check(id >= 0 && t_pop_cycle[id] < 0, $sformatf("pop of source %0d class %0d not held", s, c));
      if (id >= 0) begin
        t_pop_cycle[id] = cycle;
        if (t_intx[id]) begin
          foreach (pending[s][i]) begin
            int u = pending[s][i];
            if (u < id && t_cls[u] == QPS_CLS_P && !t_taken[u] && t_pop_cycle[u] < 0)
              check(1'b0, $sformatf("INTx message %0d consumed ahead of posted TLP %0d", id, u));
          end
        end
      end
    end

    // Sources give back what readers are done with
    for (int id = 0; id < t_count; id++) begin
      if (t_src_done[id]) continue;
      if (t_taken[id] || ((t_released[id] || t_gen[id]) && t_final[id])) source_dispose(id);
    end

    // A TLP starts only while the port is open
    if (tx_valid && tx_sop && (!prev_tx_valid || prev_accept)) begin
      check(prev_port_open, "TLP started on a closed port");
      sop_shown = cycle;
    end
    prev_tx_valid  = tx_valid;
    prev_port_open = port_open;

    // Transmit handshake
    if (port_state == PORT_OPEN && !stall_episode) tx_ready = ($urandom_range(99) < ready_percent);
    else if (stall_episode) tx_ready = 1'b0;
    if (!link_up || (port_state != PORT_OPEN && close_bounded)) tx_ready = 1'b1;
    prev_accept = tx_valid && tx_ready;
    if (tx_valid && tx_ready) begin
      last_accept = cycle;
      if (port_state != PORT_OPEN && close_bounded)
        check(cycle <= close_cycle + 16, "transmit beat accepted 16 cycles after the close");
      if (tx_sop) begin
        int id;
        bit known;
        check(tx_tlp < 0, "sop before the eop of the last TLP");
        id = int'({tx_data[87:80], tx_data[95:88]});
        // A bad TLP released while its sop already waited in the transmit register still sends that
        // sop, because a presented beat is held until ready, and then ends with a nullified eop
        known = id < t_count && !t_sop[id] && (t_in_dut[id] || (t_released[id]
            && bad_state(t_state[id]) && sop_shown < t_release_cycle[id]));
        if (id < t_count)
          check(known, $sformatf(
                "sop of TLP %0d not held (sent %0d, held %0d, taken %0d, released %0d at %0d, tail %0d, sop since %0d)",
                id, t_sop[id], t_in_dut[id], t_taken[id], t_released[id], t_release_cycle[id],
                t_state[id], sop_shown));
        else check(known, $sformatf("sop of unknown TLP %0d", id));
        if (id < t_count) check(!t_intx[id], $sformatf("INTx message %0d transmitted", id));
        if (id < t_count) check(!t_stale[id], $sformatf("stale TLP %0d transmitted", id));
        if (known) begin
          check_order(id);
          if (share_on) count_share(id);
          t_sop[id] = 1'b1;
          tx_tlp = id;
          tx_dw = 0;
          if (!hdr_infinite[t_cls[id]])
            check(credit_fits(hdr_limit[t_cls[id]], hdr_consumed[t_cls[id]], 1, 8), $sformatf(
                  "TLP %0d exceeds header credits", id));
          if (!data_infinite[t_cls[id]])
            check(
                credit_fits(
                data_limit[t_cls[id]], data_consumed[t_cls[id]], int'(t_token[id].data_credits), 12
                ), $sformatf("TLP %0d exceeds data credits", id));
          hdr_consumed[t_cls[id]] = (hdr_consumed[t_cls[id]] + 1) & 8'hff;
          data_consumed[t_cls[id]] = (data_consumed[t_cls[id]] + int'(t_token[id].data_credits)) & 12'hfff;
        end else begin
          tx_tlp = -1;
        end
      end
      if (tx_tlp >= 0) begin
        int id = tx_tlp;
        int valid_dw = tx_eop ? int'(tx_dwords) : int'(BEAT_DW);
        if (!link_up) t_lost[id] = 1'b1;
        if (!(tx_eop && tx_nullify)) begin
          bit same = 1'b1;
          for (int j = 0; j < valid_dw; j++)
          for (int b = 0; b < 4; b++)
          if (tx_dw + j < t_total_dw[id] && tx_data[32*j+8*b+:8] != t_bytes[id][4*(tx_dw+j)+b])
            same = 1'b0;
          check(same, $sformatf("data of TLP %0d beat at dword %0d", id, tx_dw));
          check(tx_dw + valid_dw <= t_total_dw[id], $sformatf("TLP %0d too long", id));
        end
        tx_dw += BEAT_DW;
        if (tx_eop) begin
          if (tx_nullify) begin
            t_nullified[id] = 1'b1;
            n_nullified++;
            hdr_consumed[t_cls[id]] = (hdr_consumed[t_cls[id]] - 1) & 8'hff;
            data_consumed[t_cls[id]] = (data_consumed[t_cls[id]] - int'(t_token[id].data_credits)) & 12'hfff;
          end else begin
            check(tx_dw - BEAT_DW + valid_dw == t_total_dw[id], $sformatf(
                  "TLP %0d ends at dword %0d of %0d", id, tx_dw - BEAT_DW + valid_dw, t_total_dw[id]
                  ));
            check(t_final[id] && t_state[id] == QPS_TAIL_GOOD, $sformatf(
                  "TLP %0d ended before a good tail", id));
            if (link_up && !t_lost[id]) begin
              t_delivered[id] = 1'b1;
              n_delivered++;
              return_cycle.push_back(cycle + 100);
              return_cls.push_back(t_cls[id]);
              return_data.push_back(int'(t_token[id].data_credits));
            end
          end
          tx_tlp = -1;
        end
      end else begin
        check(tx_eop && tx_nullify, "beat outside a TLP");
      end
    end else if (tx_tlp >= 0 && !tx_valid && port_state == PORT_OPEN) begin
      t_gap[tx_tlp] = 1'b1;
      if (ready_percent == 100 && grant_percent == 100 && line_grant_percent == 100) n_gaps++;
    end

    // Header store reads: answer two cycles after the grant
    for (int s = 0; s < NSRC; s++) begin
      hdr_rd_rsp[s] = '0;
      if (hdr_due[s][1]) begin
        int id = hdr_due_tlp[s][1];
        hdr_rd_rsp[s].valid = 1'b1;
        hdr_rd_rsp[s].reader = QPS_SRC_W'(PORT);
        hdr_rd_rsp[s].final_valid = hdr_due_final[s][1];
        hdr_rd_rsp[s].hdr.hdr = t_hdr[id];
        hdr_rd_rsp[s].hdr.inline_dw = t_inline[id];
        hdr_rd_rsp[s].hdr.cls = t_cls[id];
        hdr_rd_rsp[s].hdr.lines = t_token[id].lines;
        hdr_rd_rsp[s].hdr.data_credits = t_token[id].data_credits;
        if (hdr_due_final[s][1]) begin
          hdr_rd_rsp[s].lines.state = t_state[id];
          hdr_rd_rsp[s].lines.count = QPS_LCOUNT_W'(t_listed[id]);
          for (int k = 0; k < t_listed[id]; k++)
          hdr_rd_rsp[s].lines.lines[k] = QPS_LINE_W'(t_lines[id][k]);
        end
      end
      hdr_due[s][1] = hdr_due[s][0];
      hdr_due_tlp[s][1] = hdr_due_tlp[s][0];
      hdr_due_final[s][1] = hdr_due_final[s][0];
      hdr_due[s][0] = 1'b0;
      hdr_rd_gnt[s] = 1'b0;
    end
    hdr_store = int'(hdr_rd_req.store);
    if (hdr_rd_req.valid && $urandom_range(99) < grant_percent) begin
      int id = entry_tlp[hdr_store][hdr_rd_req.entry];
      check(id >= 0 && t_in_dut[id], "header read of an entry not held");
      if (id >= 0) begin
        hdr_rd_gnt[hdr_store] = 1'b1;
        hdr_due[hdr_store][0] = 1'b1;
        hdr_due_tlp[hdr_store][0] = id;
        hdr_due_final[hdr_store][0] = t_final[id];
        if (t_hdr_cycle[id] < 0) t_hdr_cycle[id] = cycle;
      end
    end

    // Line reads: data QPS_BUF_RD_LAT cycles after the grant
    line_rd_rsp = '0;
    if (line_due[QPS_BUF_RD_LAT-1]) begin
      line_rd_rsp.valid = 1'b1;
      line_rd_rsp.data  = line_data[line_due_line[QPS_BUF_RD_LAT-1]];
    end
    for (int k = QPS_BUF_RD_LAT - 1; k > 0; k--) begin
      line_due[k] = line_due[k-1];
      line_due_line[k] = line_due_line[k-1];
    end
    line_due[0] = 1'b0;
    line_rd_gnt = 1'b0;
    if (line_rd_req.valid && wait_on && bank_wait(int'(line_rd_req.line))) begin
      wait_line = int'(line_rd_req.line);
    end else if (line_rd_req.valid && $urandom_range(99) < line_grant_percent) begin
      int id = line_owner[line_rd_req.line];
      wait_line = -1;
      check(id >= 0 && t_in_dut[id], $sformatf("read of line %0d not held", line_rd_req.line));
      line_rd_gnt = 1'b1;
      line_due[0] = 1'b1;
      line_due_line[0] = line_rd_req.line;
    end

    // Sources receive TLPs and publish their progress
    for (int s = 0; s < NSRC; s++) begin
      enq_in[s] = '0;
      if (s < NPORTS) begin
        takeback_req[s] = '0;
        live_in[s] = '0;
      end
      if (depth[s][0] + depth[s][1] + depth[s][2] == 0) continue;

      if (s < NPORTS && cur[s] >= 0) begin
        int id = cur[s];
        if (!t_final[id]) begin
          if (t_listed[id] < t_nlines[id] && t_listed[id] < t_bad_at[id] && cycle >= next_line[s]) begin
            t_listed[id]++;
            next_line[s] = cycle + line_delay(s);
            if (t_listed[id] == t_nlines[id])
              tail_at[s] = cycle + (($urandom_range(
                  9
              ) == 0 && !rate_on) ? $urandom_range(
                  5, 40
              ) : $urandom_range(
                  rate_on ? 1 : 2
              ));
          end
          if (((t_listed[id] == t_nlines[id] && cycle >= tail_at[s])
              || (t_plan[id] != QPS_TAIL_GOOD && t_listed[id] >= t_bad_at[id] && cycle >= tail_at[s]))
              && tail_free(id)) begin
            t_final[id] = 1'b1;
            t_state[id] = t_plan[id];
            t_final_cycle[id] = cycle;
            live_hold[s] = $urandom_range(1, 3);
            if (bad_state(t_state[id])) begin
              takeback_req[s].valid = 1'b1;
              takeback_req[s].mask = QPS_MAX_PORTS'($urandom);
              takeback_req[s].mask[PORT] = 1'b1;
              takeback_req[s].cls = t_cls[id];
              takeback_req[s].entry = t_token[id].entry;
              tb_wait[s] = 1'b1;
              tb_tlp[s] = id;
            end
          end
        end
        live_in[s].active = 1'b1;
        live_in[s].entry  = t_token[id].entry;
        live_in[s].count  = QPS_LCOUNT_W'(t_listed[id]);
        live_in[s].state  = t_state[id];
        for (int k = 0; k < t_listed[id]; k++) live_in[s].lines[k] = QPS_LINE_W'(t_lines[id][k]);
        if (t_final[id]) begin
          if (live_hold[s] == 0) cur[s] = -1;
          else live_hold[s]--;
        end
      end

      if (generate_on && src_on[s] && !(s < NPORTS && (cur[s] >= 0 || tb_wait[s] || takeback_req[s].valid))
          && cycle >= next_start[s] && t_count < MAXT - 1) begin
        int id = new_tlp(s);
        if (id >= 0) begin
          enq_in[s].valid = 1'b1;
          enq_in[s].mask = QPS_MAX_PORTS'($urandom);
          enq_in[s].mask[PORT] = 1'b1;
          enq_in[s].cls = t_cls[id];
          enq_in[s].token = t_token[id];
          next_start[s] = cycle + $urandom_range(src_gap[s]);
          if (s < NPORTS) begin
            cur[s] = id;
            next_line[s] = cycle + line_delay(s);
            tail_at[s] = cycle +
                (($urandom_range(9) == 0) ? $urandom_range(5, 40) : 1 + $urandom_range(2));
            live_in[s].active = 1'b1;
            live_in[s].entry = t_token[id].entry;
            live_in[s].count = '0;
            live_in[s].state = QPS_TAIL_OPEN;
          end
        end
      end
    end

    drive_credits();
  endfunction

  // Sample order-queue pops at the edge that takes them, since inputs change at the falling edge
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NSRC; s++) begin
        for (int c = 0; c < QPS_CLASSES; c++) begin
          if (u_dut.pop[s][c]) begin
            pop_src.push_back(s);
            pop_cls.push_back(c);
            pop_entry.push_back(int'(u_dut.head_token[s][c].entry));
          end
        end
      end
    end
  end

  // Checks once everything has settled
  function automatic void final_checks();
    int unresolved = 0;
    for (int id = 0; id < t_count; id++) begin
      int outcomes;
      if (t_discarded[id]) continue;
      outcomes = int'(t_delivered[id]) + int'(t_taken[id]) + int'(t_gen[id])
          + int'(t_released[id] && !t_delivered[id]);
      if (outcomes != 1) begin
        unresolved++;
        check(1'b0, $sformatf(
              "TLP %0d (source %0d class %0d) has %0d outcomes", id, t_src[id], t_cls[id], outcomes
              ));
        continue;
      end
      if (t_intx[id] && !t_taken[id]) begin
        check(t_released[id] && !t_rel_abandoned[id] && !t_logged[id] && !t_sop[id]
              && t_freed[id] == 0, $sformatf("INTx message %0d not consumed once", id));
      end else if (t_delivered[id]) begin
        check(t_released[id] && !t_rel_abandoned[id] && !t_logged[id], $sformatf(
              "delivered TLP %0d not released once", id));
        check(t_freed[id] == ((t_cls[id] == QPS_CLS_NP || t_token[id].shared) ? 0 : t_nlines[id]),
              $sformatf("delivered TLP %0d freed %0d lines", id, t_freed[id]));
      end else if (t_released[id]) begin
        if (t_state[id] == QPS_TAIL_GOOD && !t_rel_abandoned[id]) begin
          check(t_closed[id] || t_lost[id], $sformatf("good TLP %0d dropped on an open port", id));
          check(t_cls[id] != QPS_CLS_NP, $sformatf("request %0d dropped without an answer", id));
          check(t_logged[id] == !t_token[id].shared, $sformatf("TLP %0d record count", id));
        end else begin
          check(t_cls[id] != QPS_CLS_NP || !t_rel_abandoned[id], $sformatf(
                "request %0d abandoned instead of handed to the generator", id));
          check(!t_logged[id], $sformatf("bad or abandoned TLP %0d logged by the egress", id));
          if (t_rel_abandoned[id])
            check(t_closed[id], $sformatf("TLP %0d abandoned while open", id));
        end
      end
      if (t_sop[id] && !t_delivered[id] && !t_lost[id])
        check(t_nullified[id], $sformatf("started TLP %0d not ended with a nullified beat", id));
      check(t_src_done[id], $sformatf("TLP %0d still holds its entry", id));
    end
    check(lines_free == QPS_LINES, $sformatf("%0d lines not given back", QPS_LINES - lines_free));
    check(unresolved == 0, "unresolved TLPs");
  endfunction

  // Count a start, and whether every other source had a TLP waiting
  function automatic void count_share(int id);
    bit full = 1'b1;
    for (int s = 0; s < NSRC; s++) begin
      bit waiting = 1'b0;
      if (!src_on[s]) continue;
      foreach (pending[s][i]) begin
        int u = pending[s][i];
        if (u != id && t_in_dut[u] && !t_sop[u]) waiting = 1'b1;
      end
      if (s != t_src[id] && !waiting) full = 1'b0;
    end
    share_count[t_src[id]]++;
    share_total++;
    if (full) share_starts_full++;
  endfunction

  // Wait until the models have run the next cycle
  task automatic tick();
    @(stepped);
  endtask

  // Stop generating and tick until every TLP from first on has left the sources
  task automatic drain(int first, bit idle_transmit, string failure);
    int guard = 0;
    bit settled;
    generate_on = 1'b0;
    do begin
      tick();
      guard++;
      settled = 1'b1;
      for (int id = first; id < t_count; id++) if (!t_src_done[id]) settled = 1'b0;
    end while (!(settled && (!idle_transmit || !tx_valid)) && guard < 20000);
    check(settled, failure);
  endtask

  // Generate for a window, then drain what it made
  // With alternate_ready set, transmit ready switches between free and 60% every 500 cycles.
  task automatic generate_then_drain(int window, bit alternate_ready, bit idle_transmit,
                                     string failure, output int first);
    first = t_count;
    generate_on = 1'b1;
    for (int k = 0; k < window; k++) begin
      if (alternate_ready && k % 500 == 0) ready_percent = ((k / 500) % 2 == 0) ? 100 : 60;
      tick();
    end
    ready_percent = 100;
    drain(first, idle_transmit, failure);
  endtask

  // Re-initialize the partner's flow control with new flags and limits
  // The flags may change only while fc_limit_valid is low, and the egress clears its consumed
  // counts then, so the transmit side must be idle first to carry no credit over.
  task automatic renew_credits(bit hdr_inf, bit data_inf, int hdr_start, int data_start);
    int guard = 0;
    bit same = 1'b1;
    for (int c = 0; c < QPS_CLASSES; c++)
    if (hdr_infinite[c] != hdr_inf || data_infinite[c] != data_inf) same = 1'b0;
    if (same && hdr_inf && data_inf) return;

    // Wait for an idle transmit side
    while ((tx_valid || tx_tlp >= 0) && guard < 20000) begin
      tick();
      guard++;
    end
    check(!tx_valid && tx_tlp < 0, "transmit side not idle for a credit re-initialization");

    // Drop fc_limit_valid, change the credits, then raise it
    fc_limit_valid = 1'b0;
    repeat (4) tick();
    for (int c = 0; c < QPS_CLASSES; c++) begin
      hdr_consumed[c] = 0;
      data_consumed[c] = 0;
      hdr_infinite[c] = hdr_inf;
      data_infinite[c] = data_inf;
      hdr_limit[c] = hdr_inf ? 0 : hdr_start;
      data_limit[c] = data_inf ? 0 : data_start;
    end
    return_cycle.delete();
    return_cls.delete();
    return_data.delete();
    drive_credits();
    tick();
    fc_limit_valid = 1'b1;
    $display("egress %s port %0d: credits re-initialized at cycle %0d (header %s, data %s)", NAME,
             PORT, cycle, hdr_inf ? "infinite" : $sformatf("%0d", hdr_start),
             data_inf ? "infinite" : $sformatf("%0d", data_start));
  endtask

  // Keep the given sources full and compare their shares with the weights
  task automatic share_window(int sources[$], int weights[$], int payload_dw, int window);
    int weight_sum;
    int guard;
    $display("egress %s port %0d: share window, sources %p, weights %p, %0d-dword payloads", NAME,
             PORT, sources, weights, payload_dw);

    // Set weights and keep only the listed sources busy
    for (int s = 0; s < NSRC; s++) begin
      src_on[s] = 1'b0;
      share_count[s] = 0;
      src_gap[s] = 0;
    end
    weight_sum = 0;
    foreach (sources[i]) begin
      src_on[sources[i]] = 1'b1;
      snap[PORT].arb_weight[sources[i]] = 8'(weights[i]);
      weight_sum += (weights[i] == 0) ? 1 : weights[i];
    end
    for (int s = 0; s < NPORTS; s++) begin
      src_speed[s]  = 5;
      link_speed[s] = 4'd5;
    end
    renew_credits(1'b1, 1'b1, 0, 0);
    fixed_payload = payload_dw;
    ready_percent = 20;
    grant_percent = 100;
    line_grant_percent = 100;
    generate_on = 1'b1;

    // Fill the FIFOs, then count starts
    repeat (400) tick();
    share_total = 0;
    share_starts_full = 0;
    share_on = 1'b1;
    guard = 0;
    while (share_total < window && guard < 200 * window) begin
      tick();
      guard++;
    end
    share_on = 1'b0;

    // Drain
    ready_percent = 100;
    drain(0, 1'b1, "share window did not drain");

    $display("egress %s port %0d: %0d starts, %0d with every other source waiting", NAME, PORT,
             share_total, share_starts_full);

    // Deficit-weighted round robin over equal TLPs gives each source its weight share
    check(share_total >= window, $sformatf("share window saw %0d of %0d starts", share_total, window));
    check(share_starts_full * 100 >= share_total * 95, $sformatf(
          "sources kept a TLP waiting at only %0d of %0d starts", share_starts_full, share_total));
    foreach (sources[i]) begin
      real expected;
      real seen;
      expected = real'((weights[i] == 0) ? 1 : weights[i]) * real'(payload_dw)
          / (real'(weight_sum) * real'(payload_dw));
      seen = real'(share_count[sources[i]]) / real'((share_total == 0) ? 1 : share_total);
      $display("egress %s port %0d: source %0d weight %0d share %0.3f, expected %0.3f", NAME, PORT,
               sources[i], weights[i], seen, expected);
      check(seen >= expected - SHARE_TOLERANCE && seen <= expected + SHARE_TOLERANCE, $sformatf(
            "source %0d with weight %0d took %0.3f of the starts, expected %0.3f", sources[i],
            weights[i], seen, expected));
    end
    for (int s = 0; s < NSRC; s++) if (!src_on[s]) check(share_count[s] == 0, "start from an idle source");

    fixed_payload = 0;
    for (int s = 0; s < NSRC; s++) src_on[s] = 1'b1;
  endtask

  // One header credit per class, so that TLPs start from an idle egress with all
  // their lines written, and line reads that wait for their bank
  // The sources keep their rates and send prompt tails, as in the rate window.
  task automatic bank_wait_window(int window);
    int first;
    int started;
    int buffered;
    int waited;
    int gapped;
    $display("egress %s port %0d: bank wait window of %0d cycles", NAME, PORT, window);

    // Settle, then leave each class one header credit
    drain(0, 1'b1, "bank wait window did not start from an idle egress");
    repeat (110) tick();
    renew_credits(1'b0, 1'b1, 1, 0);
    for (int s = 0; s < NSRC; s++) begin
      src_on[s]  = 1'b1;
      src_gap[s] = $urandom_range(0, 20);
    end
    ready_percent = 100;
    grant_percent = 100;
    line_grant_percent = 100;
    wait_line = -1;
    wait_on = 1'b1;
    rate_on = 1'b1;
    generate_then_drain(window, 1'b0, 1'b0, "bank wait window did not drain", first);
    wait_on = 1'b0;
    rate_on = 1'b0;

    // Every started TLP kept its beats back to back
    started = 0;
    buffered = 0;
    waited = 0;
    gapped = 0;
    for (int id = first; id < t_count; id++) begin
      if (!t_sop[id]) continue;
      started++;
      if (t_buffered[id]) buffered++;
      if (t_buffered[id] && t_waits[id] == 0) waited++;
      if (t_gap[id]) begin
        gapped++;
        if (gapped <= 5)
          check(1'b0, $sformatf("TLP %0d (source %0d, %0d lines, tail good at its first read %0d, %0d waits left) paused inside",
                                id, t_src[id], t_nlines[id], t_buffered[id], t_waits[id]));
      end
    end
    $display("egress %s port %0d: bank wait window sent %0d TLPs, %0d from written lines, %0d with %0d waiting reads, %0d paused",
             NAME, PORT, started, buffered, waited, BANK_WAITS, gapped);
    check(waited >= 20, $sformatf("bank wait window gave %0d TLPs their waiting reads", waited));
    check(gapped == 0, $sformatf("%0d TLPs paused in the bank wait window", gapped));
    renew_credits(1'b1, 1'b1, 0, 0);
  endtask

  // Sources at their link rates, everything else at full speed: no TLP may pause
  task automatic rate_window(int window);
    int first;
    int started;
    int gapped;
    $display("egress %s port %0d: rate window of %0d cycles", NAME, PORT, window);

    // Mixed link speeds, negotiated and kept by the sources
    for (int s = 0; s < NSRC; s++) begin
      src_on[s]  = 1'b1;
      src_gap[s] = $urandom_range(0, 6);
    end
    for (int s = 0; s < NPORTS; s++) begin
      src_speed[s]  = 5 - (($urandom_range(3) == 0) ? $urandom_range(1, 3) : 0);
      link_speed[s] = 4'(src_speed[s]);
    end
    renew_credits(1'b1, 1'b1, 0, 0);
    ready_percent = 100;
    grant_percent = 100;
    line_grant_percent = 100;
    repeat (4) tick();

    // Generate, then drain
    rate_on = 1'b1;
    generate_then_drain(window, 1'b0, 1'b0, "rate window did not drain", first);
    rate_on = 1'b0;

    // Every started TLP of the window kept its beats back to back
    started = 0;
    gapped = 0;
    for (int id = first; id < t_count; id++) begin
      if (!t_rate[id] || !t_sop[id]) continue;
      started++;
      if (t_gap[id]) begin
        gapped++;
        if (gapped <= 5)
          check(1'b0, $sformatf("TLP %0d (source %0d at speed %0d, %0d lines) paused inside",
                                id, t_src[id], src_speed[t_src[id] < NPORTS ? t_src[id] : 0],
                                t_nlines[id]));
      end
    end
    $display("egress %s port %0d: rate window sent %0d TLPs, %0d paused", NAME, PORT, started,
             gapped);
    check(started > 50, $sformatf("rate window started only %0d TLPs", started));
    check(gapped == 0, $sformatf("%0d TLPs paused in the rate window", gapped));
    for (int s = 0; s < NPORTS; s++) begin
      src_speed[s]  = 5;
      link_speed[s] = 4'd5;
    end
  endtask

  // Short TLPs whose tails turn bad from the cycle the egress reads their header on, with the
  // transmit side alternately free and slow
  task automatic head_window_run(int window);
    int first;
    int late;
    int started;
    int pairs_before;
    $display("egress %s port %0d: head window of %0d cycles", NAME, PORT, window);

    // Keep the generator off, because its TLPs are never bad and are picked first
    for (int s = 0; s < NSRC; s++) begin
      src_on[s]  = (s != GEN);
      src_gap[s] = $urandom_range(0, 4);
    end
    renew_credits(1'b1, 1'b1, 0, 0);
    grant_percent = 100;
    line_grant_percent = 100;
    pairs_before = n_bad_pairs;

    // Generate, then drain
    head_window = 1'b1;
    generate_then_drain(window, 1'b1, 1'b1, "head window did not drain", first);
    head_window = 1'b0;
    src_on[GEN] = 1'b1;

    // Count the TLPs that turned bad once the egress had read their header
    late = 0;
    started = 0;
    for (int id = first; id < t_count; id++) begin
      if (t_head_delay[id] < 0 || t_hdr_cycle[id] < 0 || !t_released[id]) continue;
      if (t_final_cycle[id] < t_hdr_cycle[id] || !bad_state(t_state[id])) continue;
      late++;
      if (t_sop[id]) started++;
    end
    $display("egress %s port %0d: head window, %0d TLPs turned bad after their header read, %0d of them started, %0d bad releases in consecutive cycles",
             NAME, PORT, late, started, n_bad_pairs - pairs_before);
    check(late >= 50, $sformatf("only %0d TLPs turned bad after their header read", late));
  endtask

  // Every path FIFO filled while transmit ready is low, then a containment. Every request queued
  // at the close is handed to the generator within the containment bound.
  task automatic full_close_window(int fill);
    longint closed_at;
    longint last_gen;
    int queued;
    int requests;
    int guard;
    bit drained_before;
    $display("egress %s port %0d: full close window", NAME, PORT);

    for (int s = 0; s < NSRC; s++) begin
      src_on[s]  = 1'b1;
      src_gap[s] = 0;
    end
    renew_credits(1'b1, 1'b1, 0, 0);
    ready_percent = 0;
    grant_percent = 100;
    line_grant_percent = 100;
    gen_ready_percent = 100;
    generate_on = 1'b1;
    repeat (fill) tick();
    generate_on = 1'b0;

    // Close with everything queued
    queued = 0;
    requests = 0;
    for (int id = 0; id < t_count; id++) begin
      if (!t_in_dut[id]) continue;
      queued++;
      if (t_cls[id] == QPS_CLS_NP) requests++;
    end
    close_port(1'b1, 1'b0);
    closed_at = cycle;
    guard = 0;
    drained_before = 1'b0;

    // Keep the link down for at least two cycles before the reopen, even when the egress drains
    // first, because the reopen brings new credit flags
    do begin
      if (cycle == closed_at + 12) begin
        link_up = 1'b0;
        fc_limit_valid = 1'b0;
      end
      drained_before = drained;
      tick();
      guard++;
    end while ((!(drained && drained_before) || cycle <= closed_at + 14) && guard < 5000);
    check(drained && drained_before, "full close window did not drain");

    // Requests queued at the close
    last_gen = closed_at;
    for (int id = 0; id < t_count; id++) begin
      if (!t_closed[id] || t_cls[id] != QPS_CLS_NP || !t_gen[id]) continue;
      if (t_gen_cycle[id] > last_gen) last_gen = t_gen_cycle[id];
      if (t_gen_cycle[id] > closed_at + CONTAIN_BOUND && t_enq_cycle[id] < closed_at)
        check(1'b0, $sformatf("request %0d queued at the close handed over %0d cycles after it", id,
                              t_gen_cycle[id] - closed_at));
    end
    $display("egress %s port %0d: full close, %0d TLPs and %0d requests queued, last request handed over after %0d cycles, drained for two cycles after %0d",
             NAME, PORT, queued, requests, last_gen - closed_at, guard);
    check(requests > 0, "full close window queued no request");

    // Reopen
    port_state = PORT_OPEN;
    port_open = 1'b1;
    port_contained = 1'b0;
    link_up = 1'b1;

    // Drive the new credits with the rise of fc_limit_valid, because the models drive them only
    // at the next falling edge
    reset_credits();
    drive_credits();
    fc_limit_valid = 1'b1;
    close_bounded = 1'b0;
    gen_ready_percent = 70;
    ready_percent = 100;
    guard = 0;
    do begin
      tick();
      guard++;
    end while (tx_valid && guard < 1000);
  endtask

  function automatic void close_port(bit contained, bit link_down);
    n_closes++;
    port_state = PORT_CLOSED_STATE;
    close_cycle = cycle;
    close_bounded = contained && !link_down;
    fresh_gone = -1;
    lag_counted = 1'b0;
    port_contained = contained;
    snap[PORT].contain_cpl_ca = $urandom_range(1);
    port_open = 1'b0;
    if (link_down) begin
      link_up = 1'b0;
      fc_limit_valid = 1'b0;
    end
    for (int id = 0; id < t_count; id++) if (!t_src_done[id]) t_closed[id] = 1'b1;
  endfunction

  // Clear the models and drive idle inputs
  function automatic void setup();
    models_on = 1'b0;
    traffic_on = 1'b0;
    reset_hold = 0;
    passed = 0;
    failed = 0;
    finished = 1'b0;
    cycle = 0;
    t_count = 0;
    n_delivered = 0;
    n_nullified = 0;
    n_taken = 0;
    n_logged = 0;
    n_gen = 0;
    n_closes = 0;
    n_gaps = 0;
    n_wraps = 0;
    n_stall_bad = 0;
    n_intx = 0;
    n_intx_evt = 0;
    n_bad_pairs = 0;
    last_bad_release = -10;
    head_window = 1'b0;
    infinite_next = 1'b0;
    drain_lag_max = 0;
    n_stale_after_open = 0;
    lines_free = QPS_LINES;
    fixed_payload = 0;
    rate_on = 1'b0;
    wait_on = 1'b0;
    wait_line = -1;
    share_on = 1'b0;
    share_total = 0;
    share_starts_full = 0;
    for (int s = 0; s < NSRC; s++) begin
      src_on[s] = 1'b1;
      share_count[s] = 0;
    end
    for (int l = 0; l < QPS_LINES; l++) line_owner[l] = -1;
    for (int s = 0; s < NSRC; s++) begin
      for (int e = 0; e < ENTRIES; e++) entry_tlp[s][e] = -1;
      for (int c = 0; c < QPS_CLASSES; c++) begin
        outstanding[s][c] = 0;
        depth[s][c] = qps_path_depth(CFG, s, PORT, c);
      end
      next_start[s] = 0;
      tb_tlp[s] = -1;
      src_gap[s] = 40;
    end
    for (int s = 0; s < NPORTS; s++) begin
      src_speed[s]  = 5;
      src_bits[s]   = 0;
      link_speed[s] = 4'd5;
      link_width[s] = (s == 0) ? 6'd8 : 6'(CFG.down_lanes);
    end
    model_reset();
    snap = '0;
    for (int p = 0; p < QPS_MAX_PORTS; p++) begin
      snap[p].stall_timeout = 24'(STALL_TIMEOUT);
      for (int s = 0; s < QPS_MAX_SRC; s++) snap[p].arb_weight[s] = 8'($urandom_range(0, 8));
    end
    port_contained = 1'b0;
    port_open = 1'b0;
    link_up = 1'b0;
    fc_limit_valid = 1'b0;
    drive_credits();
    tx_ready = 1'b1;
    gen_req_ready = 1'b0;
    hdr_rd_gnt = '{default: 1'b0};
    hdr_rd_rsp = '{default: '0};
    line_rd_gnt = 1'b0;
    line_rd_rsp = '0;
    for (int s = 0; s < NSRC; s++) enq_in[s] = '0;
    for (int s = 0; s < NPORTS; s++) begin
      takeback_req[s] = '0;
      live_in[s] = '0;
    end
    port_state = PORT_OPEN;
    ready_percent = 80;
    grant_percent = 80;
    line_grant_percent = 80;
    gen_ready_percent = 70;
    generate_on = 1'b1;
    stall_episode = 1'b0;
    stall_seen = 1'b0;
    close_bounded = 1'b0;
    last_accept = 0;
    ended = 1'b0;
  endfunction

  // Change the handshake rates, source gaps and link speeds every 2,000 cycles
  function automatic void change_phase();
    case ($urandom_range(4))
      0: begin
        ready_percent = 100;
        grant_percent = 100;
        line_grant_percent = 100;
      end
      1: begin
        ready_percent = 30;
        grant_percent = 60;
        line_grant_percent = 50;
      end
      default: begin
        ready_percent = $urandom_range(50, 100);
        grant_percent = $urandom_range(50, 100);
        line_grant_percent = $urandom_range(50, 100);
      end
    endcase
    for (int s = 0; s < NSRC; s++) src_gap[s] = $urandom_range(2, 60);
    for (int s = 1; s < NPORTS; s++) begin
      src_speed[s]  = ($urandom_range(5) == 0) ? 2 : 5;
      link_speed[s] = 4'(src_speed[s]);
    end

    // Ask for infinite credits at the next link-up, because the partner advertises them only at
    // flow-control initialization
    if ($urandom_range(3) == 0) infinite_next = 1'b1;
  endfunction

  // Clear the models and every input the sources drive, as a reset does
  function automatic void reset_inputs();
    model_reset();
    for (int s = 0; s < NSRC; s++) enq_in[s] = '0;
    for (int s = 0; s < NPORTS; s++) begin
      takeback_req[s] = '0;
      live_in[s] = '0;
    end
    hdr_rd_rsp = '{default: '0};
    hdr_rd_gnt = '{default: 1'b0};
    line_rd_rsp = '0;
    line_rd_gnt = 1'b0;
    port_state = PORT_OPEN;
    port_open = 1'b1;
    link_up = 1'b1;
    fc_limit_valid = 1'b1;
    drive_credits();
  endfunction

  // Hold transmit ready low past the timeout every 5,000 cycles
  function automatic void watch_stall();
    if (!ended && port_state == PORT_OPEN && !stall_episode && cycle % 5000 == 1000) begin
      stall_episode = 1'b1;
    end
    if (stall_episode) begin
      if (stalled) stall_seen = 1'b1;

      // Check that a picked TLP with a bad tail is released without waiting for transmit ready
      if (port_state == PORT_OPEN && port_open) begin
        for (int id = 0; id < t_count; id++) begin
          if (!t_in_dut[id] || t_discarded[id] || !t_final[id] || !bad_state(t_state[id]))
            continue;
          if (t_hdr_cycle[id] < 0 || cycle - t_hdr_cycle[id] < BAD_RELEASE_CYCLES
              || cycle - t_final_cycle[id] < BAD_RELEASE_CYCLES)
            continue;
          if (!t_stall_held[id])
            check(1'b0, $sformatf("bad TLP %0d still held %0d cycles into a transmit stall", id,
                                  BAD_RELEASE_CYCLES));
          t_stall_held[id] = 1'b1;
        end
      end
      if (cycle - last_accept > STALL_TIMEOUT + 40 || port_state != PORT_OPEN)
        stall_episode = 1'b0;
    end
    if (stalled) check(cycle - last_accept >= STALL_TIMEOUT - 2, "stall flagged early");
  endfunction

  // Check that drained follows the last fresh TLP and the transmit register within REOPEN_SLACK
  function automatic void check_drain_lag();
    bit fresh_held = tx_valid;
    for (int id = 0; id < t_count && !fresh_held; id++)
    if (t_in_dut[id] && !t_discarded[id] && !t_stale[id]) fresh_held = 1'b1;
    if (fresh_held) begin
      fresh_gone = -1;
      lag_counted = 1'b0;
    end else begin
      if (fresh_gone < 0) fresh_gone = cycle;
      if (drained) begin
        if (!lag_counted && int'(cycle - fresh_gone) > drain_lag_max)
          drain_lag_max = int'(cycle - fresh_gone);
        lag_counted = 1'b1;
      end else if (cycle - fresh_gone > REOPEN_SLACK) begin
        check(1'b0, $sformatf("egress not drained %0d cycles after its last fresh TLP left",
                              cycle - fresh_gone));
        fresh_gone = cycle;
      end
    end
  endfunction

  // Close the port at random, and reopen it once it has drained
  function automatic void close_or_reopen();
    if (!ended && port_state == PORT_OPEN && cycle >= next_close && !stall_episode) begin
      automatic bit contained = $urandom_range(1);
      automatic bit link_down = contained ? ($urandom_range(2) == 0) : 1'b1;
      close_port(contained, link_down);
      $display("egress %s port %0d: close at cycle %0d (contained %0d, link down %0d)", NAME,
               PORT, cycle, contained, link_down);
    end else if (port_state == PORT_CLOSED_STATE) begin
      if (cycle == close_cycle + 12 && link_up) begin
        link_up = 1'b0;
        fc_limit_valid = 1'b0;
      end
      if (cycle > close_cycle + 5000) begin
        check(1'b0, $sformatf(
              "port did not drain (fresh queued %0d, fetch idle %0d, consume idle %0d, transmit valid %0d)",
              u_dut.queue_fresh, u_dut.fetch_idle, u_dut.consume_idle, tx_valid));
        for (int id = 0; id < t_count; id++)
        if (t_in_dut[id] && !t_discarded[id])
          $display("egress %s port %0d: TLP %0d held, source %0d class %0d tail %0d, INTx %0d, popped at %0d",
                   NAME, PORT, id, t_src[id], t_cls[id], t_state[id], t_intx[id], t_pop_cycle[id]);
        port_state = PORT_OPEN;
      end
      // The egress is drained soon after its last fresh TLP has left, whatever stale TLPs the
      // sources keep queuing
      check_drain_lag();

      // Reopen on drained of the last cycle, as containment does
      if (drained_last && cycle > close_cycle + 40 && $urandom_range(3) == 0) begin
        for (int id = 0; id < t_count; id++)
        if (t_in_dut[id] && !t_discarded[id] && t_closed[id] && !t_stale[id]
            && t_enq_cycle[id] < cycle - 3)
          check(1'b0, $sformatf("drained while fresh TLP %0d is still held", id));
        port_state = PORT_OPEN;
        port_open = 1'b1;
        port_contained = 1'b0;
        link_up = 1'b1;
        fc_limit_valid = 1'b1;

        // Drive the new credits now, because the traffic may end in this cycle and skip the step
        reset_credits();
        drive_credits();
        next_close = cycle + 2000 + $urandom_range(4000);
        close_bounded = 1'b0;
      end
    end
  endfunction

  // Stop the traffic at CYCLES, and tell when everything has left an open port
  function automatic bit traffic_done();
    if (!ended && cycle >= CYCLES) begin
      ended = 1'b1;
      generate_on = 1'b0;
      ready_percent = 100;
      grant_percent = 100;
      line_grant_percent = 100;
      $display("egress %s port %0d: stopping traffic after %0d TLPs", NAME, PORT, t_count);
    end
    if (ended && port_state == PORT_OPEN) begin
      for (int id = 0; id < t_count; id++) if (!t_src_done[id]) return 1'b0;
      return !tx_valid;
    end
    return 1'b0;
  endfunction

  // One cycle of the models and of the random traffic sequence
  function automatic void model_cycle();
    cycle++;
    if (traffic_on && !ended && cycle % 2000 == 0) change_phase();

    // Reset in mid-traffic, held for three cycles
    if (traffic_on && cycle == reset_cycle) begin
      $display("egress %s port %0d: reset at cycle %0d", NAME, PORT, cycle);
      rst_n = 1'b0;
      reset_inputs();
      reset_hold = 3;
      return;
    end

    if (traffic_on) begin
      watch_stall();
      close_or_reopen();
      if (traffic_done()) begin
        traffic_on = 1'b0;
        ->stepped;
        return;
      end
    end

    step();
    if (traffic_on) begin
      drained_last = drained;
      if (cycle >= CYCLES + 20000) traffic_on = 1'b0;
    end
    ->stepped;
  endfunction

  // Run the models at every falling edge
  // They run in a block with no wait inside, which is compiled once as a plain function. Called
  // from every wait of the test sequence instead, they made the C++ many times larger.
  always @(negedge clk) begin
    if (models_on && reset_hold > 0) begin
      reset_hold--;
      if (reset_hold == 0) rst_n = 1'b1;
    end else if (models_on) begin
      model_cycle();
    end
  end

  // Weighted shares of two or more full sources
  task automatic share_windows();
    int sources[$];
    for (int s = 0; s < NPORTS; s++) if (depth[s][QPS_CLS_P] > 0) sources.push_back(s);
    if (sources.size() >= 2) begin
      share_window('{sources[0], sources[1]}, '{1, 4}, 64, SHARE_WINDOW);
      share_window('{sources[0], sources[1]}, '{4, 0}, 32, SHARE_WINDOW);
      if (sources.size() >= 4)
        share_window('{sources[0], sources[1], sources[2], sources[3]}, '{0, 3, 1, 4}, 64,
                     SHARE_WINDOW);
    end else begin
      $display("egress %s port %0d: one port source, no share window", NAME, PORT);
    end
  endtask

  // Check the outcomes and print the totals
  function automatic void final_report();
    final_checks();
    check(stall_seen, "stall timer never fired");
    check(n_delivered > 100 && n_closes > 0 && n_taken > 0 && n_nullified > 0,
          "traffic did not reach every outcome");
    if (PORT == 0) check(n_intx_evt > 10 && n_intx > n_intx_evt, "too few INTx messages consumed");
    $display(
        "egress %s port %0d: %0d TLPs, %0d delivered, %0d nullified, %0d taken back, %0d logged, %0d answered, %0d closes, %0d header wraps, %0d gaps",
        NAME, PORT, t_count, n_delivered, n_nullified, n_taken, n_logged, n_gen, n_closes, n_wraps,
        n_gaps);
    $display("egress %s port %0d: %0d bad TLPs released during transmit stalls", NAME, PORT,
             n_stall_bad);
    $display("egress %s port %0d: %0d INTx messages consumed, %0d events", NAME, PORT, n_intx,
             n_intx_evt);
    $display("egress %s port %0d: %0d stale requests answered after a reopen, drained at most %0d cycles after the last fresh TLP left",
             NAME, PORT, n_stale_after_open, drain_lag_max);
  endfunction

  initial begin
    setup();

    // Reset, then open the port
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    port_open = 1'b1;
    link_up = 1'b1;
    fc_limit_valid = 1'b1;
    $display("egress %s port %0d: start, %0d-bit beats", NAME, PORT, WIDTH);
    next_close  = 2500 + $urandom_range(1500);
    reset_cycle = CYCLES / 2 + $urandom_range(1000);

    // Start the models at the next falling edge, with the random traffic first
    @(posedge clk);
    models_on  = 1'b1;
    traffic_on = 1'b1;
    while (traffic_on) tick();

    // Run the directed windows
    share_windows();
    rate_window(3000);
    bank_wait_window(6000);
    head_window_run(3000);
    full_close_window(1500);
    models_on = 1'b0;

    final_report();
    finished = 1'b1;
  end

endmodule
