// Expected outcomes and the scoreboard

typedef enum int {
  OUT_FORWARD,
  OUT_ANSWER,
  OUT_DROP,
  OUT_NONE
} outcome_e;

// Source numbers of TLPs the switch originates
localparam int SOURCE_SWITCH = -1;
localparam int SOURCE_CONFIG = -2;

// One acceptable outcome of a TLP
class qps_outcome;
  outcome_e kind;
  int port;
  int reason;
  qps_tlp tlp;
  byte_q_t bytes;
  byte_q_t mask;
  int abort_bridge;

  // Stale outcome of a TLP toward a closed port, and an outcome the old link of its port can
  // no longer give because the port has opened again
  bit stale;
  bit retired;

  // Cycles a drop record may be written in, when known only within a window
  longint earliest;
  longint latest;

  function new(outcome_e kind, int port, qps_tlp tlp = null, int reason = -1);
    this.kind = kind;
    this.port = port;
    this.tlp = tlp;
    this.reason = reason;
    abort_bridge = -1;
    earliest = -1;
    latest = -1;
    if (tlp != null) bytes = tlp.to_bytes();
  endfunction

  // Leave a payload byte out of the comparison
  function void ignore_payload_bits(int payload_byte, byte unsigned bits);
    int k = 4 * tlp.header_dwords() + payload_byte;
    if (mask.size() == 0) for (int i = 0; i < bytes.size(); i++) mask.push_back(8'hff);
    if (k < mask.size()) mask[k] = mask[k] & ~bits;
  endfunction

  function bit accepts(qps_tlp actual);
    if (actual.raw.size() != bytes.size()) return 1'b0;
    for (int i = 0; i < bytes.size(); i++) begin
      byte unsigned m = (mask.size() > 0) ? mask[i] : 8'hff;
      if (((actual.raw[i] ^ bytes[i]) & m) != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Header bytes that differ, for messages about near misses
  function string differences(qps_tlp actual);
    string text = "";
    int shown = 0;
    if (actual.raw.size() != bytes.size())
      text = $sformatf("size %0d, expected %0d; ", actual.raw.size(), bytes.size());
    for (int i = 0; i < bytes.size() && i < actual.raw.size() && shown < 8; i++) begin
      byte unsigned m = (mask.size() > 0) ? mask[i] : 8'hff;
      if (((actual.raw[i] ^ bytes[i]) & m) != 0) begin
        text = {text, $sformatf("byte %0d %02h exp %02h; ", i, actual.raw[i], bytes[i])};
        shown++;
      end
    end
    return text;
  endfunction

  function string sprint();
    if (retired) return $sformatf("(old link) forward to port %0d: %s", port, tlp.sprint());
    case (kind)
      OUT_FORWARD: return $sformatf("forward to port %0d: %s", port, tlp.sprint());
      OUT_ANSWER: return $sformatf("answer at port %0d: %s", port, tlp.sprint());
      OUT_DROP: return $sformatf("drop at port %0d reason %0d", port, reason);
      default: return "nothing visible";
    endcase
  endfunction
endclass

function automatic qps_outcome forward_to(int port, qps_tlp tlp);
  qps_outcome outcome = new(OUT_FORWARD, port, tlp);
  return outcome;
endfunction

function automatic qps_outcome answer_at(int port, qps_tlp tlp);
  qps_outcome outcome = new(OUT_ANSWER, port, tlp);
  return outcome;
endfunction

function automatic qps_outcome drop_at(int port, int reason, qps_tlp tlp = null);
  qps_outcome outcome = new(OUT_DROP, port, tlp, reason);
  return outcome;
endfunction

function automatic qps_outcome nothing();
  qps_outcome outcome = new(OUT_NONE, -1);
  return outcome;
endfunction

typedef class qps_expect;

// Action run when an outcome is met
virtual class qps_commit_hook;
  pure virtual function void met(qps_expect item, int alternative);
endclass

// Everything predicted for one ingress TLP, or one TLP the switch originates
class qps_expect;
  static longint next_seq = 0;
  longint seq;
  int source;
  longint cycle;
  qps_tlp ingress;
  qps_rx_item rx;
  qps_outcome alts[$];
  tlp_class_e kind;
  bit relaxed;
  bit id_based;
  bit [15:0] order_id;
  bit [23:0] transaction;
  bit barrier_free;
  bit ordered;

  bit met;
  int met_alt;
  longint met_cycle;
  bit resolved;
  longint passed_by[$];
  int passed_at[$];
  int permitted[$];
  int permitted_at[$];

  function new(int source, qps_tlp ingress);
    seq = next_seq++;
    this.source = source;
    this.ingress = ingress;
    cycle = qps_report::cycle;
    ordered = (source >= 0);
    if (ingress != null) set_order(ingress);
  endfunction

  // Ordering attributes of the TLP as it leaves
  function void set_order(qps_tlp tlp);
    kind = tlp.tlp_class();
    relaxed = tlp.ro;
    id_based = 1'b0;
    order_id = tlp.ordering_id();
    transaction = {tlp.requester_id, tlp.tag};
  endfunction

  function void add(qps_outcome outcome);
    alts.push_back(outcome);
  endfunction

  function bit can_forward(int port);
    foreach (alts[i])
    if (alts[i].kind == OUT_FORWARD && alts[i].port == port && !alts[i].retired) return 1'b1;
    return 1'b0;
  endfunction

  function bit can_vanish();
    foreach (alts[i]) if (alts[i].kind inside {OUT_DROP, OUT_NONE}) return 1'b1;
    return 1'b0;
  endfunction

  function string sprint();
    string text = $sformatf("#%0d from %0d at %0d", seq, source, cycle);
    if (ingress != null) text = {text, ": ", ingress.sprint()};
    foreach (alts[i]) text = {text, "\n      or ", alts[i].sprint()};
    return text;
  endfunction
endclass

// Permitted passes that the ordering cover points count
typedef enum int {
  PASS_RELAXED_CPL,
  PASS_ID_BASED,
  PASS_CONFIG_WRITE_CPL,
  PASS_POSTED_STALLED_NP,
  PASS_POSTED_NP,
  PASS_POSTED_CPL,
  PASS_NP_CPL,
  NUM_PASS_KINDS
} pass_kind_e;

function automatic string pass_name(int kind);
  case (kind)
    PASS_RELAXED_CPL: return "completion with relaxed ordering passing posted";
    PASS_ID_BASED: return "ID-based ordering passing posted of another ID";
    PASS_CONFIG_WRITE_CPL: return "configuration write completion passing posted";
    PASS_POSTED_STALLED_NP: return "posted passing a request stalled on non-posted credits";
    PASS_POSTED_NP: return "posted passing a non-posted request";
    PASS_POSTED_CPL: return "posted passing a completion";
    PASS_NP_CPL: return "non-posted request and completion in either order";
    default: return "unknown";
  endcase
endfunction

// Drop record count expected at one port and reason
typedef struct {
  int port;
  int reason;
} record_key_t;

class qps_scoreboard;
  int num_ports;
  qps_expect pending[$];
  qps_expect done[$];
  int matched_count;
  longint last_delivery;

  // Records per port and reason, and the model that writes them
  int records[int][int];
  qps_commit_hook model;

  // Egress partner credits, to tell a request stalled on them, and the pass counts
  qps_dll_tx tx_of[int];
  int pass_count[NUM_PASS_KINDS];
  int ordering_checked;

  function new(int num_ports);
    this.num_ports = num_ports;
  endfunction

  function void expect_item(qps_expect item);
    pending.push_back(item);
    qps_report::debug($sformatf("expect %s", item.sprint()));
  endfunction

  // Decide whether a TLP may leave ahead of an earlier one on its path
  function bit forbidden_pass(qps_expect later, qps_expect earlier);
    if (earlier.kind == CLASS_P) begin
      if (later.kind == CLASS_P) return 1'b1;
      if (later.kind == CLASS_CPL && (later.relaxed || later.barrier_free)) return 1'b0;
      if (later.id_based && later.order_id != earlier.order_id) return 1'b0;
      return 1'b1;
    end
    return earlier.kind == later.kind;
  endfunction

  // Kind of a pass that the rules permit
  function int pass_kind(qps_expect later, qps_expect earlier, int port);
    if (earlier.kind == CLASS_P) begin
      if (later.kind == CLASS_CPL && later.relaxed) return PASS_RELAXED_CPL;
      if (later.kind == CLASS_CPL && later.barrier_free) return PASS_CONFIG_WRITE_CPL;
      return PASS_ID_BASED;
    end
    if (later.kind == CLASS_P && earlier.kind == CLASS_NP) begin
      if (np_stalled(port, earlier)) return PASS_POSTED_STALLED_NP;
      return PASS_POSTED_NP;
    end
    if (later.kind == CLASS_P) return PASS_POSTED_CPL;
    return PASS_NP_CPL;
  endfunction

  // The partner of the egress has no non-posted credit for the request now
  function bit np_stalled(int port, qps_expect request);
    qps_dll_tx tx;
    int need = 0;
    if (!tx_of.exists(port)) return 1'b0;
    tx = tx_of[port];
    foreach (request.alts[a])
    if (request.alts[a].kind == OUT_FORWARD && request.alts[a].port == port)
      need = request.alts[a].tlp.data_credits();
    if (tx.init_h[CLASS_NP] != 0 &&
        !credit_fits(tx.limit_h[CLASS_NP], tx.consumed_h[CLASS_NP], 1, 8))
      return 1'b1;
    if (tx.init_d[CLASS_NP] != 0 && need > 0 &&
        !credit_fits(tx.limit_d[CLASS_NP], tx.consumed_d[CLASS_NP], need, 12))
      return 1'b1;
    return 1'b0;
  endfunction

  // Mark earlier TLPs of the path that this one left ahead of
  function void record_ordering(qps_expect item, int port);
    if (item.ordered) ordering_checked++;
    foreach (pending[i]) begin
      qps_expect other = pending[i];
      if (other.met || other == item || !other.ordered || !item.ordered) continue;
      if (other.source != item.source || other.seq > item.seq) continue;
      if (!other.can_forward(port)) continue;
      if (forbidden_pass(item, other)) begin
        other.passed_by.push_back(item.seq);
        other.passed_at.push_back(port);
      end
      else begin
        other.permitted.push_back(pass_kind(item, other, port));
        other.permitted_at.push_back(port);
      end
    end
  endfunction

  // An answer on the upstream port leaves after the messages the switch built before it.
  // The build cycle is not visible, so only messages expected 256 cycles before the request
  // arrived are held against the answer.
  function void check_answer_order(qps_expect answer);
    if (answer.kind != CLASS_CPL || answer.barrier_free || answer.ingress == null) return;
    foreach (pending[i]) begin
      qps_expect message = pending[i];
      if (message.met || message.source != SOURCE_SWITCH || message.kind != CLASS_P) continue;
      if (message.ingress != null || message.cycle + 256 >= answer.cycle) continue;
      if (message.can_vanish()) continue;
      foreach (message.alts[a])
      if (message.alts[a].kind == OUT_ANSWER && message.alts[a].port == 0) begin
        qps_report::error($sformatf(
                          "port 0: answer to %s left before %s, which the switch built at least 256 cycles earlier",
                          answer.ingress.sprint(),
                          message.alts[a].tlp.sprint()
                          ));
        break;
      end
    end
  endfunction

  // A completion of a local configuration write may pass the switch's own posted TLPs. It is
  // counted only past messages expected 256 cycles before the write arrived, which were built.
  function void count_config_write_pass(qps_expect answer);
    if (answer.kind != CLASS_CPL || !answer.barrier_free || answer.ingress == null) return;
    foreach (pending[i]) begin
      qps_expect message = pending[i];
      if (message.met || message.source != SOURCE_SWITCH || message.kind != CLASS_P) continue;
      if (message.ingress != null || message.cycle + 256 >= answer.cycle) continue;
      if (message.can_vanish()) continue;
      foreach (message.alts[a])
      if (message.alts[a].kind == OUT_ANSWER && message.alts[a].port == 0) begin
        pass_count[PASS_CONFIG_WRITE_CPL]++;
        qps_cover::ordering_pass(PASS_CONFIG_WRITE_CPL);
        return;
      end
    end
  endfunction

  function string describe(longint seq);
    foreach (done[i])
    if (done[i].seq == seq)
      return $sformatf(
          "#%0d (ido %0d relaxed %0d, delivered at %0d) %s",
          seq,
          done[i].id_based,
          done[i].relaxed,
          done[i].met_cycle,
          done[i].ingress == null ? "of the switch" : done[i].ingress.sprint()
      );
    return $sformatf("#%0d", seq);
  endfunction

  // Count the permitted passes over a TLP once it has left itself
  function void count_passes(qps_expect item, int port);
    int seen[int];
    foreach (item.permitted[i]) if (item.permitted_at[i] == port) seen[item.permitted[i]] = 1;
    foreach (seen[kind]) begin
      pass_count[kind]++;
      qps_cover::ordering_pass(kind);
    end
  endfunction

  function void report_passes(string name);
    qps_report::info($sformatf("%s: ordering checked on %0d forwarded TLPs", name, ordering_checked
                     ));
    for (int kind = 0; kind < NUM_PASS_KINDS; kind++)
    qps_report::info($sformatf("%s: cover %s: %0d", name, pass_name(kind), pass_count[kind]));
  endfunction

  // Match a delivered TLP to the oldest expectation that allows it
  function qps_expect observe(int port, qps_tlp tlp);
    last_delivery = qps_report::cycle;
    foreach (pending[i]) begin
      qps_expect item = pending[i];
      if (item.met) continue;
      foreach (item.alts[a]) begin
        qps_outcome alt = item.alts[a];
        if (!(alt.kind inside {OUT_FORWARD, OUT_ANSWER}) || alt.port != port || alt.retired)
          continue;
        if (!alt.accepts(tlp)) continue;
        item.met = 1'b1;
        item.met_alt = a;
        item.met_cycle = qps_report::cycle;
        matched_count++;
        qps_cover::delivered(port, item, alt);
        qps_report::pass();
        qps_report::debug($sformatf("port %0d delivered %s", port, tlp.sprint()));
        if (alt.kind == OUT_FORWARD) begin
          record_ordering(item, port);
          count_passes(item, port);
        end
        if (alt.kind == OUT_ANSWER && port == 0) begin
          check_answer_order(item);
          count_config_write_pass(item);
        end
        // A TLP that could go to several ports was passed only by TLPs of the port it took
        foreach (item.passed_by[p])
        if (item.passed_at[p] == port) begin
          qps_report::error($sformatf(
                            "port %0d: %s (#%0d, ido %0d) left after later TLP %s, which may not pass it",
                            port,
                            tlp.sprint(),
                            item.seq,
                            item.id_based,
                            describe(item.passed_by[p])
                            ));
          break;
        end
        pending.delete(i);
        done.push_back(item);
        model.met(item, a);
        return item;
      end
    end
    report_unexpected(port, tlp);
    return null;
  endfunction

  function void report_unexpected(int port, qps_tlp tlp);
    string text = $sformatf("port %0d: unexpected TLP %s", port, tlp.sprint());
    bit similar = 1'b0;

    // Name a TLP of the old link that reached the new one
    foreach (pending[i])
    foreach (pending[i].alts[a])
    if (pending[i].alts[a].retired && pending[i].alts[a].port == port &&
        pending[i].alts[a].accepts(tlp)) begin
      qps_report::error($sformatf("port %0d: %s queued for the old link was sent on the new one",
                                  port, tlp.sprint()));
      return;
    end

    // Show near misses with the same requester, tag and type
    foreach (pending[i])
    foreach (pending[i].alts[a]) begin
      qps_outcome alt = pending[i].alts[a];
      if (alt.tlp == null || !(alt.kind inside {OUT_FORWARD, OUT_ANSWER})) continue;
      if (alt.tlp.requester_id == tlp.requester_id && alt.tlp.tag == tlp.tag &&
          alt.tlp.ftype == tlp.ftype) begin
        text = {
          text,
          $sformatf(
              "\n    similar #%0d (port %0d): %s\n      %s\n      for %s",
              pending[i].seq,
              alt.port,
              alt.tlp.sprint(),
              alt.differences(
                  tlp
              ),
              pending[i].ingress == null ? "a TLP of the switch" : pending[i].ingress.sprint()
          )
        };
        similar = 1'b1;
      end
    end
    if (!similar)
      foreach (done[i])
      foreach (done[i].alts[a])
      if (done[i].alts[a].port == port && done[i].alts[a].kind inside {OUT_FORWARD, OUT_ANSWER} &&
          done[i].alts[a].accepts(
              tlp
          )) begin
        qps_report::error($sformatf("port %0d: duplicate TLP %s", port, tlp.sprint()));
        return;
      end
    qps_report::error(text);
  endfunction

  // A reset discards everything the switch held; rst_n also clears the records
  function void discard_all(bit clear_records);
    foreach (pending[i]) pending[i].resolved = 1'b1;
    pending.delete();
    if (clear_records) records.delete();
  endfunction

  // Expectations that only a delivery can still meet
  function int outstanding();
    int count = 0;
    foreach (pending[i]) if (!pending[i].can_vanish()) count++;
    return count;
  endfunction

  // Settle what was not delivered, counting drop records
  function void resolve();
    foreach (pending[i]) begin
      qps_expect item = pending[i];
      bit settled = 1'b0;
      foreach (item.alts[a]) begin
        if (settled) break;
        if (item.alts[a].kind == OUT_DROP) begin
          settled = 1'b1;
          item.met_alt = a;
        end else if (item.alts[a].kind == OUT_NONE) begin
          settled = 1'b1;
          item.met_alt = a;
        end
      end
      if (settled) begin
        item.resolved = 1'b1;
        qps_report::pass();
        model.met(item, item.met_alt);
      end else begin
        qps_report::error($sformatf("never delivered: %s", item.sprint()));
      end
      done.push_back(item);
    end
    pending.delete();
  endfunction

  // Settle one expectation by a drop decided before the end of the test
  function void settle(qps_expect item, int alternative);
    foreach (pending[i])
    if (pending[i] == item) begin
      pending.delete(i);
      break;
    end
    item.met_alt = alternative;
    item.resolved = 1'b1;
    qps_report::pass();
    done.push_back(item);
    model.met(item, alternative);
  endfunction

  function void add_record(int port, int reason);
    if (!records.exists(port) || !records[port].exists(reason)) records[port][reason] = 0;
    records[port][reason]++;
  endfunction

  function int record_count(int port, int reason);
    if (!records.exists(port) || !records[port].exists(reason)) return 0;
    return records[port][reason];
  endfunction
endclass
