// Containment testbench for one build

module qps_tb_contain_env
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter string NAME = "storage",
    parameter int unsigned CYCLES = 40000
) (
    input  logic        clk,
    input  int unsigned seed,
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);

  localparam int unsigned NPORTS = qps_num_ports(CFG);
  localparam int unsigned RECORDS = 2 * NPORTS;
  localparam int unsigned KINDS = 8;
  localparam int unsigned DEPTH = CFG.log_depth;
  localparam int unsigned MAX_ERRORS = 30;
  localparam int unsigned SWITCH_RESET_CYCLES = 8;
  localparam int unsigned REOPEN_BOUND = 6;
  localparam int unsigned MSG_BOUND = 400;

  // Register dword indices from the register map
  localparam logic [9:0] R_CTN_CTL = 10'h108 >> 2;
  localparam logic [9:0] R_CTN_STS = 10'h10C >> 2;
  localparam logic [9:0] R_ERR_STS = 10'h110 >> 2;
  localparam logic [9:0] R_ERR_MASK = 10'h114 >> 2;
  localparam logic [9:0] R_ERR_SEV = 10'h118 >> 2;
  localparam logic [9:0] R_LOG_CTL = 10'h11C >> 2;
  localparam logic [9:0] R_LOG_INFO = 10'h120 >> 2;
  localparam logic [9:0] R_LOG_HDR0 = 10'h124 >> 2;
  localparam logic [9:0] R_FULL_DROPS = 10'h134 >> 2;
  localparam logic [9:0] R_REASON0 = 10'h160 >> 2;

  typedef struct {
    qps_reason_e reason;
    int unsigned source;
    logic [31:0] dw[4];
  } entry_t;

  // Reference state of one bridge
  typedef struct {
    logic [31:0] ctl;
    bit          contained;
    logic [4:0]  trigger;
    logic [7:0]  status;
    logic [7:0]  mask;
    logic [15:0] severity;
    entry_t      fifo[$];
    logic [31:0] full_drops;
    logic [31:0] counts[QPS_REASONS];
    bit          link_q;
    bit          clean;
    bit          stalled_q;
    bit          surprise_q;
    bit          stall_q;
    bit          pending[KINDS];
    int unsigned pending_since[KINDS];
    bit          gone;
    bit          gone_prev;
  } bridge_t;

  logic rst_n;
  qps_log_rec_t ingress_log[NPORTS];
  qps_rx_event_t ingress_event[NPORTS];
  qps_log_rec_t egress_log[NPORTS];
  qps_reg_req_t reg_req;
  logic [31:0] reg_rdata;
  logic [NPORTS-1:0] link_up;
  logic [NPORTS-1:0] fc_limit_valid;
  logic [NPORTS-1:0] secondary_reset;
  logic [NPORTS-1:0] link_disable_req;
  logic [NPORTS-1:0] ingress_quiescent;
  logic [NPORTS-1:0] egress_drained;
  logic [NPORTS-1:0] egress_stalled;
  logic [NPORTS-1:0] port_open;
  logic [NPORTS-1:0] contain_drop;
  logic [NPORTS-1:0] fc_enable;
  logic [NPORTS-1:0] link_disable;
  logic [NPORTS-1:0] hot_reset;
  qps_msg_req_t msg_req;
  logic msg_req_ready;
  logic [NPORTS-1:0][4:0] report_enable;
  qps_gen_req_t answer_req[NPORTS];
  qps_gen_req_t egress_answer[NPORTS];
  logic egress_answer_ready[NPORTS];
  logic [NPORTS-1:0] system_error_rx;
  logic [NPORTS-1:0][QPS_STATUS_EVENTS-1:0] status_event;
  logic [NPORTS-1:0][3:0] error_detected;
  logic [NPORTS-1:0] system_error_sent;
  logic [NPORTS-1:0] poison_drop;
  logic switch_reset;
  logic bridge_reset;

  // Inputs as the design sees them, changed just after each rising edge
  logic rst_n_q;
  logic dut_rst_n;
  qps_log_rec_t ingress_log_q[NPORTS];
  qps_rx_event_t ingress_event_q[NPORTS];
  qps_log_rec_t egress_log_q[NPORTS];
  qps_reg_req_t reg_req_q;
  logic [NPORTS-1:0] link_up_q;
  logic [NPORTS-1:0] fc_limit_valid_q;
  logic [NPORTS-1:0] secondary_reset_q;
  logic [NPORTS-1:0] link_disable_req_q;
  logic [NPORTS-1:0] ingress_quiescent_q;
  logic [NPORTS-1:0] egress_drained_q;
  logic [NPORTS-1:0] egress_stalled_q;
  logic msg_req_ready_q;
  logic [NPORTS-1:0][4:0] report_enable_q;
  qps_gen_req_t answer_req_q[NPORTS];
  qps_gen_req_t egress_answer_q[NPORTS];
  logic egress_answer_ready_q[NPORTS];
  logic [NPORTS-1:0] system_error_rx_q;

  always @(posedge clk) begin
    #1;
    rst_n_q = rst_n;
    ingress_log_q = ingress_log;
    ingress_event_q = ingress_event;
    egress_log_q = egress_log;
    reg_req_q = reg_req;
    link_up_q = link_up;
    fc_limit_valid_q = fc_limit_valid;
    secondary_reset_q = secondary_reset;
    link_disable_req_q = link_disable_req;
    ingress_quiescent_q = ingress_quiescent;
    egress_drained_q = egress_drained;
    egress_stalled_q = egress_stalled;
    msg_req_ready_q = msg_req_ready;
    report_enable_q = report_enable;
    answer_req_q = answer_req;
    egress_answer_q = egress_answer;
    egress_answer_ready_q = egress_answer_ready;
    system_error_rx_q = system_error_rx;
  end

  // Split the status events the way the bridges use them
  always_comb begin
    for (int unsigned p = 0; p < NPORTS; p++) begin
      error_detected[p] = status_event[p][QPS_EV_UNSUPPORTED:QPS_EV_CORRECTABLE];
      system_error_sent[p] = status_event[p][QPS_EV_SYSTEM_ERROR];
    end
  end

  // Assert reset at once, release it at a rising edge
  assign dut_rst_n = rst_n && rst_n_q;

  qps_contain #(
      .CFG(CFG)
  ) u_dut (
      .clk(clk),
      .rst_n(dut_rst_n),
      .ingress_log(ingress_log_q),
      .ingress_event(ingress_event_q),
      .egress_log(egress_log_q),
      .reg_req(reg_req_q),
      .reg_rdata(reg_rdata),
      .link_up(link_up_q),
      .fc_limit_valid(fc_limit_valid_q),
      .secondary_reset(secondary_reset_q),
      .link_disable_req(link_disable_req_q),
      .ingress_quiescent(ingress_quiescent_q),
      .egress_drained(egress_drained_q),
      .egress_stalled(egress_stalled_q),
      .port_open(port_open),
      .contain_drop(contain_drop),
      .fc_enable(fc_enable),
      .link_disable(link_disable),
      .hot_reset(hot_reset),
      .msg_req(msg_req),
      .msg_req_ready(msg_req_ready_q),
      .answer_req(answer_req_q),
      .system_error_rx(system_error_rx_q),
      .egress_answer(egress_answer_q),
      .egress_answer_ready(egress_answer_ready_q),
      .report_enable(report_enable_q),
      .status_event(status_event),
      .poison_drop(poison_drop),
      .switch_reset(switch_reset),
      .bridge_reset(bridge_reset)
  );

  // Testbench state
  bridge_t                        bridges        [ NPORTS];
  int unsigned                    cycle;
  logic         [      31:0]      expected_rdata;
  bit                             rdata_known;
  logic         [      31:0]      rdata_mask;
  int unsigned                    switch_count;
  bit                             upstream_hold;
  int unsigned                    steady         [ NPORTS];
  int unsigned                    drain_left     [ NPORTS];
  int unsigned                    link_delay     [ NPORTS];
  bit                             held_valid     [RECORDS];
  int unsigned                    held_port      [RECORDS];
  qps_log_rec_t                   held_rec       [RECORDS];
  logic         [NPORTS-1:0][7:0] held_error_set;
  logic         [NPORTS-1:0][QPS_STATUS_EVENTS-1:0] expected_status;
  int unsigned                    status_events;
  int unsigned                    shown;
  int unsigned                    poisoned_events;
  int unsigned                    poisoned_unrecorded;
  int unsigned                    paired_triggers;
  int unsigned                    late_records;
  qps_log_rec_t                   waiting        [ NPORTS] [$];
  int unsigned                    read_port;
  logic         [       9:0]      read_dw;
  int unsigned                    egress_aborts  [2];
  bit                             prev_msg_valid;
  bit                             prev_msg_taken;
  bit                             prev_fc_enable [ NPORTS];
  int unsigned                    containments;
  int unsigned                    releases;
  int unsigned                    surprises;
  int unsigned                    surprises_at_close;
  int unsigned                    stalls_after_fall;
  int unsigned                    stalls_when_contained;
  bit                             stall_after_latch[NPORTS];
  int unsigned                    messages;
  int unsigned                    log_reads;
  int unsigned                    full_seen;
  int unsigned                    recent_records [ NPORTS];
  bit                             prev_link0;
  bit                             pulse          [ NPORTS];
  bit                             link_fell      [ NPORTS];
  logic         [      15:0]      severity_before[ NPORTS];
  int unsigned                    newly_cycle    [ NPORTS] [KINDS];

  task automatic check(bit condition, string text);
    if (condition) passed++;
    else begin
      failed++;
      shown++;
      if (shown <= MAX_ERRORS) $display("[%s %0d] ERROR: %s", NAME, cycle, text);
    end
  endtask

  // Start a group of directed cases, which shows its own first errors
  task automatic begin_group(string text);
    $display("[%s] %s", NAME, text);
    shown = 0;
  endtask

  function automatic logic [31:0] spec_dw(logic [127:0] hdr, int unsigned i);
    return {hdr[32*i+:8], hdr[32*i+8+:8], hdr[32*i+16+:8], hdr[32*i+24+:8]};
  endfunction

  // A TLP is poisoned when EP and Fmt bit 1 are set
  function automatic bit poisoned_header(logic [QPS_HDR_BITS-1:0] hdr);
    return hdr[22] && hdr[6];
  endfunction

  // Kinds that a record sets. MALFORMED, OVERFLOW and POISONED follow the receive events, which
  // stand for every TLP of the kind whether or not its record has left the ingress yet.
  function automatic int unsigned kind_of(qps_reason_e reason);
    case (reason)
      QPS_RSN_UNSUPPORTED: return 2;
      QPS_RSN_UNEXPECTED_CPL: return 3;
      QPS_RSN_ACCESS: return 4;
      default: return KINDS;
    endcase
  endfunction

  function automatic bit kind_allowed(int unsigned port, int unsigned kind);
    logic [1:0] sev = bridges[port].severity[2*kind+:2];
    logic [4:0] enable = report_enable_q[port];
    bit result;
    if (sev == 0) result = enable[0];
    else if (sev == 1) result = enable[1] || enable[4];
    else result = enable[2] || enable[4];
    if (kind == 2) result = result && enable[3];
    return result;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] be,
                                        logic [31:0] writable);
    logic [31:0] bytes = {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}} & writable;
    return (old & ~bytes) | (data & bytes);
  endfunction

  // A PORT_CLOSED record goes to the log of the closed egress port
  function automatic int unsigned record_log_port(int unsigned producer, qps_log_rec_t rec);
    if (producer >= NPORTS && rec.reason == QPS_RSN_PORT_CLOSED) return producer - NPORTS;
    if (producer < NPORTS && rec.reason == QPS_RSN_PORT_CLOSED && rec.closed_valid)
      return rec.closed_port;
    return rec.port;
  endfunction

  function automatic int unsigned log_port_of(int unsigned producer);
    return record_log_port(producer, held_rec[producer]);
  endfunction

  // Register value as the model holds it
  function automatic logic [31:0] model_read(int unsigned port, logic [9:0] dw,
                                             output logic [31:0] compare_mask);
    bridge_t b = bridges[port];
    logic [31:0] value = '0;
    compare_mask = '1;
    if (dw == R_CTN_CTL) value = b.ctl;
    else if (dw == R_CTN_STS) begin
      if (port != 0) begin
        value[0] = b.contained;
        value[5:1] = b.trigger;
        value[8] = !port_open[port];
        compare_mask[9] = 1'b0;
      end
    end else if (dw == R_ERR_STS) value[7:0] = b.status;
    else if (dw == R_ERR_MASK) value[7:0] = b.mask;
    else if (dw == R_ERR_SEV) value[15:0] = b.severity;
    else if (dw == R_LOG_CTL) value[2:0] = 3'(b.fifo.size());
    else if (dw == R_LOG_INFO) begin
      if (b.fifo.size() > 0) begin
        value[0] = 1'b1;
        value[7:4] = b.fifo[0].reason;
        value[10:8] = 3'(b.fifo[0].source);
      end
    end else if (dw >= R_LOG_HDR0 && dw < R_LOG_HDR0 + 4) begin
      if (b.fifo.size() > 0) value = b.fifo[0].dw[dw-R_LOG_HDR0];
    end else if (dw == R_FULL_DROPS) value = b.full_drops;
    else if (dw >= R_REASON0 && dw < R_REASON0 + QPS_REASONS) value = b.counts[dw-R_REASON0];
    return value;
  endfunction

  task automatic reset_model();
    for (int unsigned p = 0; p < NPORTS; p++) begin
      bridges[p].ctl = (p == 0) ? 32'h0 : 32'h0000_021F;
      bridges[p].contained = 1'b0;
      bridges[p].trigger = '0;
      bridges[p].status = '0;
      bridges[p].mask = '0;
      bridges[p].severity = 16'h651A;
      bridges[p].fifo.delete();
      bridges[p].full_drops = '0;
      for (int unsigned r = 0; r < QPS_REASONS; r++) bridges[p].counts[r] = '0;
      bridges[p].link_q = 1'b0;
      bridges[p].clean = 1'b0;
      bridges[p].stalled_q = 1'b0;
      bridges[p].surprise_q = 1'b0;
      bridges[p].stall_q = 1'b0;
      for (int unsigned k = 0; k < KINDS; k++) bridges[p].pending[k] = 1'b0;
      bridges[p].gone = 1'b0;
      bridges[p].gone_prev = 1'b0;
      steady[p] = 0;
      prev_fc_enable[p] = 1'b0;
      recent_records[p] = 0;
    end
    for (int unsigned i = 0; i < RECORDS; i++) held_valid[i] = 1'b0;
    held_error_set = '0;
    expected_status = '0;
    switch_count = 0;
    upstream_hold = 1'b0;
    rdata_known = 1'b0;
    prev_msg_valid = 1'b0;
    prev_msg_taken = 1'b0;
  endtask

  task automatic clear_inputs();
    for (int unsigned p = 0; p < NPORTS; p++) begin
      ingress_log[p] <= '0;
      ingress_event[p] <= '0;
      egress_log[p]  <= '0;
      waiting[p].delete();
      drain_left[p] = 0;
      link_delay[p] = 0;
      pulse[p] = 1'b0;
    end
    reg_req <= '0;
    link_up <= '0;
    fc_limit_valid <= '0;
    secondary_reset <= '0;
    link_disable_req <= '0;
    ingress_quiescent <= '1;
    egress_drained <= '1;
    egress_stalled <= '0;
    msg_req_ready <= 1'b1;
    system_error_rx <= '0;
    for (int unsigned p = 0; p < NPORTS; p++) begin
      answer_req[p] <= '0;
      egress_answer[p] <= '0;
      egress_answer_ready[p] <= 1'b0;
      report_enable[p] <= 5'($urandom);
    end
  endtask

  // Compare the outputs of this cycle with the model
  task automatic check_outputs();
    check(!rdata_known || ((reg_rdata ^ expected_rdata) & rdata_mask) == 0, $sformatf(
          "register read %h, expected %h (bridge %0d, dword %h)", reg_rdata, expected_rdata,
          read_port, read_dw));
    check(switch_reset == (switch_count != 0), "switch_reset");
    check(bridge_reset == (switch_count != 0 || upstream_hold), "bridge_reset");
    for (int unsigned p = 0; p < NPORTS; p++) begin
      bit down = p != 0;
      bridge_t b = bridges[p];
      check(contain_drop[p] == b.contained, $sformatf("contain_drop of port %0d", p));
      check(!b.contained || (link_disable[p] && !fc_enable[p] && !port_open[p]), $sformatf(
            "contained port %0d not held off", p));
      check(!port_open[p] || (b.link_q && fc_enable[p] && !switch_reset), $sformatf(
            "port %0d open without its link", p));

      // Open in the cycle after link-up once reopened, whatever is queued, then stay open
      check(port_open[p] == (b.link_q && fc_enable[p] && !switch_reset), $sformatf(
            "port %0d open is %b with link %b, credits %b", p, port_open[p], b.link_q,
            fc_enable[p]));
      check(
          hot_reset[p] == (down && (secondary_reset_q[p] || upstream_hold || secondary_reset_q[0])),
          $sformatf("hot_reset of port %0d", p));
      check(!fc_enable[p] || b.contained || link_disable[p] == (down && link_disable_req_q[p]),
            $sformatf("link_disable of open port %0d", p));
      check(!down ? !link_disable[p] && !contain_drop[p] : 1'b1, "upstream link controls");
      check(
          poison_drop[p] == (b.ctl[1] && b.ctl[8]),
          $sformatf("containment settings of port %0d", p));

      // Reopen only after the port holds nothing, and soon after that
      if (fc_enable[p] && !prev_fc_enable[p])
        check(steady[p] >= 1, $sformatf("port %0d reopened while holding TLPs", p));
      if (steady[p] >= REOPEN_BOUND && !b.contained && !switch_reset)
        check(fc_enable[p], $sformatf("port %0d did not reopen", p));
      check(!fc_enable[p] || !switch_reset, "credits enabled in a switch reset");

      // Status events of answers, error messages and poisoned records, one cycle later
      for (int unsigned e = QPS_EV_TARGET_ABORT; e < QPS_STATUS_EVENTS; e++) begin
        if (e == QPS_EV_SYSTEM_ERROR) continue;
        check(status_event[p][e] == expected_status[p][e], $sformatf(
              "status event %0d of bridge %0d is %b", e, p, status_event[p][e]));
      end
    end
  endtask

  // Advance the model by the inputs of this cycle
  task automatic step_model();
    bit write;
    bit reading;
    int unsigned rport;
    bit [NPORTS-1:0] event_poison;
    bit [NPORTS-1:0] event_overflow;
    bit [NPORTS-1:0] event_malformed;

    write   = reg_req_q.valid && reg_req_q.write;
    reading = reg_req_q.valid && !reg_req_q.write;
    rport   = reg_req_q.port;

    // Read data for the next cycle comes from the state before this cycle's update
    for (int unsigned p = 0; p < NPORTS; p++) severity_before[p] = bridges[p].severity;
    rdata_known = 1'b1;
    rdata_mask = '1;
    expected_rdata = '0;
    if (reading && rport < NPORTS) expected_rdata = model_read(rport, reg_req_q.reg_dw, rdata_mask);
    read_port = rport;
    read_dw = reg_req_q.reg_dw;

    // Take triggers from this cycle's receive events
    for (int unsigned p = 0; p < NPORTS; p++) begin
      event_poison[p] = ingress_event_q[p].poison_drop;
      event_overflow[p] = ingress_event_q[p].overflow;
      event_malformed[p] = ingress_event_q[p].malformed;
    end

    for (int unsigned p = 0; p < NPORTS; p++) begin
      bit down = p != 0;
      bridge_t b = bridges[p];
      bit link = link_up_q[p];
      bit rise = link && !b.link_q;
      bit fall = !link && b.link_q;
      bit quiet = fc_enable[p] && !link_disable[p] && !hot_reset[p] && !link_disable_req_q[p] &&
          !secondary_reset_q[p];
      bit surprise = down && fall && b.clean;
      bit stall_rise = down && egress_stalled_q[p] && !b.stalled_q && b.link_q && !b.contained;
      bit port_write = write && rport == p;
      logic [4:0] triggers = '0;
      bit release_port;
      bit latch;
      logic [7:0] kind_set;
      logic [7:0] cleared;
      logic [7:0] newly;
      bit pop;
      bit clear;
      int unsigned added;

      // Containment
      if (down && switch_count == 0) begin
        triggers[0] = surprise && b.ctl[0];
        triggers[1] = event_poison[p] && b.ctl[1] && b.ctl[8];
        triggers[2] = event_overflow[p] && b.ctl[2];
        triggers[3] = event_malformed[p] && b.ctl[3];
        triggers[4] = stall_rise && b.ctl[4];
      end
      release_port = port_write && reg_req_q.reg_dw == R_CTN_STS && reg_req_q.byte_enable[0] &&
          reg_req_q.data[0] && b.contained;
      latch = triggers != 0 && (!b.contained || release_port);
      if (latch) containments++;
      if (release_port) releases++;
      if (surprise) surprises++;
      if (surprise && !quiet) surprises_at_close++;
      if (down && egress_stalled_q[p] && !b.stalled_q && !b.link_q) stalls_after_fall++;
      if (down && egress_stalled_q[p] && !b.stalled_q && b.link_q && b.contained) stalls_when_contained++;
      if (latch && p != 0) stall_after_latch[p] = 1'b1;
      if (switch_count != 0) begin
        b.contained = 1'b0;
        b.trigger   = '0;
      end else if (latch) begin
        b.contained = 1'b1;
        b.trigger   = triggers;
      end else if (release_port) begin
        b.contained = 1'b0;
        b.trigger   = '0;
      end

      // The old link must be seen down after a close before the port reopens
      b.gone_prev = b.gone;
      if (fall || latch || switch_count != 0) b.gone = 1'b0;
      else if (!link && !fc_limit_valid_q[p]) b.gone = 1'b1;

      // Link history for surprise detection
      if (rise) b.clean = quiet;
      else if (link) b.clean = b.clean && quiet;
      else b.clean = 1'b0;
      b.link_q = link;
      b.stalled_q = egress_stalled_q[p];

      // Error kinds from last cycle's records and link events
      kind_set = held_error_set[p];
      kind_set[6] = down && (kind_set[6] || b.surprise_q);
      kind_set[7] = down && (kind_set[7] || b.stall_q);
      for (int unsigned i = 0; i < RECORDS; i++)
      if (held_valid[i] && held_port[i] == p && kind_of(held_rec[i].reason) < KINDS)
        kind_set[kind_of(held_rec[i].reason)] = 1'b1;
      cleared = b.status;
      if (port_write && reg_req_q.reg_dw == R_ERR_STS && reg_req_q.byte_enable[0])
        cleared = b.status & ~reg_req_q.data[7:0];
      newly = kind_set & ~cleared;
      for (int unsigned k = 0; k < KINDS; k++) begin
        if (newly[k] && !b.mask[k] && kind_allowed(p, k)) begin
          newly_cycle[p][k] = cycle;
          if (!b.pending[k]) begin
            b.pending[k] = 1'b1;
            b.pending_since[k] = cycle;
          end
        end
      end
      begin
        logic [3:0] detected = '0;
        for (int unsigned k = 0; k < KINDS; k++) begin
          if (kind_set[k]) begin
            if (b.severity[2*k+:2] == 0) detected[0] = 1'b1;
            else if (b.severity[2*k+:2] == 1) detected[1] = 1'b1;
            else detected[2] = 1'b1;
          end
        end
        detected[3] = kind_set[2];
        check(error_detected[p] == detected, $sformatf("error_detected of port %0d", p));
      end
      b.status = cleared | kind_set;
      b.surprise_q = surprise;
      b.stall_q = stall_rise;

      // Register writes
      if (port_write && reg_req_q.reg_dw == R_CTN_CTL && down && switch_count == 0)
        b.ctl = merge(b.ctl, reg_req_q.data, reg_req_q.byte_enable, 32'h0000_071F);
      if (switch_count != 0) b.ctl = down ? 32'h0000_021F : 32'h0;
      if (port_write && reg_req_q.reg_dw == R_ERR_MASK)
        b.mask = 8'(merge(32'(b.mask), reg_req_q.data, reg_req_q.byte_enable, 32'hFF));
      if (port_write && reg_req_q.reg_dw == R_ERR_SEV)
        b.severity = 16'(merge(32'(b.severity), reg_req_q.data, reg_req_q.byte_enable, 32'hFFFF));

      // Log FIFO and counters, POP first
      pop = port_write && reg_req_q.reg_dw == R_LOG_CTL && reg_req_q.byte_enable[1] &&
          reg_req_q.data[8];
      clear = port_write && reg_req_q.reg_dw == R_LOG_CTL && reg_req_q.byte_enable[1] &&
          reg_req_q.data[9];
      if (pop && b.fifo.size() > 0) void'(b.fifo.pop_front());
      if (clear) begin
        b.full_drops = '0;
        for (int unsigned r = 0; r < QPS_REASONS; r++) b.counts[r] = '0;
      end
      added = 0;
      for (int unsigned i = 0; i < RECORDS; i++) begin
        if (held_valid[i] && held_port[i] == p) begin
          entry_t entry;
          entry.reason = held_rec[i].reason;
          entry.source = held_rec[i].port;
          for (int unsigned d = 0; d < 4; d++) entry.dw[d] = spec_dw(held_rec[i].hdr, d);
          if (!held_rec[i].hdr[5]) entry.dw[3] = '0;
          if (b.fifo.size() < DEPTH) b.fifo.push_back(entry);
          else begin
            full_seen++;
            if (b.full_drops != '1) b.full_drops++;
          end
          if (b.counts[held_rec[i].reason] != '1) b.counts[held_rec[i].reason]++;
          added++;
        end
      end
      bridges[p] = b;
    end

    // Hot reset of the switch
    if (prev_link0 && !link_up_q[0]) switch_count = SWITCH_RESET_CYCLES;
    else if (switch_count != 0) switch_count--;
    if (prev_link0 && !link_up_q[0]) upstream_hold = 1'b1;
    else if (link_up_q[0]) upstream_hold = 1'b0;
    prev_link0 = link_up_q[0];

    // Hold this cycle's records for the logs of the next cycle
    for (int unsigned i = 0; i < RECORDS; i++) begin
      held_rec[i]   = (i < NPORTS) ? ingress_log_q[i] : egress_log_q[i-NPORTS];
      held_valid[i] = held_rec[i].valid;
      held_port[i]  = log_port_of(i);
    end

    // Error kinds and status events of the answers of this cycle. The error of an answer belongs
    // to the port that received the request, whichever bridge is named as completer.
    held_error_set = '0;
    expected_status = '0;
    for (int unsigned p = 0; p < NPORTS; p++) begin
      qps_gen_req_t answer = answer_req_q[p];
      int unsigned bridge = answer.bridge;
      if (answer.valid && answer.status == QPS_CPL_UR) held_error_set[p][2] = 1'b1;
      if (answer.valid && answer.status == QPS_CPL_CA) held_error_set[p][4] = 1'b1;
      if (answer.valid && answer.status == QPS_CPL_CA && bridge < NPORTS) begin
        bit primary = (bridge == 0) ? (p == 0) : (bridge != p);
        expected_status[bridge][primary ? QPS_EV_TARGET_ABORT : QPS_EV_SEC_TARGET_ABORT] = 1'b1;
      end
      if (p != 0 && system_error_rx_q[p]) expected_status[p][QPS_EV_SEC_SYSTEM_ERROR] = 1'b1;

      // Receive events set their kinds in the bridge of the receiving port, and a poisoned TLP
      // sets Detected Parity Error there, with or without a record
      held_error_set[p][0] = ingress_event_q[p].malformed;
      held_error_set[p][1] = ingress_event_q[p].overflow;
      held_error_set[p][5] = ingress_event_q[p].poisoned;
      if (ingress_event_q[p].poisoned) begin
        expected_status[p][(p == 0) ? QPS_EV_PARITY : QPS_EV_SEC_PARITY] = 1'b1;
        poisoned_events++;
      end
      if (ingress_event_q[p].poison_drop && ingress_event_q[p].malformed) paired_triggers++;
      if (ingress_event_q[p].overflow && ingress_event_q[p].malformed) paired_triggers++;
    end

    // An egress answers for its own closed port, and only a taken CA counts
    for (int unsigned p = 0; p < NPORTS; p++) begin
      qps_gen_req_t answer = egress_answer_q[p];
      if (answer.valid && egress_answer_ready_q[p] && answer.status == QPS_CPL_CA) begin
        bit primary = (p == 0) ? (answer.src == 0) : (answer.src != p);
        expected_status[p][primary ? QPS_EV_TARGET_ABORT : QPS_EV_SEC_TARGET_ABORT] = 1'b1;
        egress_aborts[primary]++;
      end
    end
    for (int unsigned p = 0; p < NPORTS; p++)
      if (expected_status[p] != '0) status_events++;
  endtask

  // Check the error messages against the pending kinds
  task automatic check_messages();
    bit loaded = msg_req.valid && (!prev_msg_valid || prev_msg_taken);
    if (loaded) begin
      int unsigned p = msg_req.port;
      bit found = 1'b0;
      check(p < NPORTS, "message for a port that does not exist");
      if (p < NPORTS) begin
        // The load happened last cycle and saw the kinds pending before it
        for (int unsigned k = 0; k < KINDS && !found; k++) begin
          if (bridges[p].pending[k] && bridges[p].pending_since[k] + 2 <= cycle) begin
            logic [1:0] sev = severity_before[p][2*k+:2];
            qps_msg_kind_e kind = (sev == 0) ? QPS_MSG_ERR_COR :
                (sev == 1) ? QPS_MSG_ERR_NONFATAL : QPS_MSG_ERR_FATAL;
            check(msg_req.kind == kind, $sformatf(
                  "message of port %0d kind %0d is %s", p, k, msg_req.kind.name()));
            if (newly_cycle[p][k] == cycle - 1) bridges[p].pending_since[k] = cycle - 1;
            else bridges[p].pending[k] = 1'b0;
            found = 1'b1;
          end
        end
      end
      check(found, $sformatf("message %s from port %0d not due", msg_req.kind.name(), p));
      messages++;
    end
    for (int unsigned p = 0; p < NPORTS; p++) begin
      check(
          system_error_sent[p] == (msg_req.valid && msg_req_ready_q && msg_req.port == p &&
                                     msg_req.kind != QPS_MSG_ERR_COR),
          "system_error_sent");
      // Report a missing message once, then stop waiting for it
      for (int unsigned k = 0; k < KINDS; k++) begin
        if (bridges[p].pending[k] && cycle - bridges[p].pending_since[k] >= MSG_BOUND) begin
          check(1'b0, $sformatf("message of port %0d kind %0d never sent", p, k));
          bridges[p].pending[k] = 1'b0;
        end
      end
    end
    prev_msg_valid = msg_req.valid;
    prev_msg_taken = msg_req.valid && msg_req_ready_q;
  endtask

  // Random stimulus for the next cycle
  function automatic qps_log_rec_t random_record(int unsigned producer);
    qps_log_rec_t rec = '0;
    int unsigned pick = $urandom_range(0, 99);
    logic [7:0] b0;
    rec.valid = 1'b1;
    for (int unsigned i = 0; i < 4; i++) rec.hdr[32*i+:32] = $urandom;
    b0 = 8'($urandom);
    b0[7] = 1'b0;
    if ($urandom_range(0, 1) != 0) b0 = ($urandom_range(0, 1) != 0) ? 8'h40 : 8'h60;
    rec.hdr[7:0] = b0;
    if (producer < NPORTS) begin
      // An ingress writes a PORT_CLOSED record for a TLP that a closed egress abandoned
      rec.port = QPS_PORT_W'(producer);
      rec.reason = QPS_RSN_PORT_CLOSED;
      rec.closed_valid = 1'b1;
      rec.closed_port = QPS_PORT_W'((producer + $urandom_range(1, NPORTS - 1)) % NPORTS);
    end else begin
      if (pick < 60) begin
        rec.reason = QPS_RSN_PORT_CLOSED;
        rec.port = ($urandom_range(0, 5) == 0) ? 3'd7 : QPS_PORT_W'($urandom_range(0, NPORTS - 1));
      end else begin
        rec.reason = qps_reason_e'($urandom_range(2, 6));
        if (rec.reason == QPS_RSN_PORT_CLOSED) rec.reason = QPS_RSN_ACCESS;
        rec.port = QPS_PORT_W'($urandom_range(0, NPORTS - 1));
      end
    end
    return rec;
  endfunction

  // One TLP of ingress p that ends its receive checks in this cycle. Add its events and queue
  // its record, if it gets one.
  task automatic random_ending(int unsigned p, bit calm, inout qps_rx_event_t rx_event,
                               inout qps_log_rec_t records[$]);
    qps_log_rec_t rec = '0;
    int unsigned pick = $urandom_range(0, 99);
    bit armed = p != 0 && bridges[p].ctl[1] && bridges[p].ctl[8];
    logic [7:0] b0;
    rec.valid = 1'b1;
    rec.port = QPS_PORT_W'(p);
    for (int unsigned i = 0; i < 4; i++) rec.hdr[32*i+:32] = $urandom;
    b0 = 8'($urandom);
    b0[7] = 1'b0;
    if ($urandom_range(0, 1) != 0) b0 = ($urandom_range(0, 1) != 0) ? 8'h40 : 8'h60;
    rec.hdr[7:0] = b0;

    if (calm && pick < 8) pick = 50;
    if (pick < 3) rec.reason = QPS_RSN_MALFORMED;
    else if (pick < 5) rec.reason = QPS_RSN_OVERFLOW;
    else if (pick < 8) rec.reason = QPS_RSN_TRUNCATED;
    else if (pick < 30) rec.reason = QPS_RSN_POISONED;
    else if (pick < 40) rec.valid = 1'b0;
    else begin
      case ($urandom_range(0, 4))
        0: rec.reason = QPS_RSN_UNSUPPORTED;
        1: rec.reason = QPS_RSN_UNEXPECTED_CPL;
        2: rec.reason = QPS_RSN_ACCESS;
        3: rec.reason = QPS_RSN_CONTAINED;
        default: rec.reason = QPS_RSN_ERROR_MSG;
      endcase
    end

    // Set the events of the outcome
    if (!rec.valid) begin
      // Consumed without a record, as a local message
      rx_event.poisoned |= poisoned_header(rec.hdr);
      if (poisoned_header(rec.hdr)) poisoned_unrecorded++;
    end else begin
      case (rec.reason)
        QPS_RSN_MALFORMED, QPS_RSN_TRUNCATED: rx_event.malformed = 1'b1;
        QPS_RSN_OVERFLOW: rx_event.overflow = 1'b1;
        QPS_RSN_POISONED: begin
          rec.hdr[6] = 1'b1;
          rec.hdr[22] = 1'b1;
          rx_event.poisoned = 1'b1;
          if (armed && rec.hdr[4:0] == 5'b00000) rx_event.poison_drop = 1'b1;
        end
        QPS_RSN_CONTAINED: ;
        default: rx_event.poisoned |= poisoned_header(rec.hdr);
      endcase
      records.push_back(rec);
    end
  endtask

  task automatic drive_next(bit calm);
    qps_reg_req_t req = '0;
    int unsigned  record_rate = calm ? 40 : 6;

    // Receive outcomes of the ingresses. Two TLPs can end in one cycle when the ingress has no
    // record waiting, and the ingress then sends one record and holds the other for a cycle.
    for (int unsigned p = 0; p < NPORTS; p++) begin
      qps_rx_event_t rx_event = '0;
      qps_log_rec_t records[$] = waiting[p];
      int unsigned endings = 0;
      if ($urandom_range(0, record_rate) == 0)
        endings = (waiting[p].size() == 0 && $urandom_range(0, 5) == 0) ? 2 : 1;
      repeat (endings) random_ending(p, calm, rx_event, records);
      if (records.size() == 0 && $urandom_range(0, 8 * record_rate) == 0)
        records.push_back(random_record(p));
      if (waiting[p].size() != 0) late_records++;
      else if (records.size() == 2 && $urandom_range(0, 1) != 0) records.reverse();
      ingress_event[p] <= rx_event;
      ingress_log[p] <= (records.size() != 0) ? records.pop_front() : '0;
      waiting[p] = records;
      egress_log[p] <= ($urandom_range(0, record_rate) == 0) ? random_record(NPORTS + p) : '0;
      recent_records[p] = 0;
    end
    for (int unsigned i = 0; i < RECORDS; i++)
      if (held_valid[i] && held_port[i] < NPORTS) recent_records[held_port[i]]++;

    // Link models that follow the DLL contract
    for (int unsigned p = 0; p < NPORTS; p++) begin
      bit allowed = fc_enable[p] && !link_disable[p] && !hot_reset[p];
      if (!link_up_q[p]) begin
        if (allowed && $urandom_range(0, 6) == 0) link_up[p] <= 1'b1;
      end else if (!allowed) begin
        if (link_delay[p] == 0) link_delay[p] = $urandom_range(1, 4);
        else if (--link_delay[p] == 0) link_up[p] <= 1'b0;
      end else begin
        link_delay[p] = 0;
        if ($urandom_range(0, (p == 0) ? 9000 : 500) == 0) link_up[p] <= 1'b0;

        // Drop the link in the cycle after a stall, when the port latches containment
        if (p != 0 && egress_stalled_q[p]) link_up[p] <= 1'b0;
      end

      // Ports drain for a while after they close
      if (!port_open[p] && link_up_q[p] == 0 && drain_left[p] == 0 && $urandom_range(0, 3) == 0)
        drain_left[p] = $urandom_range(0, 30);
      if (drain_left[p] != 0) drain_left[p]--;
      ingress_quiescent[p] <= drain_left[p] == 0 && $urandom_range(0, 9) != 0;
      egress_drained[p] <= drain_left[p] == 0 && ($urandom_range(0, 9) != 0 || port_open[p]);
      egress_stalled[p] <= port_open[p] && $urandom_range(0, calm ? 3000 : 600) == 0;

      // Raise a stall in the cycle after a latch, as a timer that still saw the port open
      if (stall_after_latch[p]) begin
        egress_stalled[p] <= 1'b1;
        stall_after_latch[p] = 1'b0;
      end

      // Raise a stall in the cycle after the link falls, as a timer that still saw the port open
      if (p != 0 && !link_up_q[p] && port_open[p]) egress_stalled[p] <= 1'b1;

      // Link controls change rarely
      if ($urandom_range(0, 2000) == 0) secondary_reset[p] <= !secondary_reset_q[p];
      else if (secondary_reset_q[p] && $urandom_range(0, 40) == 0) secondary_reset[p] <= 1'b0;
      if (p != 0 && $urandom_range(0, 2000) == 0) link_disable_req[p] <= 1'b1;
      else if (link_disable_req_q[p] && $urandom_range(0, 40) == 0) link_disable_req[p] <= 1'b0;

      // Short control pulses that may leave the link up, so its next fall is no surprise
      if (pulse[p]) begin
        link_disable_req[p] <= 1'b0;
        secondary_reset[p]  <= 1'b0;
        pulse[p] = 1'b0;
      end else if (p != 0 && link_up_q[p] && !link_disable_req_q[p] && !secondary_reset_q[p] &&
                   $urandom_range(
              0, 300
          ) == 0) begin
        if ($urandom_range(0, 1) != 0) link_disable_req[p] <= 1'b1;
        else secondary_reset[p] <= 1'b1;
        pulse[p] = 1'b1;
      end
      if ($urandom_range(0, 3000) == 0) report_enable[p] <= 5'($urandom);

      // Partner credits follow the link a few cycles late in both directions
      if (link_up_q[p]) fc_limit_valid[p] <= fc_limit_valid_q[p] || $urandom_range(0, 2) == 0;
      else fc_limit_valid[p] <= fc_limit_valid_q[p] && $urandom_range(0, 2) == 0;

      // Answers of routing rules and error messages from devices
      begin
        qps_gen_req_t answer = '0;
        if ($urandom_range(0, 60) == 0) begin
          answer.valid = 1'b1;
          answer.status = ($urandom_range(0, 1) != 0) ? QPS_CPL_UR : QPS_CPL_CA;
          if ($urandom_range(0, 9) == 0) answer.status = QPS_CPL_SC;
          answer.bridge = QPS_PORT_W'($urandom_range(0, NPORTS - 1));
          if ($urandom_range(0, 19) == 0) answer.bridge = 3'd7;
        end
        answer_req[p] <= answer;
      end

      // Answers of the egress toward a closed port, held until taken
      begin
        qps_gen_req_t answer = egress_answer_q[p];
        if (!answer.valid || egress_answer_ready_q[p]) begin
          answer = '0;
          if ($urandom_range(0, 40) == 0) begin
            answer.valid = 1'b1;
            answer.status = ($urandom_range(0, 1) != 0) ? QPS_CPL_UR : QPS_CPL_CA;
            answer.src = QPS_PORT_W'((p + $urandom_range(1, NPORTS - 1)) % NPORTS);
          end
        end
        egress_answer[p] <= answer;
        egress_answer_ready[p] <= $urandom_range(0, 2) != 0;
      end
      system_error_rx[p] <= $urandom_range(0, 150) == 0;
    end
    msg_req_ready <= $urandom_range(0, 2) != 0;

    // Register accesses
    if ($urandom_range(0, 2) == 0) begin
      int unsigned pick = $urandom_range(0, 99);
      req.valid = 1'b1;
      req.port = QPS_PORT_W'($urandom_range(0, NPORTS - 1));
      req.byte_enable = ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'hF;
      req.write = $urandom_range(0, 2) == 0;
      req.data = $urandom;
      if (pick < 8) req.reg_dw = R_CTN_CTL;
      else if (pick < 20) req.reg_dw = R_CTN_STS;
      else if (pick < 30) req.reg_dw = R_ERR_STS;
      else if (pick < 35) req.reg_dw = R_ERR_MASK;
      else if (pick < 40) req.reg_dw = R_ERR_SEV;
      else if (pick < 60) req.reg_dw = R_LOG_CTL;
      else if (pick < 65) req.reg_dw = R_LOG_INFO;
      else if (pick < 75) req.reg_dw = R_LOG_HDR0 + 10'($urandom_range(0, 3));
      else if (pick < 80) req.reg_dw = R_FULL_DROPS;
      else if (pick < 95) req.reg_dw = R_REASON0 + 10'($urandom_range(0, QPS_REASONS - 1));
      else req.reg_dw = 10'($urandom_range(0, 1023));

      // Keep most triggers enabled and release contained ports now and then
      if (req.write && req.reg_dw == R_CTN_CTL) begin
        req.data[4:0] = ($urandom_range(0, 3) == 0) ? 5'($urandom) : 5'h1F;
        req.data[8]   = $urandom_range(0, 1);
      end
      if (req.write && req.reg_dw == R_CTN_STS) req.data[0] = $urandom_range(0, 3) == 0;
      if (req.write && req.reg_dw == R_LOG_CTL) begin
        req.data[8] = $urandom_range(0, 1);
        req.data[9] = $urandom_range(0, 30) == 0;
        if (req.data[9] && req.port < NPORTS && recent_records[req.port] != 0) req.data[9] = 1'b0;
      end
      if (req.write && req.reg_dw == R_ERR_SEV) req.data[15:0] = 16'($urandom);
    end
    reg_req <= req;
  endtask

  // An Assert_INTx received before a surprise link-down keeps its entry in the ingress until the
  // upstream egress has consumed it. The port must stay closed until then, so that the message
  // finds it closed and is ignored, and then reopen at once and open at the next link-up.
  task automatic held_message_case();
    int unsigned port = $urandom_range(1, NPORTS - 1);
    int unsigned hold = $urandom_range(100, 400);
    int unsigned waited;
    bit closed_at_consume;

    begin_group($sformatf("Assert_INTx held across a surprise link-down of port %0d", port));
    rst_n <= 1'b0;
    clear_inputs();
    for (int unsigned p = 0; p < NPORTS; p++) report_enable[p] <= '0;
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;

    // Bring the link up and wait for the port to open
    waited = 0;
    while (!fc_enable[port] && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    check(fc_enable[port], $sformatf("port %0d never enabled its credits", port));
    link_up[port] <= 1'b1;
    fc_limit_valid[port] <= 1'b1;
    repeat (2) @(negedge clk);
    check(port_open[port], $sformatf("port %0d not open after link-up", port));

    // Receive the message, then lose the link while its entry is held
    ingress_quiescent[port] <= 1'b0;
    repeat (5) @(negedge clk);
    link_up[port] <= 1'b0;
    @(negedge clk);
    fc_limit_valid[port] <= 1'b0;
    repeat (2) @(negedge clk);
    check(contain_drop[port] && !port_open[port], $sformatf(
          "surprise link-down of port %0d not contained", port));

    // Release the port while the message still waits upstream
    reg_req <= '{valid: 1'b1, write: 1'b1, port: QPS_PORT_W'(port), reg_dw: R_CTN_STS,
                 byte_enable: 4'hF, data: 32'h1};
    @(negedge clk);
    reg_req <= '0;
    for (int unsigned i = 0; i < hold; i++) begin
      @(negedge clk);
      check(!fc_enable[port] && !port_open[port] && link_disable[port], $sformatf(
            "port %0d reopened while its ingress held a message", port));

      // Stale tokens toward the port never hold the reopen
      egress_drained[port] <= 1'b1;
    end

    // The upstream egress consumes the message, then releases its entry
    closed_at_consume = !port_open[port];
    check(closed_at_consume, $sformatf("port %0d open when its old message was consumed", port));
    @(negedge clk);
    ingress_quiescent[port] <= 1'b1;
    waited = 0;
    while (!fc_enable[port] && waited < REOPEN_BOUND + 2) begin
      @(negedge clk);
      waited++;
    end
    check(fc_enable[port] && !link_disable[port], $sformatf(
          "port %0d did not reopen within %0d cycles of its ingress going quiet", port,
          REOPEN_BOUND + 2));

    // A stale backlog does not delay the open at link-up
    egress_drained[port] <= 1'b0;
    link_up[port] <= 1'b1;
    @(negedge clk);
    check(!port_open[port], $sformatf("port %0d open before its link-up was registered", port));
    @(negedge clk);
    check(port_open[port], $sformatf("port %0d not open in the cycle after link-up", port));
    fc_limit_valid[port] <= 1'b1;
    repeat (4) @(negedge clk);
    check(port_open[port], $sformatf("port %0d closed again behind a stale backlog", port));
  endtask

  // Check the outputs of this cycle and advance the model
  task automatic model_cycle();
    check_outputs();
    check_messages();
    for (int unsigned p = 0; p < NPORTS; p++) link_fell[p] = !link_up_q[p] && bridges[p].link_q;
    step_model();
    for (int unsigned p = 0; p < NPORTS; p++) begin
      if (ingress_quiescent_q[p] && egress_drained_q[p] && !bridges[p].contained &&
          bridges[p].gone_prev)
        steady[p]++;
      else steady[p] = 0;
      if (link_fell[p]) steady[p] = 0;
      if (switch_count != 0) steady[p] = 0;
      prev_fc_enable[p] = fc_enable[p];
    end
  endtask

  // One checked cycle with quiet inputs, links up wherever the port allows it and every
  // reporting enable set. The caller can override any input after it.
  task automatic quiet_cycle();
    @(negedge clk);
    cycle++;
    model_cycle();
    for (int unsigned p = 0; p < NPORTS; p++) begin
      ingress_log[p] <= '0;
      ingress_event[p] <= '0;
      egress_log[p] <= '0;
      answer_req[p] <= '0;
      egress_answer[p] <= '0;
      egress_answer_ready[p] <= 1'b1;
      system_error_rx[p] <= 1'b0;
      secondary_reset[p] <= 1'b0;
      link_disable_req[p] <= 1'b0;
      egress_stalled[p] <= 1'b0;
      ingress_quiescent[p] <= 1'b1;
      egress_drained[p] <= 1'b1;
      link_up[p] <= fc_enable[p] && !link_disable[p] && !hot_reset[p];
      fc_limit_valid[p] <= link_up_q[p];
      report_enable[p] <= 5'h1F;
    end
    reg_req <= '0;
    msg_req_ready <= 1'b1;
  endtask

  task automatic quiet_cycles(int unsigned count);
    repeat (count) quiet_cycle();
  endtask

  task automatic register_access(int unsigned port, bit write, logic [9:0] reg_dw,
                                 logic [31:0] data);
    quiet_cycle();
    reg_req <= '{valid: 1'b1, write: write, port: QPS_PORT_W'(port), reg_dw: reg_dw,
                 byte_enable: 4'hF, data: data};
  endtask

  // Read the error status and log of every bridge, so the model checks them, compare the model
  // with the kinds the case must set, then clear them
  task automatic read_and_clear_errors(string name, logic [7:0] expected[NPORTS]);
    quiet_cycles(4);
    for (int unsigned p = 0; p < NPORTS; p++) begin
      register_access(p, 1'b0, R_ERR_STS, '0);
      register_access(p, 1'b0, R_LOG_CTL, '0);
      for (int unsigned r = 0; r < QPS_REASONS; r++)
        register_access(p, 1'b0, R_REASON0 + 10'(r), '0);
    end
    quiet_cycle();
    for (int unsigned p = 0; p < NPORTS; p++)
      check(bridges[p].status == expected[p], $sformatf(
            "%s: model error status of bridge %0d is %h, the case sets %h", name, p,
            bridges[p].status, expected[p]));
    for (int unsigned p = 0; p < NPORTS; p++) begin
      register_access(p, 1'b1, R_ERR_STS, 32'hFF);
      register_access(p, 1'b1, R_LOG_CTL, 32'h200);
    end
    quiet_cycles(4);
  endtask

  // Header of a directed record with byte 0 and EP given
  function automatic logic [QPS_HDR_BITS-1:0] header(logic [7:0] byte0, bit ep);
    logic [QPS_HDR_BITS-1:0] hdr = '0;
    hdr[7:0] = byte0;
    hdr[15:8] = 8'h00;
    hdr[22] = ep;
    hdr[31:24] = 8'h01;
    hdr[63:32] = 32'h0F00_1000;
    hdr[95:64] = 32'h1000_0000;
    return hdr;
  endfunction

  // The error of a UR or CA answer belongs to the bridge of the port that received the request,
  // also when routing names another bridge as completer
  task automatic answer_bridge_cases();
    logic [7:0] expected[NPORTS];
    begin_group("error kinds of UR and CA answers");

    // Poisoned Type 1 write to bridge 1, received on port 0
    quiet_cycle();
    answer_req[0] <= '{valid: 1'b1, status: QPS_CPL_UR, bridge: QPS_PORT_W'(1), default: '0};
    ingress_log[0] <= '{valid: 1'b1, port: '0, reason: QPS_RSN_POISONED, hdr: header(8'h45, 1'b1),
                        default: '0};
    ingress_event[0] <= '{poisoned: 1'b1, default: 1'b0};
    expected = '{default: '0};
    expected[0] = 8'h24;
    read_and_clear_errors("poisoned Type 1 write to bridge 1", expected);

    // Type 1 request to a device other than 0 behind bridge k without ARI
    for (int unsigned k = 1; k < NPORTS; k++) begin
      quiet_cycle();
      answer_req[0] <= '{valid: 1'b1, status: QPS_CPL_UR, bridge: QPS_PORT_W'(k), default: '0};
      expected = '{default: '0};
      expected[0] = 8'h04;
      read_and_clear_errors($sformatf("UR named after bridge %0d", k), expected);

      // Access-control CA and a UR answered by bridge k for its own port
      quiet_cycle();
      answer_req[k] <= '{valid: 1'b1, status: QPS_CPL_CA, bridge: QPS_PORT_W'(k), default: '0};
      quiet_cycle();
      answer_req[k] <= '{valid: 1'b1, status: QPS_CPL_UR, bridge: QPS_PORT_W'(k), default: '0};
      expected = '{default: '0};
      expected[k] = 8'h14;
      read_and_clear_errors($sformatf("CA and UR of bridge %0d", k), expected);
    end
  endtask

  // Directed drop record, the receive events of its TLP and the error kinds it must set
  typedef struct {
    string         name;
    qps_reason_e   reason;
    logic [7:0]    byte0;
    qps_rx_event_t rx_event;
    logic [7:0]    kinds;
  } drop_case_t;

  // Receive events of the directed cases
  localparam qps_rx_event_t EV_NONE = '0;
  localparam qps_rx_event_t EV_POISONED = '{poisoned: 1'b1, default: 1'b0};
  localparam qps_rx_event_t EV_MALFORMED = '{malformed: 1'b1, default: 1'b0};
  localparam qps_rx_event_t EV_OVERFLOW = '{overflow: 1'b1, default: 1'b0};

  // A poisoned TLP dropped by access control or routing sets POISONED and Detected Parity Error
  // in the bridge of its port. Drops by earlier rules and closed-port discards do not, and
  // neither does EP on a TLP without data.
  task automatic poisoned_drop_cases();
    drop_case_t cases[$];
    logic [7:0] expected[NPORTS];
    begin_group("poisoned TLPs dropped after the receive checks");

    cases.push_back('{"4-dword memory write, unsupported", QPS_RSN_UNSUPPORTED, 8'h60, EV_POISONED,
                      8'h24});
    cases.push_back('{"CplD to no port", QPS_RSN_UNEXPECTED_CPL, 8'h4A, EV_POISONED, 8'h28});
    cases.push_back('{"ERR_NONFATAL MsgD without SERR#", QPS_RSN_ERROR_MSG, 8'h70, EV_POISONED,
                      8'h20});
    cases.push_back('{"peer memory write", QPS_RSN_ACCESS, 8'h60, EV_POISONED, 8'h30});
    cases.push_back('{"memory read, unsupported", QPS_RSN_UNSUPPORTED, 8'h20, EV_NONE, 8'h04});
    cases.push_back('{"Cpl to no port", QPS_RSN_UNEXPECTED_CPL, 8'h0A, EV_NONE, 8'h08});
    cases.push_back('{"ERR_NONFATAL Msg without SERR#", QPS_RSN_ERROR_MSG, 8'h30, EV_NONE, 8'h00});
    cases.push_back('{"malformed memory write", QPS_RSN_MALFORMED, 8'h60, EV_MALFORMED, 8'h01});
    cases.push_back('{"overflowing memory write", QPS_RSN_OVERFLOW, 8'h60, EV_OVERFLOW, 8'h02});
    cases.push_back('{"truncated memory write", QPS_RSN_TRUNCATED, 8'h60, EV_MALFORMED, 8'h01});
    cases.push_back('{"contained memory write", QPS_RSN_CONTAINED, 8'h60, EV_NONE, 8'h00});
    cases.push_back('{"forwarded poisoned write", QPS_RSN_POISONED, 8'h60, EV_POISONED, 8'h20});

    // Keep the ports open through the malformed and overflow records
    for (int unsigned k = 1; k < NPORTS; k++) register_access(k, 1'b1, R_CTN_CTL, 32'h200);
    quiet_cycles(4);

    for (int unsigned p = 0; p < NPORTS; p++) begin
      foreach (cases[c]) begin
        quiet_cycle();
        ingress_log[p] <= '{valid: 1'b1, port: QPS_PORT_W'(p), reason: cases[c].reason,
                            hdr: header(cases[c].byte0, 1'b1), default: '0};
        ingress_event[p] <= cases[c].rx_event;
        expected = '{default: '0};
        expected[p] = cases[c].kinds;
        read_and_clear_errors($sformatf("%s on port %0d", cases[c].name, p), expected);
      end

      // Closed-port discards of a poisoned TLP received on port p
      for (int unsigned j = 0; j < NPORTS; j++) begin
        if (j == p) continue;
        quiet_cycle();
        egress_log[j] <= '{valid: 1'b1, port: QPS_PORT_W'(p), reason: QPS_RSN_PORT_CLOSED,
                           hdr: header(8'h60, 1'b1), default: '0};
        quiet_cycle();
        ingress_log[p] <= '{valid: 1'b1, port: QPS_PORT_W'(p), reason: QPS_RSN_PORT_CLOSED,
                            hdr: header(8'h60, 1'b1), closed_valid: 1'b1,
                            closed_port: QPS_PORT_W'(j)};
        expected = '{default: '0};
        read_and_clear_errors($sformatf("closed-port discards toward port %0d of a TLP of port %0d",
                                        j, p), expected);
      end
    end
  endtask

  // Read one register through the model's checked path and return the value
  task automatic read_register(int unsigned port, logic [9:0] reg_dw, output logic [31:0] value);
    register_access(port, 1'b0, reg_dw, '0);
    quiet_cycle();
    quiet_cycle();
    value = reg_rdata;
  endtask

  // A poisoned message that the switch consumes has no record and still sets POISONED, Detected
  // Parity Error, the Device Status bit and the message of its severity in its own bridge
  task automatic consumed_poison_cases();
    logic [7:0] expected[NPORTS];
    begin_group("consumed poisoned messages without a record");
    for (int unsigned p = 0; p < NPORTS; p++) begin
      int unsigned parity_bit = (p == 0) ? QPS_EV_PARITY : QPS_EV_SEC_PARITY;
      logic [1:0] severity;
      qps_msg_kind_e message;
      int unsigned parity_seen = 0;
      int unsigned detected_seen = 0;
      int unsigned messages_seen = 0;
      int unsigned other_messages = 0;
      logic [31:0] count_before;
      logic [31:0] count_after;
      logic [31:0] records;

      // Make POISONED fatal on the downstream ports
      if (p != 0) register_access(p, 1'b1, R_ERR_SEV, 32'h0000_691A);
      read_register(p, R_LOG_CTL, count_before);
      severity = bridges[p].severity[11:10];
      message = (severity == 0) ? QPS_MSG_ERR_COR :
          (severity == 1) ? QPS_MSG_ERR_NONFATAL : QPS_MSG_ERR_FATAL;

      ingress_event[p] <= EV_POISONED;
      repeat (30) begin
        quiet_cycle();
        if (status_event[p][parity_bit]) parity_seen++;
        if (error_detected[p][(severity > 2) ? 2 : severity]) detected_seen++;
        if (msg_req.valid && msg_req_ready_q && msg_req.port == QPS_PORT_W'(p)) begin
          if (msg_req.kind == message) messages_seen++;
          else other_messages++;
        end
      end
      check(parity_seen == 1, $sformatf(
            "consumed poisoned message on port %0d: Detected Parity Error %0d times", p,
            parity_seen));
      check(detected_seen == 1, $sformatf(
            "consumed poisoned message on port %0d: Device Status of severity %0d %0d times", p,
            severity, detected_seen));
      check(messages_seen == 1 && other_messages == 0, $sformatf(
            "consumed poisoned message on port %0d: %0d %s and %0d other messages", p,
            messages_seen, message.name(), other_messages));

      // Check that no record reached the log or its counters, cleared by the last case
      read_register(p, R_LOG_CTL, count_after);
      check(count_after == count_before, $sformatf(
            "consumed poisoned message on port %0d: log count went from %0d to %0d", p,
            count_before, count_after));
      for (int unsigned r = 0; r < QPS_REASONS; r++) begin
        read_register(p, R_REASON0 + 10'(r), records);
        check(records == 0, $sformatf(
              "consumed poisoned message on port %0d: %0d records of reason %0d", p, records, r));
      end
      expected = '{default: '0};
      expected[p] = 8'h20;
      read_and_clear_errors($sformatf("consumed poisoned message on port %0d", p), expected);
      if (p != 0) register_access(p, 1'b1, R_ERR_SEV, 32'h0000_651A);
    end
  endtask

  // Release a contained port and wait for it to open again on a new link
  task automatic release_and_reopen(int unsigned port);
    int unsigned waited = 0;
    register_access(port, 1'b1, R_CTN_STS, 32'h1);
    quiet_cycle();
    while (!port_open[port] && waited < 200) begin
      quiet_cycle();
      waited++;
    end
    check(port_open[port], $sformatf("port %0d did not reopen after its release", port));
  endtask

  // Receive triggers of one port that end in one cycle latch together in the next cycle, from
  // their events, while the ingress holds the second record for a cycle
  typedef struct {
    string         name;
    logic [31:0]   control;
    qps_rx_event_t rx_event;
    qps_reason_e   first;
    logic [7:0]    first_byte0;
    qps_reason_e   second;
    logic [7:0]    second_byte0;
    logic [4:0]    trigger;
    logic [7:0]    kinds;
  } trigger_case_t;

  task automatic trigger_pair_cases();
    trigger_case_t cases[$];
    logic [7:0] expected[NPORTS];
    begin_group("receive triggers that end in one cycle");

    // Trigger bits in the order of QPS_CTN_CTL: surprise, poisoned, overflow, malformed, stall
    cases.push_back('{"malformed and overflow", 32'h21F, '{overflow: 1'b1, malformed: 1'b1,
                      default: 1'b0}, QPS_RSN_MALFORMED, 8'h60, QPS_RSN_OVERFLOW, 8'h20,
                      5'b01100, 8'h03});
    cases.push_back('{"truncated and armed poisoned write", 32'h31F, '{poisoned: 1'b1,
                      poison_drop: 1'b1, malformed: 1'b1, default: 1'b0}, QPS_RSN_TRUNCATED,
                      8'h40, QPS_RSN_POISONED, 8'h60, 5'b01010, 8'h21});
    cases.push_back('{"overflow behind a held record", 32'h21F, EV_OVERFLOW, QPS_RSN_UNSUPPORTED,
                      8'h20, QPS_RSN_OVERFLOW, 8'h60, 5'b00100, 8'h06});

    for (int unsigned k = 1; k < NPORTS; k++) begin
      foreach (cases[c]) begin
        logic [31:0] value;
        register_access(k, 1'b1, R_CTN_CTL, cases[c].control);
        quiet_cycles(3);
        check(port_open[k] && !contain_drop[k], $sformatf("%s on port %0d: port not open",
                                                          cases[c].name, k));

        // Send the first record with the events and the second a cycle later
        ingress_event[k] <= cases[c].rx_event;
        ingress_log[k] <= '{valid: 1'b1, port: QPS_PORT_W'(k), reason: cases[c].first,
                            hdr: header(cases[c].first_byte0, 1'b0), default: '0};
        quiet_cycle();
        check(!contain_drop[k], $sformatf("%s on port %0d: contained before its trigger",
                                          cases[c].name, k));
        ingress_log[k] <= '{valid: 1'b1, port: QPS_PORT_W'(k), reason: cases[c].second,
                            hdr: header(cases[c].second_byte0, cases[c].rx_event.poisoned),
                            default: '0};
        quiet_cycle();
        check(contain_drop[k], $sformatf(
              "%s on port %0d: not contained in the cycle after the events", cases[c].name, k));

        // Read TRIGGER with CONTAINED and CLOSED, leaving HOLDING out
        read_register(k, R_CTN_STS, value);
        check((value & ~32'h200) == (32'h101 | {26'b0, cases[c].trigger, 1'b0}), $sformatf(
              "%s on port %0d: QPS_CTN_STS %h, expected TRIGGER %b", cases[c].name, k, value,
              cases[c].trigger));
        release_and_reopen(k);
        expected = '{default: '0};
        expected[k] = cases[c].kinds;
        read_and_clear_errors($sformatf("%s on port %0d", cases[c].name, k), expected);
      end
    end
    for (int unsigned k = 1; k < NPORTS; k++) register_access(k, 1'b1, R_CTN_CTL, 32'h200);
    quiet_cycles(4);
  endtask

  // Directed cases on the model, after a reset
  task automatic directed_cases();
    int unsigned waited;
    logic [7:0] expected[NPORTS];
    begin_group("directed error cases");
    rst_n <= 1'b0;
    clear_inputs();
    repeat (3) @(negedge clk);
    reset_model();
    prev_link0 = 1'b0;
    rst_n <= 1'b1;
    quiet_cycle();

    // Bring every link up
    waited = 0;
    while (port_open != '1 && waited < 100) begin
      quiet_cycle();
      waited++;
    end
    check(port_open == '1, $sformatf("ports %b not open for the directed cases", port_open));
    expected = '{default: '0};
    read_and_clear_errors("links up after reset", expected);

    answer_bridge_cases();
    poisoned_drop_cases();
    consumed_poison_cases();
    trigger_pair_cases();
    quiet_cycles(MSG_BOUND);
    for (int unsigned p = 0; p < NPORTS; p++)
      for (int unsigned k = 0; k < KINDS; k++)
        check(!bridges[p].pending[k], $sformatf("message of port %0d kind %0d still owed", p, k));
  endtask

  // Run the traffic
  initial run();

  task automatic run();
    int unsigned phase_reset;
    done = 1'b0;

    // Give the asynchronous reset a falling edge whatever the random initial state
    rst_n = 1'b1;
    rst_n_q = 1'b1;
    #1;
    rst_n = 1'b0;
    @(negedge clk);
    void'($urandom(seed * 2 + (NPORTS == 5 ? 0 : 1)));
    done = 1'b0;
    passed = 0;
    failed = 0;
    shown = 0;
    containments = 0;
    releases = 0;
    surprises = 0;
    surprises_at_close = 0;
    stalls_after_fall = 0;
    stalls_when_contained = 0;
    messages = 0;
    full_seen = 0;
    status_events = 0;
    poisoned_events = 0;
    poisoned_unrecorded = 0;
    paired_triggers = 0;
    late_records = 0;
    egress_aborts = '{0, 0};
    prev_link0 = 1'b0;
    cycle = 0;
    rst_n = 1'b0;
    clear_inputs();
    reset_model();
    repeat (4) @(negedge clk);
    rst_n <= 1'b1;
    phase_reset = CYCLES / 2 + $urandom_range(0, 100);
    $display("[%s] traffic for %0d cycles", NAME, CYCLES);

    while (cycle < CYCLES + 2000) begin
      @(negedge clk);
      cycle++;

      // Reset in the middle of traffic
      if (cycle == phase_reset) begin
        $display("[%s %0d] reset in mid-traffic", NAME, cycle);
        rst_n <= 1'b0;
        clear_inputs();
        continue;
      end
      if (cycle > phase_reset && cycle < phase_reset + 3) continue;
      if (cycle == phase_reset + 3) begin
        reset_model();
        prev_link0 = 1'b0;
        rst_n <= 1'b1;
        drive_next(1'b0);
        continue;
      end

      model_cycle();
      drive_next(cycle >= CYCLES);
    end

    for (int unsigned p = 0; p < NPORTS; p++)
      for (int unsigned k = 0; k < KINDS; k++)
        check(!bridges[p].pending[k], $sformatf("message of port %0d kind %0d still owed", p, k));
    check(status_events > 100, $sformatf("only %0d status events", status_events));
    check(egress_aborts[0] > 0 && egress_aborts[1] > 0, $sformatf(
          "egress CA answers: %0d with the requester on the secondary side, %0d on the primary side",
          egress_aborts[0], egress_aborts[1]));
    check(containments > 20 && releases > 5 && surprises > 0 && messages > 20 && full_seen > 0,
          $sformatf(
          "too little activity: %0d containments, %0d releases, %0d surprises, %0d messages",
          containments,
          releases,
          surprises,
          messages
          ));
    check(surprises_at_close > 0 && stalls_after_fall > 0 && stalls_when_contained > 0, $sformatf(
          "%0d surprise link-downs at a containment latch, %0d stalls after a link-down, %0d stalls of a contained port",
          surprises_at_close, stalls_after_fall, stalls_when_contained));
    $display("[%s] %0d containments, %0d releases, %0d surprise link-downs, %0d messages", NAME,
             containments, releases, surprises, messages);
    $display("[%s] %0d surprise link-downs at a containment latch, %0d stalls after a link-down, %0d stalls of a contained port",
             NAME, surprises_at_close, stalls_after_fall, stalls_when_contained);
    check(poisoned_unrecorded > 0 && paired_triggers > 0 && late_records > 0, $sformatf(
          "%0d poisoned TLPs without a record, %0d trigger pairs in one cycle, %0d held records",
          poisoned_unrecorded, paired_triggers, late_records));
    $display("[%s] %0d poisoned events, %0d of them without a record", NAME, poisoned_events,
             poisoned_unrecorded);
    $display("[%s] %0d trigger pairs in one cycle, %0d records held behind their cycle", NAME,
             paired_triggers, late_records);
    directed_cases();
    held_message_case();
    done = 1'b1;
  endtask

endmodule
