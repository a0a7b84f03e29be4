// Endpoints, configuration agent and environment

typedef class qps_env;

// Completion waiting for its send cycle
typedef struct {
  longint due;
  qps_tlp tlp;
} delayed_tlp_t;

// Device model behind a port: a drive below a downstream port, the root complex above port 0
class qps_endpoint;
  qps_env env;
  int port;
  bit [15:0] own_id;
  bit auto_complete;
  int split_percent;
  int min_delay;
  int max_delay;
  bit [2:0] read_status;
  delayed_tlp_t queue[$];
  byte unsigned memory[bit [63:0]];
  int requests_seen;

  function new(qps_env env, int port);
    this.env = env;
    this.port = port;
    auto_complete = 1'b1;
    split_percent = 0;
    min_delay = 4;
    max_delay = 40;
    read_status = CPL_SC;
  endfunction

  function byte unsigned read_byte(bit [63:0] address);
    if (!memory.exists(address)) memory[address] = 8'($urandom());
    return memory[address];
  endfunction

  function void schedule(qps_tlp tlp, int delay);
    delayed_tlp_t item;
    item.due = qps_report::cycle + delay;
    item.tlp = tlp;
    foreach (queue[i])
    if (queue[i].due > item.due) begin
      queue.insert(i, item);
      return;
    end
    queue.push_back(item);
  endfunction

  // Answer a memory read with one completion, or several split at 64-byte boundaries
  function void complete_read(qps_tlp request);
    int remaining = request.request_byte_count();
    int first_offset = request.first_be_offset();
    int dwords_left = (request.length == 0) ? 1024 : int'(request.length);
    bit [63:0] dword_address = request.address;
    bit first = 1'b1;
    int delay = $urandom_range(max_delay, min_delay);
    if (read_status != CPL_SC) begin
      schedule(new_completion(
               request, own_id, read_status, remaining, 7'(request.address + first_offset), 0),
               delay);
      return;
    end
    while (dwords_left > 0) begin
      int chunk = dwords_left;
      int returned;
      qps_tlp cpl;
      if ($urandom_range(99) < split_percent) begin
        int to_boundary = (64 - int'(dword_address[5:0])) / 4;
        if (to_boundary < chunk) chunk = to_boundary;
      end

      // Completions carry at most 512 bytes and split at a 64-byte boundary
      if (chunk > 128) chunk = (512 - int'(dword_address[5:0])) / 4;
      cpl = new_completion(request, own_id, CPL_SC, remaining,
                           7'(dword_address + (first ? first_offset : 0)), chunk);
      for (int i = 0; i < 4 * chunk; i++) cpl.payload.push_back(read_byte(dword_address + i));
      schedule(cpl, delay);
      delay += $urandom_range(3, 0);
      returned = (chunk == dwords_left) ? remaining : 4 * chunk - (first ? first_offset : 0);
      remaining -= returned;
      dword_address += 4 * chunk;
      dwords_left -= chunk;
      first = 1'b0;
    end
  endfunction

  // React to a TLP the switch delivered on this port
  function void receive(qps_tlp tlp);
    if (tlp.is_mem_write()) begin
      for (int i = 0; i < tlp.payload.size(); i++) memory[tlp.address+i] = tlp.payload[i];
      return;
    end
    if (!auto_complete) return;
    if (tlp.is_mem_read() && !tlp.is_locked()) begin
      requests_seen++;
      complete_read(tlp);
    end else if (port != 0 && tlp.is_cfg0()) begin
      qps_tlp cpl;
      requests_seen++;
      cpl = new_completion(tlp, tlp.dest_id, CPL_SC, 4, 7'h0, tlp.has_data() ? 0 : 1);
      if (!tlp.has_data()) begin
        bit [31:0] word = {16'hc0de, 16'h1d0f};
        for (int b = 0; b < 4; b++) cpl.payload.push_back(word[8*b+:8]);
      end
      schedule(cpl, $urandom_range(max_delay, min_delay));
    end
  endfunction

  function void step();
    while (queue.size() > 0 && queue[0].due <= qps_report::cycle) begin
      delayed_tlp_t item = queue.pop_front();
      void'(env.send(port, item.tlp));
    end
  endfunction

  function bit idle();
    return queue.size() == 0;
  endfunction
endclass

// Configuration requests from the root complex through port 0
class qps_cfg_agent;
  qps_env env;
  bit [15:0] requester_id;
  bit [7:0] next_tag;
  qps_tlp replies[int];
  bit outstanding[int];
  int timeout;

  // Bus numbers the agent addresses
  int primary_bus;
  int internal_bus;

  function new(qps_env env);
    this.env = env;
    requester_id = 16'h0000;
    next_tag = 8'h00;
    timeout = 20000;
    primary_bus = 0;
    internal_bus = 0;
  endfunction

  // Take a completion for one of our requests
  function bit claim(qps_tlp tlp);
    if (!tlp.is_cpl() || tlp.requester_id != requester_id) return 1'b0;
    if (!outstanding.exists(tlp.tag)) return 1'b0;
    outstanding.delete(tlp.tag);
    replies[tlp.tag] = tlp;
    return 1'b1;
  endfunction

  task access (input bit type1, input bit write, input bit [15:0] dest_id, input int offset,
               input bit [3:0] be, input bit [31:0] data_in, output bit [31:0] data_out,
               output bit [2:0] status);
    qps_tlp request;
    qps_rx_item item;
    bit [7:0] tag = next_tag;
    int waited = 0;
    next_tag = (next_tag == 8'h1f) ? 8'h00 : next_tag + 1;
    request = new_cfg(type1, write, dest_id, offset, be, data_in, requester_id, tag);
    outstanding[tag] = 1'b1;
    item = env.send(0, request);
    while (!replies.exists(
        tag
    ) && waited < timeout) begin
      env.wait_cycles(1);
      waited++;
    end
    data_out = 32'hdead_beef;
    status   = 3'b111;
    if (!replies.exists(tag)) begin
      qps_report::error($sformatf(
                        "no completion for %s (%s)",
                        request.sprint(),
                        item.sent ? "sent" : env.dll[0].rx.credit_state()
                        ));
      if (qps_report::failed < 3) env.dump_state();
      outstanding.delete(tag);
      return;
    end
    status = replies[tag].status;
    if (replies[tag].payload.size() >= 4)
      data_out = {
        replies[tag].payload[3],
        replies[tag].payload[2],
        replies[tag].payload[1],
        replies[tag].payload[0]
      };
    replies.delete(tag);
    if (!write) qps_cover::config_read(offset, status, data_out);
  endtask

  function bit [15:0] bridge_id(int port);
    return (port == 0) ? make_id(primary_bus, 0, 0) : make_id(internal_bus, port - 1, 0);
  endfunction

  task read_bridge(input int port, input int offset, output bit [31:0] data);
    bit [2:0] status;
    access (port != 0, 1'b0, bridge_id(port), offset, 4'hf, 32'h0, data, status);
    qps_report::check(
        status == CPL_SC, $sformatf(
        "configuration read of port %0d offset %03h got status %0d", port, offset, status));
  endtask

  task write_bridge(input int port, input int offset, input bit [31:0] data,
                    input bit [3:0] be = 4'hf);
    bit [ 2:0] status;
    bit [31:0] unused;
    access (port != 0, 1'b1, bridge_id(port), offset, be, data, unused, status);
    qps_report::check(
        status == CPL_SC, $sformatf(
        "configuration write of port %0d offset %03h got status %0d", port, offset, status));
  endtask

  // Find a capability in the standard or the extended list
  task find_capability(input int port, input int id, input bit extended, output int offset);
    bit [31:0] word;
    int next;
    int hops = 0;
    offset = 0;
    if (!extended) begin
      read_bridge(port, 12'h034, word);
      next = word[7:0] & 8'hfc;
      while (next != 0 && hops < 48) begin
        read_bridge(port, next, word);
        if (word[7:0] == id) begin
          offset = next;
          return;
        end
        next = word[15:8] & 8'hfc;
        hops++;
      end
    end else begin
      next = 12'h100;
      while (next != 0 && hops < 64) begin
        read_bridge(port, next, word);
        if (word[15:0] == id) begin
          offset = next;
          return;
        end
        next = word[31:20] & 12'hffc;
        hops++;
      end
    end
  endtask
endclass

// Everything around the switch
class qps_env extends qps_port_listener;
  virtual qps_ctrl_if ctrl;
  qps_dll dll[NUM_PORTS];
  qps_endpoint endpoint[NUM_PORTS];
  qps_scoreboard sb;
  qps_model model;
  qps_cfg_agent cfg;

  bit in_reset;
  longint watchdog_limit;
  string test_name;

  // Per-port progress: ready cycles of an open port with partner credits and owed TLPs that
  // accepted no beat, and the count that ends the run (0 turns the check off)
  int port_progress_limit;
  int stuck_cycles[NUM_PORTS];
  int longest_stuck;
  int longest_stuck_port;

  // Transmit gap check counts
  int gap_checked;
  int gap_excused_closed;
  int gap_excused_rate;
  int gap_failed;

  function new(virtual qps_ctrl_if ctrl, virtual qps_port_if vifs[NUM_PORTS]);
    this.ctrl = ctrl;
    sb = new(NUM_PORTS);
    model = new(this);
    sb.model = model;
    cfg = new(this);
    for (int p = 0; p < NUM_PORTS; p++) begin
      int lanes = (p == 0) ? 8 : DOWN_LANES;
      int width_bytes = (p == 0) ? 64 : DOWN_BYTES;
      dll[p] = new(p, lanes, width_bytes, vifs[p], this);
      endpoint[p] = new(this, p);
      sb.tx_of[p] = dll[p].tx;
    end
    in_reset = 1'b1;
    watchdog_limit = 2_000_000;
    port_progress_limit = 2048;
    void'($value$plusargs("port_progress_limit=%d", port_progress_limit));
  endfunction

  // Listener callbacks
  virtual function void rx_started(int port, qps_rx_item item);
    qps_cover::rx_started(port, item);
  endfunction

  virtual function void rx_finished(int port, qps_rx_item item);
    qps_cover::rx_finished(this, port, item);
    model.record_due = item.end_cycle + qps_model::RECORD_LATENCY;
    if (item.aborted) begin
      qps_report::debug($sformatf("port %0d: %s from %0d cut at %0d%s", port, item.tlp.sprint(),
                                  item.start_cycle, item.end_cycle,
                                  item.nullify ? " by a nullified eop" : " by link-down"));
      model.ingress_aborted(port, item);
    end else if (!item.nullify) model.ingress(port, item);
    model.record_due = -1;
  endfunction

  virtual function void tx_delivered(int port, qps_tlp tlp);
    check_gaps(port, sb.observe(port, tlp));
    if (port == 0 && cfg.claim(tlp)) return;
    endpoint[port].receive(tlp);
  endfunction

  // Did every beat of the source TLP arrive at least at the source link's negotiated rate
  function bit source_kept_rate(int source, qps_rx_item rx);
    real beats_per_cycle = dll[source].tx.line_rate() / (8.0 * dll[source].width_bytes);
    for (int j = 0; j < rx.beat_cycles.size(); j++)
    for (int k = j + 1; k < rx.beat_cycles.size(); k++)
    if (real'(rx.beat_cycles[k] - rx.beat_cycles[j]) > $ceil(real'(k - j) / beats_per_cycle - 1e-6))
      return 1'b0;
    return 1'b1;
  endfunction

  // A delivered TLP keeps its beats back to back while its port is open and its source keeps up
  function void check_gaps(int port, qps_expect item);
    qps_dll_tx tx = dll[port].tx;
    gap_checked++;
    if (tx.frame_gap_cycles == 0) return;
    if (tx.closed_seen) begin
      gap_excused_closed++;
      return;
    end
    if (item != null && item.rx != null && item.ingress != null && item.source >= 0 &&
        !source_kept_rate(item.source, item.rx)) begin
      gap_excused_rate++;
      return;
    end
    gap_failed++;
    if (gap_failed <= 5)
      qps_report::error($sformatf(
                        "port %0d: transmit valid low for %0d cycles from cycle %0d inside a TLP started at %0d (%s), port open%s",
                        port,
                        tx.frame_gap_cycles,
                        tx.frame_first_gap,
                        tx.frame_sop_cycle,
                        item == null ? "unmatched" : item.sprint(),
                        (item != null && item.source >= 0) ?
                            $sformatf(", source port %0d kept its rate", item.source) : ""
                        ));
    else qps_report::error($sformatf("port %0d: transmit gap inside a TLP", port));
  endfunction

  function void report_gaps();
    qps_report::info($sformatf(
                     "%s: transmit gaps: %0d TLPs delivered, %0d with gaps while the port closed, %0d with gaps behind a source below its rate, %0d failed",
                     test_name,
                     gap_checked,
                     gap_excused_closed,
                     gap_excused_rate,
                     gap_failed
                     ));
    qps_report::info($sformatf(
                     "%s: port progress: longest wait %0d ready cycles (port %0d), limit %0d",
                     test_name,
                     longest_stuck,
                     longest_stuck_port,
                     port_progress_limit
                     ));
  endfunction

  virtual function void link_changed(int port, bit up);
    qps_report::debug($sformatf("port %0d link %s", port, up ? "up" : "down"));
    qps_cover::link_changed(port, up);
    model.link_changed(port, up);
  endfunction

  // Clock loop: every port model steps in a fixed order each edge
  task run();
    for (int p = 0; p < NUM_PORTS; p++) dll[p].reset_outputs();
    forever begin
      @(ctrl.cb);
      qps_report::cycle++;
      for (int p = 0; p < NUM_PORTS; p++) dll[p].step(in_reset);
      for (int p = 0; p < NUM_PORTS; p++) endpoint[p].step();
      model.step();
      if (qps_report::cycle > watchdog_limit) begin
        qps_report::error($sformatf("watchdog: test still running after %0d cycles", watchdog_limit
                          ));
        $display("%s: %0d passed, %0d failed", test_name, qps_report::passed, qps_report::failed);
        $fatal(1, "%s: watchdog", test_name);
      end
      if (port_progress_limit > 0) watch_ports();
    end
  endtask

  // Room at the partner for a maximum TLP of every class, so that any head of any path can go
  function bit partner_room(int port);
    for (int k = 0; k < 3; k++) if (!dll[port].tx.room_for(k, 32)) return 1'b0;
    return 1'b1;
  endfunction

  // Port on which every outcome of an expected TLP is a delivery, or -1
  function int owed_port(qps_expect item);
    int port;
    if (item.met || item.alts.size() == 0) return -1;
    port = item.alts[0].port;
    if (port < 0 || port >= NUM_PORTS) return -1;
    foreach (item.alts[a])
    if (!(item.alts[a].kind inside {OUT_FORWARD, OUT_ANSWER}) || item.alts[a].port != port)
      return -1;
    return port;
  endfunction

  function void owed_ports(output bit owed[NUM_PORTS], output int count[NUM_PORTS]);
    foreach (owed[p]) begin
      owed[p]  = 1'b0;
      count[p] = 0;
    end
    foreach (sb.pending[i]) begin
      int port = owed_port(sb.pending[i]);
      if (port < 0) continue;
      owed[port] = 1'b1;
      count[port]++;
    end
  endfunction

  // Count the ready cycles in which an open port with partner credits and owed TLPs accepts no
  // beat, and end the run at the limit, naming the port
  function void watch_ports();
    bit ready[NUM_PORTS];
    bit owed[NUM_PORTS];
    int count[NUM_PORTS];
    bit any_ready = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      qps_dll_tx tx = dll[p].tx;
      ready[p] = 1'b0;
      if (in_reset || tx.accepted_now || !dll[p].link_up || !model.port_open(p) ||
          !partner_room(p)) begin
        stuck_cycles[p] = 0;
        continue;
      end
      ready[p] = tx.ready_at_edge;
      if (ready[p]) any_ready = 1'b1;
    end
    if (!any_ready) return;

    owed_ports(owed, count);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!ready[p]) continue;
      if (!owed[p]) begin
        stuck_cycles[p] = 0;
        continue;
      end
      stuck_cycles[p]++;
      if (stuck_cycles[p] > longest_stuck) begin
        longest_stuck = stuck_cycles[p];
        longest_stuck_port = p;
      end
      if (stuck_cycles[p] < port_progress_limit) continue;
      qps_report::error($sformatf(
                        "watchdog: port %0d accepted no beat in %0d ready cycles while open, with partner credits and %0d TLPs owed to it",
                        p,
                        port_progress_limit,
                        count[p]
                        ));
      dump_state();
      begin
        int shown = 0;
        foreach (sb.pending[i])
        if (shown < 8 && owed_port(sb.pending[i]) == p) begin
          qps_report::info($sformatf("owed to port %0d: %s", p, sb.pending[i].sprint()));
          shown++;
        end
      end
      $display("%s: %0d passed, %0d failed", test_name, qps_report::passed, qps_report::failed);
      $fatal(1, "%s: watchdog on port %0d", test_name, p);
    end
  endfunction

  task wait_cycles(int count);
    repeat (count) @(ctrl.cb);
  endtask

  // Assert rst_n for some cycles; the model starts over with it
  task reset(int cycles = 20);
    qps_cover::reset_asserted(this);
    in_reset = 1'b1;
    ctrl.rst_n <= 1'b0;
    model.reset();
    sb.discard_all(1'b1);
    for (int p = 0; p < NUM_PORTS; p++) begin
      dll[p].rx.flush();
      endpoint[p].queue.delete();
    end
    cfg.outstanding.delete();
    wait_cycles(cycles);
    ctrl.rst_n <= 1'b1;
    in_reset = 1'b0;
  endtask

  // Forget queued TLPs and device answers, as a hot reset of every link does
  function void flush_traffic();
    for (int p = 0; p < NUM_PORTS; p++) begin
      dll[p].rx.pending.delete();
      endpoint[p].queue.delete();
    end
  endfunction

  function qps_rx_item send(int port, qps_tlp tlp, int gap_percent = 0);
    qps_rx_item item = new(tlp);
    item.gap_percent = gap_percent;
    dll[port].send(item);
    return item;
  endfunction

  function void send_item(int port, qps_rx_item item);
    dll[port].send(item);
  endfunction

  task wait_sent(qps_rx_item item, int limit = 100000);
    int waited = 0;
    while (!item.sent && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    if (!item.sent) qps_report::error($sformatf("TLP never sent: %s", item.tlp.sprint()));
  endtask

  task wait_links_up(int limit = 5000);
    int waited = 0;
    bit all_up = 1'b0;
    while (!all_up && waited < limit) begin
      all_up = 1'b1;
      for (int p = 0; p < NUM_PORTS; p++) if (dll[p].enable_link && !dll[p].link_up) all_up = 1'b0;
      if (!all_up) wait_cycles(1);
      waited++;
    end
    if (!all_up) qps_report::error("links did not come up");
  endtask

  function bit quiet();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!dll[p].rx.idle() || !endpoint[p].idle()) return 1'b0;
      if (dll[p].tx.in_frame && !dll[p].tx.frame_cut) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Wait until every expected delivery has happened and the ports have been quiet a while
  task drain(int limit = 50000, int settle = 2000);
    int waited = 0;
    while (waited < limit) begin
      if (quiet() && sb.outstanding() == 0 && qps_report::cycle - sb.last_delivery >= settle) break;
      wait_cycles(1);
      waited++;
    end
    if (waited >= limit)
      qps_report::error(
          $sformatf("drain: %0d deliveries still expected after %0d cycles", sb.outstanding(), limit
          ));
  endtask

  // Port model state, for messages about a hang
  function void dump_state();
    for (int p = 0; p < NUM_PORTS; p++) begin
      qps_dll_tx tx = dll[p].tx;
      qps_report::info($sformatf(
                       "port %0d: link %0d fc_valid %0d, rx %s pending %0d, tx limit %0d/%0d/%0d consumed %0d/%0d/%0d ready %0d frame %0d returns %0d delivered %0d",
                       p,
                       dll[p].link_up,
                       dll[p].vif.cb.fc_valid,
                       dll[p].rx.credit_state(),
                       dll[p].rx.pending.size(),
                       tx.limit_h[0],
                       tx.limit_h[1],
                       tx.limit_h[2],
                       tx.consumed_h[0],
                       tx.consumed_h[1],
                       tx.consumed_h[2],
                       tx.ready_now,
                       tx.in_frame,
                       tx.returns.size(),
                       tx.delivered_count
                       ));
    end
  endfunction

  // Credits outstanding at every partner once the switch is idle
  function void check_idle_credits();
    for (int p = 0; p < NUM_PORTS; p++) if (dll[p].link_up) dll[p].rx.check_idle();
  endfunction
endclass
