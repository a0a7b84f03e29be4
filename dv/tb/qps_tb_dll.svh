// Data link layer models

// Credits the switch advertises at FC initialization, and the most it may grow to
function automatic int initial_header_credits(int port, int kind);
  bit wide = (port == 0) || (DOWN_LANES == 8);
  int x8[3] = '{32, 16, 32};
  int x4[3] = '{16, 8, 16};
  return wide ? x8[kind] : x4[kind];
endfunction

function automatic int initial_data_credits(int port, int kind);
  bit wide = (port == 0) || (DOWN_LANES == 8);
  int x8[3] = '{256, 16, 256};
  int x4[3] = '{128, 8, 256};
  return wide ? x8[kind] : x4[kind];
endfunction

function automatic int maximum_data_credits(int port, int kind);
  return 32 * initial_header_credits(port, kind);
endfunction

// One TLP to send into the switch, with its injection options
class qps_rx_item;
  qps_tlp tlp;
  int gap_percent;
  int stall_before_last;
  bit nullify;
  bit overflow;

  // Leave the TLP open after cut_beats beats and start the next one cut_delay cycles after the
  // last of them, or later while the test holds the cut
  int cut_beats;
  int cut_delay;
  bit cut_hold;

  // Send the TLP in eop_beats beats with eop_field in the dwords field of the last one. The beats
  // before it are full, and the eop beat carries the next bytes of the frame whatever the field.
  int eop_field;
  int eop_beats;
  qps_tlp zero_header;

  // Filled in when sent
  bit sent;
  bit aborted;
  bit over_credit;
  bit truncated;
  bit cut;
  longint start_cycle;
  longint end_cycle;
  longint last_beat_cycle;
  longint truncate_cycle;
  longint beat_cycles[$];

  function new(qps_tlp tlp);
    this.tlp = tlp;
    cut_delay = 1;
    eop_field = -1;
  endfunction

  function bit field_chosen();
    return eop_field >= 0;
  endfunction

  // Beats as the driver sends them
  function beat_q_t beats_for(int width_bytes);
    beat_q_t beats;
    byte_q_t bytes;
    if (!field_chosen()) return tlp.to_beats(width_bytes);
    bytes = tlp.to_bytes();
    for (int n = 0; n < eop_beats; n++) begin
      qps_beat_t beat;
      for (int w = 0; w < 16; w++) beat.data[32*w+:32] = $urandom();
      for (int i = 0; i < width_bytes; i++) begin
        int k = n * width_bytes + i;
        if (k < bytes.size()) beat.data[8*i+:8] = bytes[k];
      end
      beat.sop = (n == 0);
      beat.eop = (n == eop_beats - 1);
      beat.nullify = 1'b0;
      beat.dwords = beat.eop ? eop_field : width_bytes / 4;
      beats.push_back(beat);
    end
    return beats;
  endfunction

  // Dwords the switch receives, as the eop dwords field counts them
  function int received_dwords(int width_bytes);
    if (!field_chosen()) return tlp.to_bytes().size() / 4;
    return (eop_beats - 1) * width_bytes / 4 + eop_field;
  endfunction

  // Bytes the beats carry up to the received dwords
  function byte_q_t received_bytes(int width_bytes);
    byte_q_t bytes = tlp.to_bytes();
    int carried;
    if (!field_chosen()) return bytes;
    carried = 4 * received_dwords(width_bytes);
    if (eop_field > width_bytes / 4) carried = eop_beats * width_bytes;
    while (bytes.size() > carried) void'(bytes.pop_back());
    return bytes;
  endfunction

  // TLP whose Fmt, Type and Length the switch counts credits by. Dword 0 reads as 0 when the eop
  // beat of a one-beat TLP has a dwords field of 0.
  function qps_tlp counted();
    bit [31:0] header[4] = '{default: 32'h0};
    if (!field_chosen() || eop_beats != 1 || eop_field != 0) return tlp;
    if (zero_header == null) begin
      zero_header = new();
      zero_header.set_header(header);
    end
    return zero_header;
  endfunction
endclass

typedef class qps_dll;

// Callbacks from the port models to the environment
virtual class qps_port_listener;
  pure virtual function void rx_started(int port, qps_rx_item item);
  pure virtual function void rx_finished(int port, qps_rx_item item);
  pure virtual function void tx_delivered(int port, qps_tlp tlp);
  pure virtual function void link_changed(int port, bit up);
endclass

// Credit return waiting out its round trip
typedef struct {
  longint due;
  int     kind;
  int     header;
  int     data;
} credit_return_t;

// Receive driver, sending TLPs within the credits the switch advertises
class qps_dll_rx;
  qps_dll link;
  qps_rx_item pending[$];
  qps_rx_item current;
  beat_q_t beats;
  int beat_index;
  int stall_left;

  // Credits the switch advertised: values at FC initialization, now, and as the partner may use them
  int init_h[3];
  int init_d[3];
  int adv_h[3];
  int adv_d[3];
  int usable_h[3];
  int usable_d[3];
  int consumed_h[3];
  int consumed_d[3];
  qps_pkg::qps_fc_t history[$];
  longint history_cycle[$];

  // TLP whose sop went out last edge, checked against the credits of its sop cycle
  qps_rx_item sop_item;
  int sop_consumed_h;
  int sop_consumed_d;
  qps_rx_item finished[$];

  int sent_count;
  int nullified_count;
  bit reported;
  bit overflow_sent;

  function new(qps_dll link);
    this.link = link;
  endfunction

  // Report a per-cycle credit violation once per link
  function void credit_error(string text);
    if (reported) return;
    reported = 1'b1;
    qps_report::error(text);
  endfunction

  static function void split(qps_pkg::qps_fc_t adv, output int header[3], output int data[3]);
    header = '{int'(adv.ph), int'(adv.nph), int'(adv.cplh)};
    data   = '{int'(adv.pd), int'(adv.npd), int'(adv.cpld)};
  endfunction

  // FC initialization from the values in the cycle fc_valid rose
  function void capture_init(qps_pkg::qps_fc_t adv);
    split(adv, init_h, init_d);
    for (int k = 0; k < 3; k++) begin
      qps_report::check(init_h[k] == initial_header_credits(link.port, k), $sformatf(
                        "port %0d: class %0d header credits %0d at FC initialization, expected %0d",
                        link.port,
                        k,
                        init_h[k],
                        initial_header_credits(
                            link.port, k
                        )
                        ));
      qps_report::check(init_d[k] == initial_data_credits(link.port, k), $sformatf(
                        "port %0d: class %0d data credits %0d at FC initialization, expected %0d",
                        link.port,
                        k,
                        init_d[k],
                        initial_data_credits(
                            link.port, k
                        )
                        ));
    end
  endfunction

  function void start_link();
    reported = 1'b0;
    overflow_sent = 1'b0;
    for (int k = 0; k < 3; k++) begin
      adv_h[k] = init_h[k];
      adv_d[k] = init_d[k];
      usable_h[k] = init_h[k];
      usable_d[k] = init_d[k];
      consumed_h[k] = 0;
      consumed_d[k] = 0;
    end
    history.delete();
    history_cycle.delete();
  endfunction

  // Follow fc_adv, checking its steps and the credits outstanding at this side
  function void update_limits(qps_pkg::qps_fc_t adv);
    int header[3];
    int data  [3];
    split(adv, header, data);
    for (int k = 0; k < 3; k++) begin
      int step_h = (header[k] - adv_h[k]) & 8'hff;
      int step_d = (data[k] - adv_d[k]) & 12'hfff;
      int outstanding_h = (header[k] - consumed_h[k]) & 8'hff;
      int outstanding_d = (data[k] - consumed_d[k]) & 12'hfff;
      if (step_h > 128 || step_d > 2048)
        credit_error($sformatf(
                     "port %0d: fc_adv class %0d stepped back or too far (%0d, %0d)",
                     link.port,
                     k,
                     step_h,
                     step_d
                     ));
      if (overflow_sent && outstanding_h > 128) outstanding_h = 0;
      if (overflow_sent && outstanding_d > 2048) outstanding_d = 0;
      if (outstanding_h > initial_header_credits(link.port, k))
        credit_error(
            $sformatf(
            "port %0d: class %0d has %0d header credits outstanding", link.port, k, outstanding_h));
      if (outstanding_d > maximum_data_credits(link.port, k))
        credit_error(
            $sformatf(
            "port %0d: class %0d has %0d data credits outstanding", link.port, k, outstanding_d));
      adv_h[k] = header[k];
      adv_d[k] = data[k];
    end

    // Let returned credits reach the partner after the round trip
    history.push_back(adv);
    history_cycle.push_back(qps_report::cycle);
    while (history_cycle.size() > 0 && history_cycle[0] + link.tx.round_trip <= qps_report::cycle) begin
      split(history.pop_front(), usable_h, usable_d);
      void'(history_cycle.pop_front());
    end
  endfunction

  // Credits of a class that the partner can use now, 0 while a TLP past them is outstanding
  function int free_header(int kind);
    int room = (usable_h[kind] - consumed_h[kind]) & 8'hff;
    return (room > 128) ? 0 : room;
  endfunction

  function int free_data(int kind);
    int room = (usable_d[kind] - consumed_d[kind]) & 12'hfff;
    return (room > 2048) ? 0 : room;
  endfunction

  // Header credits the switch advertises now beyond those consumed, 0 once a TLP went past them
  function int advertised_header_room(int kind);
    int room = (adv_h[kind] - consumed_h[kind]) & 8'hff;
    return (room > 128) ? 0 : room;
  endfunction

  function bit fits(int limit_h[3], int limit_d[3], qps_tlp tlp);
    int k = int'(tlp.tlp_class());
    return credit_fits(
        limit_h[k], consumed_h[k], 1, 8
    ) && credit_fits(
        limit_d[k], consumed_d[k], tlp.data_credits(), 12
    );
  endfunction

  function void consume(qps_tlp tlp);
    int k = int'(tlp.tlp_class());
    int header_before = consumed_h[k];
    int data_before = consumed_d[k];
    consumed_h[k] = credit_add(consumed_h[k], 1, 8);
    consumed_d[k] = credit_add(consumed_d[k], tlp.data_credits(), 12);
    qps_cover::credits_counted(1'b0, k, header_before, consumed_h[k], data_before, consumed_d[k]);
  endfunction

  function string credit_state();
    string text = "credits usable/advertised/consumed";
    for (int k = 0; k < 3; k++)
    text = {
      text,
      $sformatf(
          " %0d/%0d/%0d:%0d/%0d/%0d",
          usable_h[k],
          adv_h[k],
          consumed_h[k],
          usable_d[k],
          adv_d[k],
          consumed_d[k]
      )
    };
    return text;
  endfunction

  // Credits outstanding at this side when the switch is idle
  function void check_idle();
    for (int k = 0; k < 3; k++) begin
      int outstanding_h = (adv_h[k] - consumed_h[k]) & 8'hff;
      int outstanding_d = (adv_d[k] - consumed_d[k]) & 12'hfff;
      qps_report::check(outstanding_h == initial_header_credits(link.port, k), $sformatf(
                        "port %0d: class %0d has %0d header credits outstanding when idle, expected %0d",
                        link.port,
                        k,
                        outstanding_h,
                        initial_header_credits(
                            link.port, k
                        )
                        ));
      qps_report::check(outstanding_d >= initial_data_credits(link.port, k), $sformatf(
                        "port %0d: class %0d has %0d data credits outstanding when idle, minimum %0d",
                        link.port,
                        k,
                        outstanding_d,
                        initial_data_credits(
                            link.port, k
                        )
                        ));
    end
  endfunction

  function void notify_finished(qps_rx_item item);
    finished.push_back(item);
  endfunction

  // Report what ended last edge, once the credits of its sop cycle are known
  function void report_finished();
    if (sop_item != null) begin
      int k = int'(sop_item.counted().tlp_class());
      sop_item.over_credit = !(credit_fits(adv_h[k], sop_consumed_h, 1, 8) && credit_fits(
                               adv_d[k], sop_consumed_d, sop_item.counted().data_credits(), 12));
      if (sop_item.over_credit) overflow_sent = 1'b1;
      sop_item = null;
    end
    while (finished.size() > 0) link.listener.rx_finished(link.port, finished.pop_front());
  endfunction

  function void abort_current();
    if (current == null) return;
    if (beat_index > 0 && qps_report::cycle - current.last_beat_cycle > 64 && !current.truncated)
    begin
      current.truncated = 1'b1;
      current.truncate_cycle = current.last_beat_cycle + 65;
    end
    current.aborted = 1'b1;
    current.sent = 1'b1;
    current.end_cycle = qps_report::cycle;
    notify_finished(current);
    current = null;
  endfunction

  // Drop queued items, marking them aborted; nothing that ended before a reset is reported
  function void flush();
    abort_current();
    finished.delete();
    sop_item = null;
    foreach (pending[i]) begin
      pending[i].aborted = 1'b1;
      pending[i].sent = 1'b1;
    end
    pending.delete();
  endfunction

  function void drive_idle();
    link.vif.rx_valid <= 1'b0;
    link.vif.rx_sop <= 1'b0;
    link.vif.rx_eop <= 1'b0;
    link.vif.rx_nullify <= 1'b0;
    link.vif.rx_data <= {16{$urandom()}};
    link.vif.rx_dwords <= 5'($urandom());
  endfunction

  // End the open TLP with a nullified beat before the link goes down
  function bit end_with_nullify();
    qps_beat_t beat;
    if (current == null || beat_index == 0) return 1'b0;
    link.vif.rx_valid <= 1'b1;
    link.vif.rx_sop <= 1'b0;
    link.vif.rx_eop <= 1'b1;
    link.vif.rx_nullify <= 1'b1;
    link.vif.rx_data <= {16{$urandom()}};
    link.vif.rx_dwords <= 5'(1);
    if (qps_report::cycle - current.last_beat_cycle > 64 && !current.truncated) begin
      current.truncated = 1'b1;
      current.truncate_cycle = current.last_beat_cycle + 65;
    end
    current.nullify = 1'b1;
    current.aborted = 1'b1;
    current.sent = 1'b1;
    current.end_cycle = qps_report::cycle;
    nullified_count++;
    notify_finished(current);
    current = null;
    return 1'b1;
  endfunction

  function bit head_ready();
    qps_rx_item head;
    if (pending.size() == 0) return 1'b0;
    head = pending[0];
    return head.overflow ? !fits(adv_h, adv_d, head.counted()) :
        fits(usable_h, usable_d, head.counted());
  endfunction

  // One clock edge of the driver
  function void step();
    report_finished();
    if (!link.link_up) begin
      abort_current();
      drive_idle();
      return;
    end

    // Leave a TLP open until the next sop cuts it. The cut TLP ends in the cycle of that sop.
    if (current != null && current.cut_beats > 0 && beat_index >= current.cut_beats) begin
      if (qps_report::cycle - current.last_beat_cycle > 64 && !current.truncated) begin
        current.truncated = 1'b1;
        current.truncate_cycle = current.last_beat_cycle + 65;
      end
      if (current.cut_hold || qps_report::cycle - current.last_beat_cycle < current.cut_delay ||
          !head_ready()) begin
        drive_idle();
        return;
      end
      current.cut = 1'b1;
      current.sent = 1'b1;
      current.end_cycle = qps_report::cycle;
      sent_count++;
      notify_finished(current);
      current = null;
    end

    // Start the next TLP when credits allow, or when they do not for an overflow
    if (current == null && pending.size() > 0) begin
      if (head_ready()) begin
        current = pending.pop_front();
        current.start_cycle = qps_report::cycle;
        beats = current.beats_for(link.width_bytes);
        beat_index = 0;
        stall_left = current.stall_before_last;
        sop_item = current;
        sop_consumed_h = consumed_h[int'(current.counted().tlp_class())];
        sop_consumed_d = consumed_d[int'(current.counted().tlp_class())];
        if (!current.nullify) consume(current.counted());
        if (current.overflow) overflow_sent = 1'b1;
        link.listener.rx_started(link.port, current);
      end
    end

    if (current == null) begin
      drive_idle();
      return;
    end

    // Insert gaps inside the TLP
    if (beat_index > 0) begin
      if (beat_index == beats.size() - 1 && stall_left > 0) begin
        stall_left--;
        drive_idle();
        return;
      end
      if ($urandom_range(99) < current.gap_percent) begin
        drive_idle();
        return;
      end
    end

    begin
      qps_beat_t beat = beats[beat_index];
      if (beat_index > 0 && qps_report::cycle - current.last_beat_cycle > 64 && !current.truncated)
      begin
        current.truncated = 1'b1;
        current.truncate_cycle = current.last_beat_cycle + 65;
      end
      current.last_beat_cycle = qps_report::cycle;
      current.beat_cycles.push_back(qps_report::cycle);
      link.vif.rx_valid <= 1'b1;
      link.vif.rx_sop <= beat.sop;
      link.vif.rx_eop <= beat.eop;
      link.vif.rx_nullify <= beat.eop && current.nullify;
      link.vif.rx_data <= beat.data;
      link.vif.rx_dwords <= 5'(beat.eop ? beat.dwords : link.width_bytes / 4);
      beat_index++;
      if (beat.eop) begin
        current.sent = 1'b1;
        current.end_cycle = qps_report::cycle;
        sent_count++;
        if (current.nullify) nullified_count++;
        notify_finished(current);
        current = null;
      end
    end
  endfunction

  function bit idle();
    return current == null && pending.size() == 0 && finished.size() == 0;
  endfunction
endclass

// Transmit sink: line rate, backpressure, partner credits and checks
class qps_dll_tx;
  qps_dll link;

  // Partner credits this side advertises
  int init_h[3];
  int init_d[3];
  int limit_h[3];
  int limit_d[3];
  int consumed_h[3];
  int consumed_d[3];
  credit_return_t returns[$];
  int round_trip;
  bit hold_returns;
  bit hold_class[3];

  // Ready generation
  real budget;
  int backpressure_percent;
  bit stall;
  bit ready_now;
  bit ready_at_edge;

  // Frame assembly; a frame cut by a link-down or reset may end without its eop
  bit in_frame;
  bit frame_cut;
  byte_q_t bytes;
  int frame_class;
  int frame_data_credits;
  bit frame_counted;

  // Transmit valid low inside the frame, and whether the port was closed meanwhile
  int frame_gap_cycles;
  longint frame_first_gap;
  longint frame_sop_cycle;
  bit closed_seen;

  bit accepted_now;
  int delivered_count;
  int nullified_count;
  int lost_count;
  longint delivered_bytes;

  function new(qps_dll link);
    this.link  = link;
    round_trip = 200;
    for (int k = 0; k < 3; k++) begin
      init_h[k] = 32;
      init_d[k] = 256;
    end
  endfunction

  // Bits per cycle the link carries at 575 MHz
  function real line_rate();
    real lane_gt;
    real efficiency;
    case (link.speed)
      1: lane_gt = 2.5;
      2: lane_gt = 5.0;
      3: lane_gt = 8.0;
      4: lane_gt = 16.0;
      default: lane_gt = 32.0;
    endcase
    efficiency = (link.speed <= 2) ? 0.8 : 128.0 / 130.0;
    return lane_gt * efficiency * link.width / 0.575;
  endfunction

  function void init_partner();
    qps_pkg::qps_fc_t limit;
    qps_pkg::qps_fc_inf_t infinite;
    for (int k = 0; k < 3; k++) begin
      limit_h[k] = init_h[k] & 8'hff;
      limit_d[k] = init_d[k] & 12'hfff;
      consumed_h[k] = 0;
      consumed_d[k] = 0;
    end
    returns.delete();
    drive_limits();
    infinite.ph   = (init_h[0] == 0);
    infinite.nph  = (init_h[1] == 0);
    infinite.cplh = (init_h[2] == 0);
    infinite.pd   = (init_d[0] == 0);
    infinite.npd  = (init_d[1] == 0);
    infinite.cpld = (init_d[2] == 0);
    link.vif.fc_inf <= infinite;
  endfunction

  function void drive_limits();
    qps_pkg::qps_fc_t limit;
    limit.ph   = 8'(limit_h[0]);
    limit.nph  = 8'(limit_h[1]);
    limit.cplh = 8'(limit_h[2]);
    limit.pd   = 12'(limit_d[0]);
    limit.npd  = 12'(limit_d[1]);
    limit.cpld = 12'(limit_d[2]);
    link.vif.fc_limit <= limit;
  endfunction

  function void link_down();
    qps_cover::transmit_cut(link.port, in_frame && !frame_cut, bytes);
    returns.delete();
    if (in_frame && frame_counted) uncount();
    frame_counted = 1'b0;
    frame_cut = in_frame;
  endfunction

  // Count the credits of a TLP the switch started, checking them first
  function void count_start();
    int k;
    int header_before;
    int data_before;
    qps_tlp header;
    if (bytes.size() < 12 || (bytes[0][5] && bytes.size() < 16)) return;
    header = qps_tlp::from_bytes(bytes);
    k = int'(header.tlp_class());
    frame_class = k;
    frame_data_credits = header.data_credits();
    if (init_h[k] != 0)
      qps_report::check(credit_fits(limit_h[k], consumed_h[k], 1, 8), $sformatf(
                        "port %0d: %s sent beyond header credits (limit %0d consumed %0d)",
                        link.port,
                        header.kind_name(),
                        limit_h[k],
                        consumed_h[k]
                        ));
    if (init_d[k] != 0)
      qps_report::check(credit_fits(limit_d[k], consumed_d[k], frame_data_credits, 12), $sformatf(
                        "port %0d: %s sent beyond data credits (limit %0d consumed %0d need %0d)",
                        link.port,
                        header.kind_name(),
                        limit_d[k],
                        consumed_d[k],
                        frame_data_credits
                        ));
    header_before = consumed_h[k];
    data_before = consumed_d[k];
    consumed_h[k] = credit_add(consumed_h[k], 1, 8);
    consumed_d[k] = credit_add(consumed_d[k], frame_data_credits, 12);
    qps_cover::infinite_credits(k, init_h[k]);
    qps_cover::credits_counted(1'b1, k, header_before, consumed_h[k], data_before, consumed_d[k]);
    frame_counted = 1'b1;
  endfunction

  // Room for one more TLP of a class with the given data credits, infinite credits included
  function bit room_for(int kind, int data_credits);
    bit header_room = init_h[kind] == 0 || credit_fits(limit_h[kind], consumed_h[kind], 1, 8);
    bit data_room = init_d[kind] == 0 ||
        credit_fits(limit_d[kind], consumed_d[kind], data_credits, 12);
    return header_room && data_room;
  endfunction

  function void uncount();
    consumed_h[frame_class] = credit_add(consumed_h[frame_class], -1, 8);
    consumed_d[frame_class] = credit_add(consumed_d[frame_class], -frame_data_credits, 12);
    frame_counted = 1'b0;
  endfunction

  // Accept one beat at a handshake
  function void take_beat(bit link_up_at_edge);
    bit sop = link.vif.cb.tx_sop;
    bit eop = link.vif.cb.tx_eop;
    bit nullify = link.vif.cb.tx_nullify;
    bit [511:0] data = link.vif.cb.tx_data;
    int dwords = link.vif.cb.tx_dwords;
    int max_dwords = link.width_bytes / 4;
    int count;

    // Check framing
    if (sop && in_frame) begin
      if (!frame_cut) qps_report::error($sformatf("port %0d: tx sop inside a TLP", link.port));
      if (frame_counted) uncount();
      in_frame = 1'b0;
    end
    if (sop) frame_cut = 1'b0;

    // A TLP whose sop is taken while the link is down is discarded, and a hot reset may end it
    // without an eop, so it counts as cut
    if (sop && !link_up_at_edge) frame_cut = 1'b1;
    if (!sop && !in_frame) begin
      qps_report::error($sformatf("port %0d: tx beat outside a TLP", link.port));
      return;
    end
    if (nullify && !eop)
      qps_report::error($sformatf("port %0d: tx nullify without eop", link.port));
    if (eop && !nullify && (dwords < 1 || dwords > max_dwords))
      qps_report::error($sformatf("port %0d: tx eop dword count %0d", link.port, dwords));

    // Collect bytes
    if (sop) begin
      in_frame = 1'b1;
      frame_counted = 1'b0;
      bytes.delete();
      frame_gap_cycles = 0;
      frame_sop_cycle = qps_report::cycle;
      closed_seen = 1'b0;
    end
    count = eop ? 4 * dwords : link.width_bytes;
    if (count > link.width_bytes || count < 0) count = link.width_bytes;
    for (int i = 0; i < count; i++) bytes.push_back(data[8*i+:8]);
    if (link_up_at_edge && !frame_counted && in_frame) count_start();

    if (!eop) return;

    // Charge line time at the eop, framing included
    budget -= 8.0 * (bytes.size() + 8);

    in_frame = 1'b0;
    if (nullify) begin
      nullified_count++;
      if (frame_counted) uncount();
      qps_report::debug($sformatf("port %0d: nullified TLP of %0d bytes", link.port, bytes.size()));
      return;
    end
    if (!link_up_at_edge) begin
      lost_count++;
      if (frame_counted) uncount();
      return;
    end
    begin
      qps_tlp tlp = qps_tlp::from_bytes(bytes);
      if (tlp.parse_error != "")
        qps_report::error($sformatf("port %0d: tx frame %s", link.port, tlp.sprint()));
      if (frame_counted)
        returns.push_back('{qps_report::cycle + round_trip, frame_class, 1, frame_data_credits});
      frame_counted = 1'b0;
      delivered_count++;
      delivered_bytes += tlp.raw.size();
      link.listener.tx_delivered(link.port, tlp);
    end
  endfunction

  // One clock edge of the sink
  function void step(bit link_up_at_edge);
    bit changed = 1'b0;

    // Count cycles without a beat inside a started TLP
    if (in_frame && !frame_cut && link.vif.cb.tx_valid !== 1'b1) begin
      if (frame_gap_cycles == 0) frame_first_gap = qps_report::cycle;
      frame_gap_cycles++;
    end

    ready_at_edge = ready_now;
    accepted_now = link.vif.cb.tx_valid === 1'b1 && ready_now;
    if (accepted_now) take_beat(link_up_at_edge);

    // Note a port that is not open while a TLP is in progress
    if (!link.link_up || link.vif.cb.fc_valid !== 1'b1 ||
        (link.downstream && (link.vif.cb.link_disable === 1'b1 || link.vif.cb.hot_reset === 1'b1)))
      closed_seen = 1'b1;

    // Return credits after the round trip, keeping back the classes a test holds
    begin
      credit_return_t kept[$];
      while (!hold_returns && returns.size() > 0 && returns[0].due <= qps_report::cycle) begin
        credit_return_t item = returns.pop_front();
        if (hold_class[item.kind]) begin
          kept.push_back(item);
          continue;
        end
        limit_h[item.kind] = credit_add(limit_h[item.kind], item.header, 8);
        limit_d[item.kind] = credit_add(limit_d[item.kind], item.data, 12);
        changed = 1'b1;
      end
      returns = {kept, returns};
    end
    if (changed) drive_limits();

    // Choose ready for the next edge from the line-rate balance
    budget += line_rate();
    if (budget > 10.0 * line_rate()) budget = 10.0 * line_rate();
    if (!link.link_up) ready_now = 1'b1;
    else
      ready_now = !stall && budget >= 0.0 && (backpressure_percent == 0 || $urandom_range(
          99
      ) >= backpressure_percent);
    link.vif.tx_ready <= ready_now;
  endfunction
endclass

// Link state and the two directions of one port
class qps_dll;
  int port;
  int lanes;
  int width_bytes;
  bit downstream;
  virtual qps_port_if vif;
  qps_port_listener listener;
  qps_dll_rx rx;
  qps_dll_tx tx;

  // Link control from the test
  bit enable_link;
  int speed;
  int width;
  int train_min;
  int train_max;
  int nullify_on_failure_percent;
  int down_delay;

  // Link state
  bit link_up;
  bit fc_valid_seen;
  bit init_ready;
  bit down_pending;
  int train_count;
  int train_target;
  int up_count;
  int down_count;
  int down_wait;

  function new(int port, int lanes, int width_bytes, virtual qps_port_if vif,
               qps_port_listener listener);
    this.port = port;
    this.lanes = lanes;
    this.width_bytes = width_bytes;
    this.downstream = (port != 0);
    this.vif = vif;
    this.listener = listener;
    rx = new(this);
    tx = new(this);
    enable_link = 1'b1;
    speed = 5;
    width = lanes;
    train_min = 4;
    train_max = 24;
    nullify_on_failure_percent = 50;
  endfunction

  // Put every output in a known state before reset ends
  function void reset_outputs();
    link_up = 1'b0;
    fc_valid_seen = 1'b0;
    init_ready = 1'b0;
    train_count = 0;
    vif.link_up <= 1'b0;
    vif.fc_limit_valid <= 1'b0;
    vif.fc_limit <= '0;
    vif.fc_inf <= '0;
    vif.tx_ready <= 1'b1;
    vif.link_speed <= 4'(speed);
    vif.link_width <= 6'(width);
    rx.drive_idle();
    tx.ready_now = 1'b1;
  endfunction

  function void bring_up();
    link_up = 1'b1;
    up_count++;
    rx.start_link();
    tx.init_partner();
    vif.link_up <= 1'b1;
    vif.fc_limit_valid <= 1'b1;
    vif.link_speed <= 4'(speed);
    vif.link_width <= 6'(width);
    listener.link_changed(port, 1'b1);
  endfunction

  function void take_down();
    link_up = 1'b0;
    init_ready = 1'b0;
    down_count++;
    vif.link_up <= 1'b0;
    vif.fc_limit_valid <= 1'b0;
    tx.link_down();
    listener.link_changed(port, 1'b0);
  endfunction

  // One clock edge: sink, link state, then driver
  function void step(bit in_reset);
    bit link_up_at_edge = link_up;
    bit valid_now = (vif.cb.fc_valid === 1'b1);
    bit want_up;
    tx.step(link_up_at_edge);

    // FC initialization takes the credits of the cycle fc_valid rose
    if (valid_now && !fc_valid_seen) begin
      rx.capture_init(vif.cb.fc_adv);
      init_ready = 1'b1;
    end
    fc_valid_seen = valid_now;

    want_up = enable_link && !in_reset && valid_now && init_ready &&
        !(downstream && (vif.cb.link_disable === 1'b1 || vif.cb.hot_reset === 1'b1));
    if (link_up && valid_now) rx.update_limits(vif.cb.fc_adv);

    // Keep a failing link up for down_delay cycles when a test asks for it. Once started, the
    // take-down goes ahead even if its cause has gone, as a real link would.
    if (!link_up) down_wait = 0;
    else if (!want_up || down_wait > 0) begin
      if (down_wait < down_delay) begin
        down_wait++;
        rx.step();
        return;
      end
      want_up = 1'b0;
    end

    if (!want_up) begin
      train_count  = 0;
      train_target = $urandom_range(train_max, train_min);
      if (link_up) begin
        // End an open TLP with a nullified beat first, or cut it off
        if (!down_pending && $urandom_range(99) < nullify_on_failure_percent && valid_now) begin
          rx.report_finished();
          if (rx.end_with_nullify()) begin
            down_pending = 1'b1;
            return;
          end
        end
        down_pending = 1'b0;
        take_down();
      end
    end else if (!link_up) begin
      train_count++;
      if (train_count >= train_target) bring_up();
    end
    rx.step();
  endfunction

  function void send(qps_rx_item item);
    rx.pending.push_back(item);
  endfunction
endclass
