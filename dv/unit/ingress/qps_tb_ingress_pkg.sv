// Ingress unit testbench types

package qps_tb_ingress_pkg;
  import qps_pkg::*;

  // One TLP as the partner sends it, with what the testbench expects of it
  class tlp_c;
    int id;
    byte unsigned bytes[$];
    logic [QPS_HDR_BITS-1:0] hdr;
    int hdr_dw;
    int payload_dw;
    bit digest;
    bit poisoned;
    bit has_data;
    qps_class_e cls;
    int credits;
    int lines;
    bit cfg_io_write;
    bit is_cfg;
    bit is_cfg1;
    bit is_np_request;
    bit is_msg;

    // Errors put in by the testbench
    bit nullify;
    bit hdr_bad;
    bit len_bad;
    bit truncate;
    bit overflow;
    int eop_dwords = -1;
    bit empty_eop;

    // Events put in by a directed case, at a beat index (-1 for none)
    int trigger_beat = -1;
    int pause_beat = -1;
    int link_cut_beat = -1;
    int fail_beat = -1;
    int fail_gap;
    bit fc_drop;
    bit triggered;
    bit route_fixed;
    qps_route_rsp_t fixed_rsp;

    // Receive events seen by the port
    bit contained_sop;
    bit caught;
    bit cut;
    bit link_cut;
    bit failed;
    bit dwords_bad;
    bit end_nullified;
    bit sent_done;
    bit settled;
    bit poison_hit;
    int end_cycle;

    // Routing
    qps_route_rsp_t rsp;
    bit routed;
    bit read_open;

    // Outcome
    bit resolved;
    bit stored;
    bit forward;
    qps_tail_e tail;
    bit any_bad_tail;
    int deliveries_due;
    int deliveries;
    bit answer_due;
    bit answered;
    bit abandoned;
    int abandons;
    bit closed_logged;
  endclass

  // Expected log record
  typedef struct {
    qps_reason_e reason;
    logic [QPS_HDR_BITS-1:0] hdr;
    int id;
  } rec_t;

  // Token as queued at one egress
  typedef struct {
    int entry;
    qps_class_e cls;
    qps_token_t token;
    logic [QPS_MAX_PORTS-1:0] mask;
    bit picked;
    int id;
  } queued_t;

  typedef enum int {
    R_IDLE,
    R_DELAY,
    R_ASK,
    R_WAIT,
    R_RUN,
    R_END
  } reader_state_e;

  // A beat driven in one cycle is on the port in the next (T), and its receive event is sampled
  // in T + 6, the cycle in which its trigger takes effect
  localparam int EVENT_DELAY = 7;

  // Cumulative percentages of the random TLP kinds: memory write, memory read, completion with
  // and without data, message with and without data, configuration read and write, I/O write
  // and fetch-and-add
  localparam int unsigned KIND_LIMIT[10] = '{30, 45, 60, 65, 70, 74, 82, 90, 94, 100};

  // One receive cycle for the port, with the link and credit events of the same cycle
  typedef struct packed {
    logic                     valid;
    logic                     sop;
    logic                     eop;
    logic                     nullify;
    logic [QPS_LINE_BITS-1:0] data;
    logic [QPS_DWORDS_W-1:0]  dwords;
    logic                     contain_drop;
    logic                     link_back;
    logic                     link_down;
    logic                     fc_drop;
  } beat_t;

  // Outputs of the unit as the harness samples them in one cycle
  typedef struct packed {
    qps_route_req_t         route_req;
    qps_line_wr_t           line_wr;
    qps_line_ref_t          line_free;
    qps_pool_req_t          pool_req;
    qps_log_rec_t           log_rec;
    qps_rx_event_t          rx_event;
    qps_enq_t               enq;
    qps_live_t              live;
    qps_takeback_req_t      takeback_req;
    logic                   takeback_pending;
    qps_gen_req_t           gen_req;
    qps_cfg_req_t           cfg_req;
    logic [QPS_MAX_SRC-1:0] hdr_rd_gnt;
    qps_hdr_rd_rsp_t        hdr_rd_rsp;
    logic                   ido_req_enable;
    logic                   ido_cpl_enable;
    logic                   self_close;
  } sample_t;

  // Header dword in specification order from four bytes
  function automatic logic [31:0] spec_dw(byte unsigned b0, byte unsigned b1, byte unsigned b2,
                                          byte unsigned b3);
    return {b0, b1, b2, b3};
  endfunction

  // Models of the partner, routing, buffer, egress readers and generator around one ingress. The
  // harness module keeps only the signals and the timing, so that Verilator builds this code once
  // for every port and calls it rather than expanding it at each use.
  class harness_c;
    string name;
    int unsigned port;
    int nports;
    int nsrc;
    int gen;
    int beat_bytes;
    int beat_dw;
    int gap_limit;
    qps_fc_t credits;
    int reach[$];

    // Results
    int passed;
    int failed;
    int fail_prints;
    int seen_reason[QPS_REASONS];
    int seen_takeback;
    int seen_taken;
    int seen_abandon;
    int seen_drained;
    int seen_shared;
    int seen_live_read;
    int seen_ingress_free;
    int seen_grow;
    int seen_shrink;
    int seen_nullified_tail;
    int seen_cfg;
    int sent_reserved_route;
    int seen_ur;
    int seen_self_close;
    int seen_fail_open;
    int seen_poisoned_event;
    int seen_consumed_poison;
    int seen_poison_drop;
    int seen_overflow_event;
    int seen_malformed_event;
    int seen_double_event;

    // Stimulus and expectations
    int unsigned rng;
    tlp_c tlps[int];
    tlp_c send_q[$];
    tlp_c route_q[$];
    tlp_c resolve_q[$];
    rec_t rec_due[$];
    int next_id;
    int mps_code;
    int cycle;
    int consumed_hdr[3];
    int consumed_data[3];
    bit force_forward;
    bit hold_readers;
    int route_egress;
    bit hold_egress[QPS_MAX_PORTS];
    int drain_budget[QPS_MAX_PORTS];
    bit prompt_readers;
    int last_read_id[QPS_MAX_SRC];
    qps_route_rsp_t route_pipe[QPS_ROUTE_LAT];

    // Sender and the receive rules of the port
    bit contain_drop_next;
    bit self_close;
    bit poison_arm;
    int now;
    qps_rx_event_t event_due[int];
    qps_rx_event_t event_seen[int];
    bit closed_model;
    int release_at;
    tlp_c cur;
    int cur_beat;
    int cur_beats;
    int pause_at;
    int pause_len;
    bit sending;
    bit model_in_tlp;
    bit model_discard;
    int model_gap;
    tlp_c model_tlp;
    tlp_c ended_last;
    int idle_gap;
    int max_idle;
    int link_down_left;

    // Buffer
    logic [QPS_LINE_BITS-1:0] line_data[QPS_LINES];
    bit line_used[QPS_LINES];
    int line_free_q[$];
    int done_q[$];
    int done_time[$];
    int last_done_time;
    int lines_held;
    int pool_lines;

    // Egress readers and the generator
    queued_t egress_q[QPS_MAX_PORTS][$];
    int newest_entry[QPS_MAX_PORTS][3];
    reader_state_e rstate[QPS_MAX_SRC];
    queued_t rtok[QPS_MAX_SRC];
    int rdelay[QPS_MAX_SRC];
    int rgrant[QPS_MAX_SRC];
    bit rfinal[QPS_MAX_SRC];
    qps_tail_e rtail[QPS_MAX_SRC];
    int rcount[QPS_MAX_SRC];
    logic [QPS_MAX_TLP_LINES-1:0][QPS_LINE_W-1:0] rlines[QPS_MAX_SRC];
    tlp_c rtlp[QPS_MAX_SRC];
    int rabandon_at[QPS_MAX_SRC];
    bit rabandoned[QPS_MAX_SRC];
    bit rdrain[QPS_MAX_SRC];
    int rfreed[QPS_MAX_SRC];
    bit rwatch[QPS_MAX_SRC];
    int answer_entry[$];
    bit answer_cfg[$];
    qps_cfg_req_t answer_req[$];
    qps_gen_req_t answer_gen[$];

    // Inputs of the unit for the next cycle
    qps_route_rsp_t route_rsp_out;
    qps_line_ref_t line_wr_done_out;
    logic pool_gnt_out;
    qps_takeback_rsp_t takeback_rsp_out[QPS_MAX_PORTS];
    qps_hdr_rd_req_t hdr_rd_req_out[QPS_MAX_SRC];
    qps_release_t release_out[QPS_MAX_SRC];

    function new(string name, int unsigned port, int nports, int width, int gap_limit,
                 qps_fc_t credits, int unsigned seed, int unsigned num_down);
      this.name = name;
      this.port = port;
      this.nports = nports;
      this.nsrc = nports + 1;
      this.gen = nports;
      this.beat_bytes = width / 8;
      this.beat_dw = width / 32;
      this.gap_limit = gap_limit;
      this.credits = credits;
      rng = seed * 32'h9E3779B1 + port * 32'h85EBCA77 + 32'h1234567 + num_down;
      if (rng == 0) rng = 1;
      next_id = 1;
      mps_code = 2;
      max_idle = 3;
    endfunction

    // Random numbers
    function int unsigned rand32();
      rng ^= rng << 13;
      rng ^= rng >> 17;
      rng ^= rng << 5;
      return rng;
    endfunction

    function int unsigned urange(int unsigned low, int unsigned high);
      return low + rand32() % (high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return (rand32() % 100) < percent;
    endfunction

    function void check(bit ok, string what);
      if (ok) passed++;
      else begin
        failed++;
        if (fail_prints < 40) $display("[%s] FAIL at %0t: %s", name, $time, what);
        fail_prints++;
      end
    endfunction

    // Credits
    function int hdr_credit(int cls);
      return int'(qps_hdr_credits(credits, cls));
    endfunction

    function int min_data_credit(int cls);
      return int'(qps_data_credits(credits, cls));
    endfunction

    // Partner credit check (limit minus consumed, modulo the field, at most half)
    function bit credit_fits(tlp_c t, qps_fc_t fc_adv);
      int hdr_left;
      int data_left;
      hdr_left = (int'(qps_hdr_credits(fc_adv, t.cls)) - (consumed_hdr[t.cls] + 1)) & 8'hff;
      data_left = (int'(qps_data_credits(fc_adv, t.cls)) - (consumed_data[t.cls] + t.credits))
          & 12'hfff;
      return hdr_left <= 128 && data_left <= 2048;
    endfunction

    function int reach_mask();
      int mask;
      mask = 0;
      foreach (reach[i]) mask |= 1 << reach[i];
      return mask;
    endfunction

    // Build one TLP
    function tlp_c make_tlp(int kind, bit errors);
      tlp_c t;
      logic [31:0] dw[4];
      int fmt;
      int tlp_type;
      int length;
      int addr_dw;
      int mps_dw;
      int bad_kind;
      bit four;
      t = new();
      t.id = next_id;
      next_id++;
      mps_dw = 32 << (mps_code > 2 ? 2 : mps_code);
      four = chance(50);
      length = 1;
      addr_dw = 0;
      dw[0] = '0;
      dw[1] = {16'(t.id), 8'(rand32()), 4'hf, 4'hf};
      dw[2] = rand32();
      dw[3] = rand32();
      case (kind)
        0: begin  // memory write
          fmt = four ? 3 : 2;
          tlp_type = 0;
          length = chance(30) ? mps_dw : int'(urange(1, mps_dw));
        end
        1: begin  // memory read
          fmt = four ? 1 : 0;
          tlp_type = 0;
          length = int'(urange(1, 128));
        end
        2: begin  // completion with data
          fmt = 2;
          tlp_type = 5'b01010;
          length = chance(30) ? mps_dw : int'(urange(1, mps_dw));
          dw[1] = {16'(t.id), 3'b000, 1'b0, 12'(length * 4)};
        end
        3: begin  // completion without data
          fmt = 0;
          tlp_type = 5'b01010;
          dw[1] = {16'(t.id), 3'b001, 1'b0, 12'd4};
        end
        4: begin  // message
          fmt = 1;
          tlp_type = 5'b10000 | int'(urange(0, 5));
        end
        5: begin  // message with data
          fmt = 3;
          tlp_type = 5'b10000 | int'(urange(0, 4));
          length = int'(urange(1, mps_dw));
        end
        6, 7: begin  // configuration
          fmt = (kind == 7) ? 2 : 0;
          tlp_type = chance(50) ? 5'b00101 : 5'b00100;
          dw[1] = {16'(t.id), 8'(rand32()), 4'h0, 4'(urange(1, 15))};
          dw[2] = {8'(rand32()), 8'(rand32()), 4'h0, 4'(rand32()), 6'(rand32()), 2'b00};
        end
        8: begin  // I/O write
          fmt = 2;
          tlp_type = 5'b00010;
          dw[1] = {16'(t.id), 8'(rand32()), 4'h0, 4'hf};
        end
        default: begin  // fetch and add
          fmt = four ? 3 : 2;
          tlp_type = 5'b01100;
          length = int'(urange(1, 2));
        end
      endcase

      // Keep memory requests within a 4 KB page
      if (tlp_type == 0 || tlp_type == 5'b01100) addr_dw = int'(urange(0, 1024 - length));

      // Align an 8-byte AtomicOp operand
      if (tlp_type == 5'b01100 && length == 2) addr_dw = addr_dw & ~1;

      bad_kind = 0;
      if (errors && chance(5)) begin
        t.hdr_bad = 1'b1;
        bad_kind  = int'(urange(0, 4));
        case (bad_kind)
          0: begin
            kind = 0;
            fmt = 2;
            tlp_type = 0;
            length = (mps_dw < 128) ? mps_dw + int'(urange(1, 8)) : 129;
            addr_dw = 0;
          end
          1: begin
            fmt = 0;
            tlp_type = 5'b00011;
            length = 1;
          end
          2: begin
            kind = 1;
            fmt = 0;
            tlp_type = 0;
            length = 8;
            addr_dw = 1020;
          end
          3: begin
            kind = 6;
            fmt = 0;
            tlp_type = 5'b00100;
            length = 2;
          end
          default: begin
            kind = chance(50) ? 4 : 5;
            fmt = (kind == 5) ? 3 : 1;
            tlp_type = 5'b10110 | int'(urange(0, 1));
            length = 1;
            sent_reserved_route++;
          end
        endcase
      end

      if (tlp_type == 0 || tlp_type == 5'b01100) begin
        if (fmt[0]) begin
          dw[2] = rand32() | 32'h1;
          dw[3] = {20'(rand32()), 10'(addr_dw), 2'b00};
        end else begin
          dw[2] = {20'(rand32()), 10'(addr_dw), 2'b00};
        end
        dw[1][7:4] = (length == 1) ? 4'h0 : 4'hf;
      end

      t.digest = chance(20);
      t.has_data = fmt[1];
      t.poisoned = t.has_data && chance(8);
      dw[0] = {
        3'(fmt),
        5'(tlp_type),
        1'b0,
        3'(kind == 6 || kind == 7 || kind == 8 ? 0 : rand32()),
        1'b0,
        1'(rand32()),
        2'b00,
        t.digest,
        t.poisoned,
        2'(rand32()),
        2'b00,
        10'(length)
      };
      t.hdr_dw = fmt[0] ? 4 : 3;
      t.hdr = '0;
      for (int i = 0; i < t.hdr_dw; i++) t.hdr = qps_hdr_set_dw(t.hdr, i, dw[i]);
      t.payload_dw = int'(qps_hdr_payload_dw(t.hdr));
      t.cls = qps_hdr_class(t.hdr);
      t.credits = (t.payload_dw + 3) / 4;
      t.lines = int'(qps_payload_lines(11'(t.payload_dw), t.digest));
      t.is_cfg = tlp_type == 5'b00100 || tlp_type == 5'b00101;
      t.is_cfg1 = tlp_type == 5'b00101;
      t.cfg_io_write = t.has_data && (t.is_cfg || tlp_type == 5'b00010);
      t.is_np_request = t.cls == QPS_CLS_NP;
      t.is_msg = tlp_type[4:3] == 2'b10;

      // Serialize
      for (int i = 0; i < t.hdr_dw; i++) begin
        for (int b = 0; b < 4; b++) t.bytes.push_back(byte'(dw[i] >> (24 - 8 * b)));
      end
      for (int i = 0; i < 4 * (t.payload_dw + int'(t.digest)); i++)
      t.bytes.push_back(byte'(rand32()));

      // Length errors
      if (errors && !t.hdr_bad && chance(4)) begin
        t.len_bad = 1'b1;
        if (t.payload_dw >= 2 && chance(50)) begin
          for (int i = 0; i < 4; i++) void'(t.bytes.pop_back());
        end else begin
          for (int i = 0; i < 4; i++) t.bytes.push_back(byte'(rand32()));
        end
      end
      if (errors && chance(5)) t.nullify = 1'b1;
      tlps[t.id] = t;
      return t;
    endfunction

    function tlp_c random_tlp(bit errors);
      int unsigned pick;
      int kind;
      pick = urange(0, 99);
      kind = 0;
      while (kind < 9 && pick >= KIND_LIMIT[kind]) kind++;
      return make_tlp(kind, errors);
    endfunction

    // A posted write of at least 64 payload dwords, forwarded, so that it is open for several beats
    function tlp_c long_write();
      tlp_c t;
      t = make_tlp(0, 1'b0);
      while (t.payload_dw < 64) begin
        tlps.delete(t.id);
        t = make_tlp(0, 1'b0);
      end
      return t;
    endfunction

    // A posted write of the given size in beats, without errors
    function tlp_c posted_of_beats(int low, int high);
      for (int tries = 0; tries < 20000; tries++) begin
        tlp_c t;
        int beats;
        t = make_tlp(0, 1'b0);
        beats = (t.bytes.size() + beat_bytes - 1) / beat_bytes;
        if (beats >= low && beats <= high) return t;
        tlps.delete(t.id);
      end
      $fatal(1, "[%s] no posted write of %0d to %0d beats", name, low, high);
      return null;
    endfunction

    // A posted write of one data credit
    function tlp_c small_posted();
      for (int tries = 0; tries < 20000; tries++) begin
        tlp_c t;
        t = make_tlp(0, 1'b0);
        if (t.credits == 1) return t;
        tlps.delete(t.id);
      end
      $fatal(1, "[%s] no posted write of one data credit", name);
      return null;
    endfunction

    function int beats_of(tlp_c t);
      return (t.bytes.size() + beat_bytes - 1) / beat_bytes;
    endfunction

    // A TLP of one beat, with a header error if asked for
    function tlp_c one_beat_tlp(bit bad);
      for (int tries = 0; tries < 20000; tries++) begin
        tlp_c t;
        t = make_tlp(int'(urange(0, 9)), bad);
        if (beats_of(t) == 1 && (!bad || t.hdr_bad) && !t.nullify && !t.len_bad) return t;
        tlps.delete(t.id);
      end
      $fatal(1, "[%s] no TLP of one beat", name);
      return null;
    endfunction

    // A poisoned message with data and the given routing, without errors
    function tlp_c poisoned_message(logic [2:0] routing);
      for (int tries = 0; tries < 20000; tries++) begin
        tlp_c t;
        t = make_tlp(5, 1'b0);
        if (t.poisoned && qps_hdr_type(t.hdr) == {2'b10, routing}) return t;
        tlps.delete(t.id);
      end
      $fatal(1, "[%s] no poisoned message of routing %3b", name, routing);
      return null;
    endfunction

    // Send a one-beat TLP with an eop dwords field of 0. Dword 0 then reads as 0, so the TLP is
    // received as a 3-dword MRd of Length 0, which takes one non-posted header credit and fails
    // the byte-enable check as well. The bits of header dwords 1 to 3 are undefined in such a
    // beat, and the partner sends them as 0 so that the logged header is known.
    function void empty_one_beat(tlp_c t);
      for (int i = 4; i < 16 && i < t.bytes.size(); i++) t.bytes[i] = 8'h00;
      t.eop_dwords = 0;
      t.hdr = '0;
      t.hdr_dw = 3;
      t.payload_dw = 0;
      t.cls = QPS_CLS_NP;
      t.credits = 0;
      t.lines = 0;
      t.has_data = 1'b0;
      t.poisoned = 1'b0;
      t.digest = 1'b0;
      t.hdr_bad = 1'b1;
      t.is_cfg = 1'b0;
      t.is_cfg1 = 1'b0;
      t.cfg_io_write = 1'b0;
      t.is_np_request = 1'b1;
      t.is_msg = 1'b0;
    endfunction

    // A memory write that stalls past the gap limit if it spans more than one beat
    function tlp_c stalled_write();
      tlp_c t;
      t = make_tlp(0, 1'b0);
      if (t.bytes.size() > beat_bytes) t.truncate = 1'b1;
      t.nullify = 1'b0;
      return t;
    endfunction

    // Routing model
    function qps_route_rsp_t route_choice(tlp_c t);
      qps_route_rsp_t rsp;
      int r;
      rsp = '0;
      rsp.valid = 1'b1;
      rsp.target = QPS_TGT_EGRESS;
      rsp.bridge = QPS_PORT_W'(urange(0, nports - 1));
      rsp.egress_mask[reach[urange(0, reach.size()-1)]] = 1'b1;
      if (route_egress >= 0) begin
        rsp.egress_mask = '0;
        rsp.egress_mask[route_egress] = 1'b1;
      end
      if (t.route_fixed) return t.fixed_rsp;
      if (force_forward) return rsp;
      r = int'(urange(0, 99));
      if (t.is_cfg) begin
        if (r < 40) rsp.target = QPS_TGT_CONFIG;
        else if (r < 60) rsp.target = QPS_TGT_UR;
        else rsp.convert_type0 = t.is_cfg1 && chance(50);
      end else if (t.is_np_request) begin
        if (r < 12) rsp.target = QPS_TGT_UR;
      end else if (t.cls == QPS_CLS_CPL) begin
        if (r < 6) begin
          rsp.target = QPS_TGT_DROP;
          rsp.reason = QPS_RSN_UNEXPECTED_CPL;
        end
      end else begin
        if (r < 6) begin
          rsp.target = QPS_TGT_DROP;
          rsp.reason = chance(50) ? QPS_RSN_UNSUPPORTED : QPS_RSN_ACCESS;
        end else if (r < 10 && t.is_msg) begin
          rsp.target = QPS_TGT_CONSUME;
        end else if (r < 12) begin
          rsp.egress_mask = '0;
        end else if (r < 30 && reach.size() > 1) begin
          for (int i = 0; i < reach.size(); i++) if (chance(70)) rsp.egress_mask[reach[i]] = 1'b1;
        end
      end
      return rsp;
    endfunction

    // Outcome of a TLP once it is routed and fully received, by the first receive rule that applies
    function void resolve(tlp_c t);
      bit dropped;
      rec_t rec;
      t.forward = t.rsp.target == QPS_TGT_EGRESS && t.rsp.egress_mask != '0;
      t.stored = !(t.contained_sop || t.hdr_bad || t.overflow) && (t.forward
          || t.rsp.target == QPS_TGT_UR || t.rsp.target == QPS_TGT_CONFIG);
      rec.hdr = t.hdr;
      rec.id = t.id;
      rec.reason = QPS_RSN_MALFORMED;
      dropped = 1'b1;
      if (t.contained_sop) rec.reason = QPS_RSN_CONTAINED;
      else if (t.cut) rec.reason = QPS_RSN_TRUNCATED;
      else if (t.failed || t.dwords_bad) rec.reason = QPS_RSN_MALFORMED;
      else if (t.hdr_bad) rec.reason = QPS_RSN_MALFORMED;
      else if (t.overflow) rec.reason = QPS_RSN_OVERFLOW;
      else if (t.len_bad) rec.reason = QPS_RSN_MALFORMED;
      else if (t.caught) rec.reason = QPS_RSN_CONTAINED;
      else if (t.poison_hit) rec.reason = QPS_RSN_POISONED;
      else dropped = 1'b0;

      // Tail state that the egress readers see. A TLP caught in flight may have its stored copy
      // ended early, so any bad state is accepted for it. A TLP failed by a sop has its stored
      // copy nullified.
      t.any_bad_tail = t.caught && !t.end_nullified;
      if (t.end_nullified || t.failed) t.tail = QPS_TAIL_NULLIFIED;
      else if (t.cut || (t.caught && !t.len_bad && !t.dwords_bad)) t.tail = QPS_TAIL_BAD;
      else if (t.len_bad || t.dwords_bad) t.tail = QPS_TAIL_MALFORMED;
      else t.tail = QPS_TAIL_GOOD;

      if (t.end_nullified) begin
        t.resolved = 1'b1;
        return;
      end
      expect_event(t, dropped, rec.reason);
      if (dropped) begin
        rec_due.push_back(rec);
      end else if (t.stored) begin
        if (t.poisoned) begin
          rec.reason = QPS_RSN_POISONED;
          rec_due.push_back(rec);
        end
        if (t.forward) t.deliveries_due = $countones(t.rsp.egress_mask);
        else t.answer_due = 1'b1;
      end else if (t.rsp.target == QPS_TGT_DROP) begin
        rec.reason = t.rsp.reason;
        rec_due.push_back(rec);
      end
      t.resolved = 1'b1;
    endfunction

    // Receive events of a TLP that has not ended nullified, in the cycle its checks end. A poisoned
    // TLP that passes rules 1 to 5 counts whatever its outcome, also without a record.
    function void expect_event(tlp_c t, bit dropped, qps_reason_e reason);
      qps_rx_event_t bits;
      int at;
      bits = '0;
      if (dropped) begin
        bits.malformed = reason inside {QPS_RSN_MALFORMED, QPS_RSN_TRUNCATED};
        bits.overflow = reason == QPS_RSN_OVERFLOW;
        bits.poisoned = reason == QPS_RSN_POISONED;
        bits.poison_drop = reason == QPS_RSN_POISONED;
      end else begin
        bits.poisoned = t.poisoned;
        if (t.poisoned && !t.forward && !(t.rsp.target inside {QPS_TGT_UR, QPS_TGT_CONFIG,
            QPS_TGT_DROP}))
          seen_consumed_poison++;
      end
      if (bits == '0) return;
      at = t.end_cycle + EVENT_DELAY;
      if (!event_due.exists(at)) event_due[at] = '0;
      event_due[at] |= bits;
    endfunction

    // Compare the receive events seen with those expected, by cycle
    function void check_events(string what);
      int mismatches;
      mismatches = 0;
      foreach (event_due[at]) begin
        qps_rx_event_t seen;
        seen = event_seen.exists(at) ? event_seen[at] : '0;
        if (seen != event_due[at]) begin
          check(1'b0, $sformatf("%s: receive events in cycle %0d: %4b, expected %4b", what, at,
                                seen, event_due[at]));
          mismatches++;
        end
      end
      foreach (event_seen[at]) begin
        if (!event_due.exists(at)) begin
          check(1'b0, $sformatf("%s: receive events in cycle %0d: %4b, expected none", what, at,
                                event_seen[at]));
          mismatches++;
        end
      end
      check(mismatches == 0, $sformatf("%s: receive events match the model", what));
      event_due.delete();
      event_seen.delete();
    endfunction

    // Receive events seen for a TLP, once its checks have ended
    function qps_rx_event_t events_of(tlp_c t);
      int at;
      at = t.end_cycle + EVENT_DELAY;
      return event_seen.exists(at) ? event_seen[at] : '0;
    endfunction

    // One cycle of the sender and of the receive rules of the port
    function beat_t drive(bit fc_valid, qps_fc_t fc_adv, bit self_close_now, int now_cycle);
      beat_t beat;
      bit link_cut;
      self_close = self_close_now;
      now = now_cycle;
      beat = '0;
      beat.dwords = QPS_DWORDS_W'(beat_dw);
      link_cut = 1'b0;

      // Bring the link back after a directed cut
      if (link_down_left > 0) begin
        link_down_left--;
        if (link_down_left == 0) beat.link_back = 1'b1;
      end

      // Leave a directed TLP open at its fail beat, so that the next sop arrives inside it
      if (sending && cur.fail_beat >= 0 && cur_beat == cur.fail_beat) begin
        sending  = 1'b0;
        idle_gap = cur.fail_gap;
      end

      if (!sending && send_q.size() > 0 && fc_valid && idle_gap == 0 && link_down_left == 0) begin
        if (send_q[0].overflow || credit_fits(send_q[0], fc_adv)) begin
          cur = send_q.pop_front();
          cur_beat = 0;
          cur_beats = (cur.bytes.size() + beat_bytes - 1) / beat_bytes + int'(cur.empty_eop);
          sending = 1'b1;
          pause_at = cur.pause_beat >= 0 ? cur.pause_beat :
              cur.truncate ? int'(urange(1, cur_beats - 1)) : -1;
          pause_len = gap_limit + int'(urange(1, 10));
          if (!cur.nullify) begin
            consumed_hdr[cur.cls] += 1;
            consumed_data[cur.cls] += cur.credits;
          end
          route_q.push_back(cur);
          resolve_q.push_back(cur);
        end
      end

      // Contain the port at a chosen beat of a directed TLP, optionally dropping fc_valid as the
      // containment unit does
      if (sending && cur.trigger_beat >= 0 && cur_beat >= cur.trigger_beat && !cur.triggered) begin
        cur.triggered = 1'b1;
        contain_drop_next = 1'b1;
        if (cur.fc_drop) beat.fc_drop = 1'b1;
      end

      // The beats of an open TLP keep coming after fc_valid falls
      if (sending && (fc_valid || cur_beat > 0)) begin
        if (cur_beat == cur.link_cut_beat) begin
          link_cut = 1'b1;
          sending = 1'b0;
          beat.link_down = 1'b1;
          link_down_left = int'(urange(3, 12));
        end else if (cur_beat == pause_at && pause_len > 0) begin
          pause_len--;
        end else if (idle_gap > 0 && cur_beat > 0) begin
          idle_gap--;
        end else begin
          beat.valid = 1'b1;
          beat.sop = cur_beat == 0;
          beat.eop = cur_beat == cur_beats - 1;
          for (int b = 0; b < beat_bytes; b++) begin
            int index;
            index = cur_beat * beat_bytes + b;
            if (index < cur.bytes.size()) beat.data[8*b+:8] = cur.bytes[index];
          end
          if (beat.eop) begin
            beat.dwords = QPS_DWORDS_W'((cur.bytes.size() / 4) - cur_beat * beat_dw);
            if (cur.eop_dwords >= 0) beat.dwords = QPS_DWORDS_W'(cur.eop_dwords);
            beat.nullify = cur.nullify;
          end
          cur_beat++;
          if (beat.eop) begin
            sending  = 1'b0;
            idle_gap = chance(60) ? 0 : int'(urange(1, max_idle));
            if (chance(1)) idle_gap = gap_limit;
          end else if (chance(10)) begin
            idle_gap = chance(3) ? gap_limit : int'(urange(1, 3));
          end
        end
      end else if (idle_gap > 0 && !sending) begin
        idle_gap--;
      end

      // Receive rules as the port applies them. Containment that the port sees in any cycle from
      // the one after a TLP's sop to the one after its tail catches the TLP in flight.
      if (ended_last != null) begin
        if (contain_drop_next) ended_last.caught = 1'b1;
        ended_last.settled = 1'b1;
      end
      ended_last = null;
      if (beat.valid && beat.sop) begin
        bit closed_before;
        closed_before = closed_model;
        if (model_in_tlp) fail_open_tlp(model_tlp);
        model_tlp = cur;
        cur.contained_sop = contain_drop_next || closed_before;
        cur.poison_hit = port != 0 && poison_arm && cur.poisoned
            && qps_hdr_type(cur.hdr) == 5'b00000;

        // The TLP whose sop triggers containment is open at the trigger
        if (closed_model && !closed_before) cur.caught = 1'b1;
        model_in_tlp = !beat.eop;
        model_discard = 1'b0;
        model_gap = 0;
        if (beat.eop) begin
          cur.end_nullified = beat.nullify;
          cur.dwords_bad = eop_dwords_bad(beat);
          cur.sent_done = 1'b1;
          cur.end_cycle = now;
          ended_last = cur;
          close_after(cur);
        end
      end else if (model_in_tlp) begin
        if (contain_drop_next) model_tlp.caught = 1'b1;
        if (link_cut) begin
          end_with_link(model_tlp);
          model_in_tlp = 1'b0;
          ended_last = model_tlp;
        end else if (beat.valid) begin
          model_gap = 0;
          if (beat.eop) begin
            model_tlp.end_nullified = beat.nullify;
            model_tlp.dwords_bad = eop_dwords_bad(beat);
            model_tlp.sent_done = 1'b1;
            model_tlp.end_cycle = now;
            model_in_tlp = 1'b0;
            ended_last = model_tlp;
            close_after(model_tlp);
          end
        end else if (model_gap == gap_limit) begin
          cut_tlp(model_tlp);
          close_after(model_tlp);
          model_in_tlp  = 1'b0;
          model_discard = 1'b1;
          ended_last = model_tlp;
        end else begin
          model_gap++;
        end
      end else if (beat.valid && model_discard && beat.eop) begin
        model_discard = 1'b0;
      end

      beat.contain_drop = contain_drop_next;
      return beat;
    endfunction

    // A received eop fails framing when its dwords field is 0 or above the beat, or when it ends
    // a TLP shorter than 3 dwords
    function bit eop_dwords_bad(beat_t beat);
      return !beat.nullify && (beat.dwords == '0 || int'(beat.dwords) > beat_dw
          || (beat.sop && beat.dwords < 3));
    endfunction

    // Close the port model after the eop, failing sop or gap-limit cycle of a TLP that is an
    // enabled trigger. The malformed and overflow triggers are enabled together.
    function void close_after(tlp_c t);
      bit trigger;
      if (port == 0 || contain_drop_next || closed_model) return;
      if (t.contained_sop || t.end_nullified) return;
      if (t.cut || t.failed || t.dwords_bad || t.hdr_bad || t.overflow || t.len_bad)
        trigger = self_close;
      else trigger = !t.caught && t.poison_hit && poison_arm;
      if (trigger) closed_model = 1'b1;
    endfunction

    // A TLP ended before its eop counts against credits even if it was to end nullified
    function void end_early(tlp_c t);
      t.sent_done = 1'b1;
      if (t.nullify) begin
        consumed_hdr[t.cls] += 1;
        consumed_data[t.cls] += t.credits;
      end
    endfunction

    // The gap limit ends the TLP
    function void cut_tlp(tlp_c t);
      t.cut = 1'b1;
      t.end_cycle = now;
      end_early(t);
    endfunction

    // A sop inside an open TLP ends that TLP. The gap limit ends it instead if it fires in the
    // same cycle.
    function void fail_open_tlp(tlp_c t);
      if (model_gap == gap_limit) t.cut = 1'b1;
      t.failed = 1'b1;
      t.end_cycle = now;
      t.settled = 1'b1;
      end_early(t);
      seen_fail_open++;
      close_after(t);
    endfunction

    // A link-down ends the TLP nullified, so it takes no credit
    function void end_with_link(tlp_c t);
      t.link_cut = 1'b1;
      t.end_nullified = 1'b1;
      t.sent_done = 1'b1;
      if (!t.nullify) begin
        consumed_hdr[t.cls] -= 1;
        consumed_data[t.cls] -= t.credits;
      end
    endfunction

    // Buffer model
    function void buffer_reset();
      line_free_q.delete();
      done_q.delete();
      done_time.delete();
      for (int i = 0; i < QPS_LINES; i++) begin
        line_used[i] = 1'b0;
        line_free_q.push_back(i);
      end
      line_free_q.shuffle();
      lines_held = 0;
      last_done_time = 0;
    endfunction

    function void free_line(int line, string who);
      check(line_used[line], $sformatf("%s frees line %0d that is not allocated", who, line));
      if (line_used[line]) begin
        line_used[line] = 1'b0;
        line_free_q.push_back(line);
        lines_held--;
      end
    endfunction

    function tlp_c tlp_of_hdr(logic [QPS_HDR_BITS-1:0] hdr);
      int id;
      id = int'(qps_hdr_dw1_id(hdr));
      if (tlps.exists(id)) return tlps[id];
      return null;
    endfunction

    // Check a header entry against its TLP
    function void check_entry(tlp_c t, qps_hdr_entry_t entry, string who);
      logic [QPS_HDR_BITS-1:0] hdr;
      logic [31:0] inline_dw;
      hdr = t.hdr;
      if (t.rsp.convert_type0) hdr[0] = 1'b0;
      check(entry.hdr == hdr, $sformatf("%s: stored header of TLP %0d", who, t.id));
      check(entry.cls == t.cls, $sformatf("%s: class of TLP %0d", who, t.id));
      check(int'(entry.data_credits) == (t.credits & 63), $sformatf(
            "%s: data credits of TLP %0d", who, t.id));
      check(int'(entry.lines) == ((t.forward && t.has_data) ? t.lines : 0), $sformatf(
            "%s: line count of TLP %0d", who, t.id));
      for (int b = 0; b < 4; b++) inline_dw[8*b+:8] = t.bytes[4*t.hdr_dw+b];
      if (t.forward && !t.has_data && t.digest)
        check(entry.inline_valid && entry.inline_dw == inline_dw, $sformatf(
              "%s: digest inline of TLP %0d", who, t.id));
      if (t.rsp.target == QPS_TGT_CONFIG && t.has_data)
        check(entry.inline_valid && entry.inline_dw == inline_dw, $sformatf(
              "%s: data inline of TLP %0d", who, t.id));
    endfunction

    // Check the payload lines of a good TLP
    function void check_payload(tlp_c t, int count,
                                logic [QPS_MAX_TLP_LINES-1:0][QPS_LINE_W-1:0] lines, string who);
      int stored_bytes;
      bit same;
      check(count == t.lines, $sformatf(
            "%s: %0d lines for TLP %0d, expected %0d", who, count, t.id, t.lines));
      stored_bytes = 4 * (t.payload_dw + int'(t.digest && t.payload_dw != 0));
      same = 1'b1;
      for (int i = 0; i < stored_bytes && i / 64 < count; i++) begin
        if (line_data[lines[i/64]][8*(i%64)+:8] != t.bytes[4*t.hdr_dw+i]) same = 1'b0;
      end
      check(same, $sformatf("%s: payload bytes of TLP %0d", who, t.id));
    endfunction

    // Clear the models for a reset of the unit
    function void reset_models();
      send_q.delete();
      route_q.delete();
      resolve_q.delete();
      rec_due.delete();
      tlps.delete();
      event_due.delete();
      event_seen.delete();
      for (int i = 0; i < 3; i++) begin
        consumed_hdr[i]  = 0;
        consumed_data[i] = 0;
      end
      for (int k = 0; k < nports; k++) begin
        egress_q[k].delete();
        for (int c = 0; c < 3; c++) newest_entry[k][c] = -1;
      end
      for (int r = 0; r < nsrc; r++) rstate[r] = R_IDLE;
      route_egress = -1;
      prompt_readers = 1'b0;
      for (int k = 0; k < QPS_MAX_PORTS; k++) begin
        hold_egress[k]  = 1'b0;
        drain_budget[k] = 0;
      end
      answer_entry.delete();
      answer_cfg.delete();
      answer_req.delete();
      answer_gen.delete();
      sending = 1'b0;
      model_in_tlp = 1'b0;
      model_discard = 1'b0;
      model_gap = 0;
      idle_gap = 0;
      ended_last = null;
      link_down_left = 0;
      for (int r = 0; r < nsrc; r++) last_read_id[r] = 0;
      for (int i = 0; i < QPS_ROUTE_LAT; i++) route_pipe[i] = '0;
      buffer_reset();
    endfunction

    // One clock of the routing, buffer, pool, log, order-queue and reader models
    function void clock(sample_t s, int now_cycle);
      cycle++;
      self_close = s.self_close;

      // Receive events, and containment from them as the containment unit latches it
      if (s.rx_event != '0) begin
        event_seen[now_cycle] = s.rx_event;
        if (s.rx_event.poisoned) seen_poisoned_event++;
        if (s.rx_event.poison_drop) seen_poison_drop++;
        if (s.rx_event.overflow) seen_overflow_event++;
        if (s.rx_event.malformed) seen_malformed_event++;
        if (s.rx_event.overflow && s.rx_event.malformed) seen_double_event++;
        if (port != 0 && !contain_drop_next && ((self_close && (s.rx_event.malformed
            || s.rx_event.overflow)) || (poison_arm && s.rx_event.poison_drop))) begin
          check(closed_model, "trigger event without a trigger in the model");
          contain_drop_next = 1'b1;
          release_at = cycle + int'(urange(20, 60));
          seen_self_close++;
        end
      end

      // Routing requests and responses
      for (int i = QPS_ROUTE_LAT - 1; i > 0; i--) route_pipe[i] = route_pipe[i-1];
      route_pipe[0] = '0;
      if (s.route_req.valid) begin
        tlp_c t;
        check(route_q.size() > 0, "route request without a TLP");
        if (route_q.size() > 0) begin
          t = route_q.pop_front();
          check(s.route_req.hdr == t.hdr, $sformatf("route header of TLP %0d", t.id));
          t.rsp = route_choice(t);
          t.forward = t.rsp.target == QPS_TGT_EGRESS && t.rsp.egress_mask != '0;
          t.routed = 1'b1;
          route_pipe[0] = t.rsp;
        end
      end
      route_rsp_out = route_pipe[QPS_ROUTE_LAT-1];

      // Resolve TLPs in order
      while (resolve_q.size() > 0 && resolve_q[0].settled && resolve_q[0].routed) begin
        tlp_c t;
        t = resolve_q.pop_front();
        resolve(t);
      end

      // Buffer writes and frees
      if (s.line_wr.valid) begin
        int line;
        check(line_free_q.size() > 0, "line written with no free line");
        line = line_free_q.pop_front();
        line_used[line] = 1'b1;
        lines_held++;
        line_data[line] = s.line_wr.data;
        last_done_time = (last_done_time >= cycle + 1) ? last_done_time + 1 :
            cycle + int'(urange(1, 3));
        done_q.push_back(line);
        done_time.push_back(last_done_time);
      end
      line_wr_done_out = '0;
      if (done_q.size() > 0 && done_time[0] <= cycle) begin
        line_wr_done_out.valid = 1'b1;
        line_wr_done_out.line  = QPS_LINE_W'(done_q.pop_front());
        void'(done_time.pop_front());
      end
      if (s.line_free.valid) begin
        free_line(int'(s.line_free.line), "ingress");
        seen_ingress_free++;
      end

      // Shared pool
      pool_gnt_out = 1'b0;
      if (s.pool_req.grow) begin
        bit give;
        seen_grow++;
        give = chance(70);
        pool_gnt_out = give;
        if (give) pool_lines++;
      end
      if (s.pool_req.shrink) begin
        seen_shrink++;
        pool_lines--;
        check(pool_lines >= 0, "pool line given back that was never granted");
      end

      // Log records
      if (s.log_rec.valid) begin
        bit found;
        found = 1'b0;
        check(int'(s.log_rec.port) == port, "record port");
        for (int i = 0; i < rec_due.size(); i++) begin
          if (!found && rec_due[i].reason == s.log_rec.reason && rec_due[i].hdr == s.log_rec.hdr)
          begin
            rec_due.delete(i);
            found = 1'b1;
          end
        end
        if (int'(s.log_rec.reason) < QPS_REASONS) seen_reason[s.log_rec.reason]++;
        check(found, $sformatf(
              "unexpected record reason %0d id %0d", s.log_rec.reason,
              qps_hdr_dw1_id(s.log_rec.hdr)));
      end

      // Release a port contained by its own trigger
      if (self_close && contain_drop_next && cycle >= release_at) begin
        contain_drop_next = 1'b0;
        closed_model = 1'b0;
      end

      // Enqueued tokens
      if (s.enq.valid) begin
        check(s.live.active && s.live.entry == s.enq.token.entry, "live context at enqueue");
        check((s.enq.mask & ~QPS_MAX_PORTS'(reach_mask())) == '0,
              "enqueue toward a port out of reach");
        check(s.enq.token.shared == ($countones(s.enq.mask) > 1), "shared flag");
        for (int k = 0; k < nports; k++) begin
          if (s.enq.mask[k]) begin
            queued_t q;
            q.entry = int'(s.enq.token.entry);
            q.cls = s.enq.cls;
            q.token = s.enq.token;
            q.mask = s.enq.mask;
            q.picked = 1'b0;
            q.id = -1;
            egress_q[k].push_back(q);
            newest_entry[k][s.enq.cls] = q.entry;
          end
        end
      end

      // Readers pick and take-back requests meet in the same cycle; picks come first. A reader asks
      // for the header within a cycle of its pick, as an egress does, because the free bound of a
      // nullified entry counts on it. A draining reader picks at once and hands its TLP back
      // unread, as a closing egress does.
      for (int k = 0; k < nports; k++) begin
        if (rstate[k] == R_IDLE && egress_q[k].size() > 0 && drain_budget[k] > 0) begin
          egress_q[k][0].picked = 1'b1;
          rtok[k] = egress_q[k][0];
          rstate[k] = R_DELAY;
          rdelay[k] = 0;
          rdrain[k] = 1'b1;
          drain_budget[k]--;
        end else if (rstate[k] == R_IDLE && egress_q[k].size() > 0 && !hold_readers
            && !hold_egress[k] && (prompt_readers || chance(40))) begin
          egress_q[k][0].picked = 1'b1;
          rtok[k] = egress_q[k][0];
          rstate[k] = R_DELAY;
          rdelay[k] = prompt_readers ? 0 : int'(urange(0, 1));
          rdrain[k] = 1'b0;
        end
      end

      for (int k = 0; k < QPS_MAX_PORTS; k++) takeback_rsp_out[k] = '0;
      if (s.takeback_req.valid) begin
        check(!s.takeback_pending, "take-back while the last one is unanswered");
        for (int k = 0; k < nports; k++) begin
          if (s.takeback_req.mask[k]) begin
            bit taken;
            taken = 1'b0;
            check(newest_entry[k][s.takeback_req.cls] == int'(s.takeback_req.entry),
                  "take-back names the newest token");
            for (int i = 0; i < egress_q[k].size(); i++) begin
              if (egress_q[k][i].entry == int'(s.takeback_req.entry) && !egress_q[k][i].picked)
              begin
                egress_q[k].delete(i);
                taken = 1'b1;
                break;
              end
            end
            takeback_rsp_out[k] = '{valid: 1'b1, taken: taken};
            seen_takeback++;
            if (taken) seen_taken++;
          end
        end
      end

      // Answers by the switch
      if (s.gen_req.valid) begin
        check(int'(s.gen_req.src) == port && s.gen_req.status == QPS_CPL_UR,
              "generator request fields");
        answer_entry.push_back(int'(s.gen_req.entry));
        answer_cfg.push_back(1'b0);
        answer_gen.push_back(s.gen_req);
        answer_req.push_back('0);
      end
      if (s.cfg_req.valid) begin
        check(int'(s.cfg_req.src) == port, "configuration request source");
        answer_entry.push_back(int'(s.cfg_req.entry));
        answer_cfg.push_back(1'b1);
        answer_gen.push_back('0);
        answer_req.push_back(s.cfg_req);
      end

      // Reader state machines
      for (int r = 0; r < nsrc; r++) begin
        hdr_rd_req_out[r] = '0;
        release_out[r] = '0;
        step_reader(r, s);
      end
    endfunction

    function void step_reader(int r, sample_t s);
      case (rstate[r])
        R_IDLE: begin
          if (r == gen && answer_entry.size() > 0 && !hold_readers) begin
            rtok[r].entry = answer_entry[0];
            rstate[r] = R_DELAY;
            rdelay[r] = int'(urange(0, 6));
          end
        end
        R_DELAY: begin
          if (rdelay[r] > 0) rdelay[r]--;
          else begin
            rstate[r] = R_ASK;
            hdr_rd_req_out[r] = '{
                valid: 1'b1,
                store: QPS_SRC_W'(port),
                entry: QPS_ENTRY_W'(rtok[r].entry)
            };
          end
        end
        R_ASK: begin
          if (s.hdr_rd_gnt[r]) begin
            rstate[r] = R_WAIT;
            rgrant[r] = cycle;
            rcount[r] = 0;
            rfinal[r] = 1'b0;
            rwatch[r] = 1'b1;
            rabandoned[r] = 1'b0;
            rfreed[r] = 0;
            watch_live(r, s.live);
          end else begin
            hdr_rd_req_out[r] = '{
                valid: 1'b1,
                store: QPS_SRC_W'(port),
                entry: QPS_ENTRY_W'(rtok[r].entry)
            };
          end
        end
        R_WAIT: begin
          watch_live(r, s.live);
          if (s.hdr_rd_rsp.valid && int'(s.hdr_rd_rsp.reader) == r) read_header(r, s);
        end
        R_RUN: begin
          if (!rfinal[r]) watch_live(r, s.live);
          if (!rfinal[r] && rabandon_at[r] >= 0 && rcount[r] >= rabandon_at[r]) begin
            rabandoned[r] = 1'b1;
            rstate[r] = R_END;
          end else if (rfinal[r]) begin
            // Release a bad tail at once, as an egress does
            if (rdelay[r] > 0 && rtail[r] == QPS_TAIL_GOOD) rdelay[r]--;
            else rstate[r] = R_END;
          end
        end
        default: begin
          finish_reader(r);
        end
      endcase
    endfunction

    // Check a header read against the TLP and the token it was read for
    function void read_header(int r, sample_t s);
      tlp_c t;
      check(cycle - rgrant[r] == QPS_HDR_RD_LAT, "header read latency");
      t = tlp_of_hdr(s.hdr_rd_rsp.hdr.hdr);
      check(t != null, $sformatf("reader %0d read an unknown header", r));
      rtlp[r] = t;
      if (t != null) begin
        check_entry(t, s.hdr_rd_rsp.hdr, $sformatf("reader %0d", r));
        if (r != gen) begin
          check(t.forward && t.rsp.egress_mask[r], $sformatf(
                "TLP %0d read at egress %0d", t.id, r));
          check(rtok[r].cls == t.cls && rtok[r].mask == t.rsp.egress_mask
                && int'(rtok[r].token.data_credits) == (t.credits & 63)
                && int'(rtok[r].token.lines) == (t.has_data ? t.lines : 0)
                && rtok[r].token.relaxed == qps_hdr_ro(t.hdr)
                && rtok[r].token.id_based == (qps_hdr_ido(t.hdr)
                   && ((t.cls == QPS_CLS_CPL) ? s.ido_cpl_enable : s.ido_req_enable))
                && rtok[r].token.id_hash == qps_id_hash(qps_hdr_dw1_id(t.hdr)),
                $sformatf("token of TLP %0d", t.id));
          check(t.id > last_read_id[r], $sformatf("order of TLP %0d at egress %0d", t.id, r));
          last_read_id[r] = t.id;
        end
        if (s.hdr_rd_rsp.final_valid) begin
          rfinal[r] = 1'b1;
          rtail[r]  = s.hdr_rd_rsp.lines.state;
          rcount[r] = int'(s.hdr_rd_rsp.lines.count);
          rlines[r] = s.hdr_rd_rsp.lines.lines;
        end else begin
          check(r != gen, "generator read before the tail");
          seen_live_read++;
          t.read_open = 1'b1;
        end
        if (r != gen && rtok[r].token.shared) seen_shared++;
        rabandon_at[r] = (r != gen && !rfinal[r] && chance(10) && !prompt_readers) ?
            int'(urange(0, 3)) : -1;
      end
      rstate[r] = (t == null) ? R_END : R_RUN;
      rdelay[r] = (prompt_readers || rdrain[r]) ? 0 : int'(urange(0, 5));
    endfunction

    function void watch_live(int r, qps_live_t live);
      if (rfinal[r] || !rwatch[r]) return;
      if (live.active && int'(live.entry) == rtok[r].entry) begin
        check(int'(live.count) >= rcount[r], "live count went back");
        rcount[r] = int'(live.count);
        rlines[r] = live.lines;
        if (live.state != QPS_TAIL_OPEN) begin
          rfinal[r] = 1'b1;
          rtail[r]  = live.state;
        end
      end
    endfunction

    function void finish_reader(int r);
      tlp_c t;
      int   freed;
      t = rtlp[r];
      freed = 0;
      if (t != null && r == gen) begin
        int index;
        index = 0;
        check(t.answer_due && !t.answered, $sformatf("answer for TLP %0d", t.id));
        t.answered = 1'b1;
        if (answer_cfg[index]) begin
          qps_cfg_req_t req;
          logic [31:0] data;
          req = answer_req[index];
          for (int b = 0; b < 4; b++) data[8*b+:8] = t.bytes[4*t.hdr_dw+b];
          check(t.rsp.target == QPS_TGT_CONFIG && !t.poisoned, "configuration request target");
          check(req.bridge == t.rsp.bridge && req.write == t.has_data
                && req.reg_dw == {qps_hdr_dw(t.hdr, 2) [11:8], qps_hdr_dw(t.hdr, 2) [7:2]}
                && req.byte_enable == qps_hdr_dw(t.hdr, 1) [3:0]
                && (!t.has_data || req.data == data),
                $sformatf("configuration request of TLP %0d", t.id));
          seen_cfg++;
        end else begin
          check(t.rsp.target == QPS_TGT_UR || (t.rsp.target == QPS_TGT_CONFIG && t.poisoned),
                $sformatf("UR answer of TLP %0d", t.id));
          check(answer_gen[index].passes_posted == t.cfg_io_write, "UR answer passes posted");
          seen_ur++;
        end
        void'(answer_entry.pop_front());
        void'(answer_cfg.pop_front());
        void'(answer_req.pop_front());
        void'(answer_gen.pop_front());
      end else if (t != null) begin
        if (rfinal[r] && t.caught) begin
          check(rtail[r] != QPS_TAIL_GOOD, $sformatf(
                "tail of TLP %0d caught in flight: %0d, expected a bad state", t.id, rtail[r]));
        end else if (rfinal[r]) begin
          check(rtail[r] == t.tail, $sformatf(
                "tail of TLP %0d: %0d, expected %0d", t.id, rtail[r], t.tail));
          if (rtail[r] == QPS_TAIL_GOOD && !rdrain[r]) begin
            check_payload(t, rcount[r], rlines[r], $sformatf("egress %0d", r));
            t.deliveries++;
          end
        end
        if (rfinal[r] && rtail[r] == QPS_TAIL_NULLIFIED) seen_nullified_tail++;

        // Hand a drained TLP back with no line freed
        if (rdrain[r]) begin
          seen_drained++;
          rabandoned[r] = 1'b1;
        end
        if (rabandoned[r]) begin
          seen_abandon++;
          t.abandoned = 1'b1;
          t.abandons++;
        end
        if (!rtok[r].token.shared && !rdrain[r]) begin
          freed = rabandoned[r] ? int'(urange(0, rcount[r])) : int'(urange(0, rcount[r]));
          for (int i = 0; i < freed; i++) free_line(int'(rlines[r][i]), "egress");
        end
        rdrain[r] = 1'b0;
        for (int i = 0; i < egress_q[r].size(); i++) begin
          if (egress_q[r][i].picked && egress_q[r][i].entry == rtok[r].entry) begin
            egress_q[r].delete(i);
            break;
          end
        end
      end
      release_out[r] = '{
          valid: 1'b1,
          store: QPS_SRC_W'(port),
          entry: QPS_ENTRY_W'(rtok[r].entry),
          freed: QPS_LCOUNT_W'(freed),
          abandoned: rabandoned[r]
      };
      rstate[r] = R_IDLE;
    endfunction

    // Closed-port records are expected once the tail of an abandoned TLP is good
    function void expect_closed_records();
      foreach (tlps[id]) begin
        tlp_c t;
        t = tlps[id];
        if (t.abandoned && t.resolved && !t.closed_logged && t.tail == QPS_TAIL_GOOD) begin
          rec_t rec;
          rec.reason = QPS_RSN_PORT_CLOSED;
          rec.hdr = t.hdr;
          rec.id = t.id;
          rec_due.push_back(rec);
          t.closed_logged = 1'b1;
        end
      end
    endfunction

    function bit busy_readers();
      for (int r = 0; r < nsrc; r++) if (rstate[r] != R_IDLE) return 1'b1;
      for (int k = 0; k < nports; k++) if (egress_q[k].size() > 0) return 1'b1;
      return answer_entry.size() > 0;
    endfunction

    function bit draining(bit quiescent);
      return send_q.size() > 0 || sending || resolve_q.size() > 0 || busy_readers() || !quiescent;
    endfunction

    // Check that everything sent has been disposed, and forget it
    function void check_drained(string what, int waited, int limit, bit quiescent,
                                qps_fc_t fc_adv);
      check(waited < limit, $sformatf("%s: drained in time", what));
      check(quiescent, $sformatf("%s: quiescent", what));
      check(lines_held == 0, $sformatf("%s: %0d lines still held", what, lines_held));
      check(rec_due.size() == 0, $sformatf("%s: %0d records missing", what, rec_due.size()));
      check_events(what);
      if (rec_due.size() > 0)
        $display("[%s] first missing record reason %0d TLP %0d", name, rec_due[0].reason,
                 rec_due[0].id);
      foreach (tlps[id]) begin
        tlp_c t;
        t = tlps[id];
        check(t.resolved, $sformatf("%s: TLP %0d resolved", what, id));
        check(t.deliveries + (t.tail == QPS_TAIL_GOOD ? t.abandons : 0) == t.deliveries_due,
              $sformatf("%s: TLP %0d delivered %0d of %0d", what, id, t.deliveries,
                        t.deliveries_due));
        check(t.answered == t.answer_due, $sformatf("%s: TLP %0d answered", what, id));
      end
      for (int c = 0; c < 3; c++) begin
        int hdr_out;
        int data_out;
        hdr_out  = (int'(qps_hdr_credits(fc_adv, c)) - consumed_hdr[c]) & 8'hff;
        data_out = (int'(qps_data_credits(fc_adv, c)) - consumed_data[c]) & 12'hfff;
        check(hdr_out == hdr_credit(c), $sformatf(
              "%s: class %0d header credits back (%0d)", what, c, hdr_out));
        check(data_out >= min_data_credit(c) && data_out <= 32 * hdr_credit(c), $sformatf(
              "%s: class %0d data credits back (%0d)", what, c, data_out));
      end
      tlps.delete();
      $display("[%s] %s done at cycle %0d", name, what, cycle);
    endfunction

    // Check the credits at FC initialization and restart the partner's counters
    function void check_fc_init(string what, int limit, bit fc_valid, qps_fc_t fc_adv);
      check(fc_valid, $sformatf("%s: fc_valid rises within %0d cycles", what, limit));
      for (int c = 0; c < 3; c++) begin
        check(int'(qps_hdr_credits(fc_adv, c)) == hdr_credit(c)
              && int'(qps_data_credits(fc_adv, c)) == min_data_credit(c), $sformatf(
              "%s: class %0d credits at FC initialization", what, c));
        consumed_hdr[c]  = 0;
        consumed_data[c] = 0;
      end
    endfunction

    // A forwarded long write that meets a containment trigger in flight, ended by one receive
    // rule that comes ahead of contained in flight
    function tlp_c trigger_case(int index, output string what);
      tlp_c t;
      int beats;
      t = long_write();
      beats = (t.bytes.size() + beat_bytes - 1) / beat_bytes;
      t.trigger_beat = int'(urange(1, beats - 2));
      case (index)
        0: what = "good tail";
        1: begin
          what = "nullified tail";
          t.nullify = 1'b1;
        end
        2: begin
          what = "link-down";
          t.link_cut_beat = int'(urange(t.trigger_beat, beats - 1));
        end
        3: begin
          what = "gap limit";
          t.pause_beat = int'(urange(t.trigger_beat, beats - 1));
        end
        4: begin
          what = "length error";
          for (int i = 0; i < 4; i++) t.bytes.push_back(byte'(rand32()));
          t.len_bad = 1'b1;
        end
        5: begin
          what = "payload above Max_Payload_Size";
          t.hdr_bad = 1'b1;
        end
        default: begin
          what = "length error after fc_valid falls";
          for (int i = 0; i < 4; i++) t.bytes.push_back(byte'(rand32()));
          t.len_bad = 1'b1;
          t.fc_drop = 1'b1;
        end
      endcase
      $display("[%s] trigger in flight, %s, TLP %0d of %0d beats, trigger at beat %0d", name,
               what, t.id, beats, t.trigger_beat);
      return t;
    endfunction

    function void check_trigger_case(int index, string what, tlp_c t);
      check(t.triggered && t.caught, $sformatf("%s: TLP %0d open at the trigger", what, t.id));
      case (index)
        1, 2: check(t.end_nullified, $sformatf("%s: TLP %0d ended nullified", what, t.id));
        3: check(t.cut, $sformatf("%s: TLP %0d ended by the gap limit", what, t.id));
        default: ;
      endcase
    endfunction

    // Report what the run reached
    function void report();
      $display("[%s] records by reason: %p", name, seen_reason);
      $display(
          "[%s] take-backs %0d (taken %0d), abandons %0d, shared reads %0d, reads before the tail %0d",
          name, seen_takeback, seen_taken, seen_abandon, seen_shared, seen_live_read);
      $display(
          "[%s] ingress line frees %0d, pool grow %0d shrink %0d, nullified tails read %0d, UR %0d, config %0d",
          name, seen_ingress_free, seen_grow, seen_shrink, seen_nullified_tail, seen_ur, seen_cfg);
      check(seen_reason[QPS_RSN_MALFORMED] > 0, "run reached MALFORMED records");
      check(seen_reason[QPS_RSN_OVERFLOW] > 0, "run reached OVERFLOW records");
      check(seen_reason[QPS_RSN_CONTAINED] > 0, "run reached CONTAINED records");
      check(seen_reason[QPS_RSN_TRUNCATED] > 0, "run reached TRUNCATED records");
      check(seen_reason[QPS_RSN_POISONED] > 0, "run reached POISONED records");
      $display("[%s] receive events: poisoned %0d (%0d of consumed TLPs expected), poisoned drops %0d, overflow %0d, malformed %0d, overflow with malformed %0d",
               name, seen_poisoned_event, seen_consumed_poison, seen_poison_drop,
               seen_overflow_event, seen_malformed_event, seen_double_event);
      check(seen_consumed_poison > 0, "run reached poisoned TLPs that the port consumes");
      check(port == 0 || seen_poison_drop > 0, "run reached poisoned drops");
      check(seen_double_event > 0, "run reached overflow and malformed events together");
      check(seen_takeback > 0, "run reached take-back");
      check(seen_live_read > 0, "run reached reads before the tail");
      check(seen_ingress_free > 0, "run reached ingress line frees");
      check(seen_ur > 0 && seen_cfg > 0, "run reached UR and configuration answers");
      $display("[%s] messages with reserved routing %0d", name, sent_reserved_route);
      check(sent_reserved_route > 0, "run sent messages with routing 110 or 111");
    endfunction
  endclass

endpackage
