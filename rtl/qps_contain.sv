// Containment and error logging

module qps_contain
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter type log_rec_t = qps_log_rec_t,
    parameter type rx_event_t = qps_rx_event_t,
    parameter type reg_req_t = qps_reg_req_t,
    parameter type msg_req_t = qps_msg_req_t,
    parameter type gen_req_t = qps_gen_req_t,
    localparam int unsigned NPORTS = qps_num_ports(CFG)
) (
    input logic clk,
    input logic rst_n,

    // Drop and error records of every ingress and egress
    input log_rec_t ingress_log[NPORTS],
    input log_rec_t egress_log [NPORTS],

    // Receive events of every ingress
    input rx_event_t ingress_event[NPORTS],

    // Register access from the configuration unit
    input  reg_req_t        reg_req,
    output logic     [31:0] reg_rdata,

    // Link state and controls
    input logic [NPORTS-1:0] link_up,
    input logic [NPORTS-1:0] fc_limit_valid,
    input logic [NPORTS-1:0] secondary_reset,
    input logic [NPORTS-1:0] link_disable_req,
    input logic [NPORTS-1:0] ingress_quiescent,
    input logic [NPORTS-1:0] egress_drained,
    input logic [NPORTS-1:0] egress_stalled,

    // Port state
    output logic [NPORTS-1:0] port_open,
    output logic [NPORTS-1:0] contain_drop,
    output logic [NPORTS-1:0] fc_enable,
    output logic [NPORTS-1:0] link_disable,
    output logic [NPORTS-1:0] hot_reset,

    // Error messages
    output msg_req_t msg_req,
    input  logic     msg_req_ready,

    // Requests that routing answered with UR or CA, and error messages from devices
    input gen_req_t          answer_req   [NPORTS],
    input logic [NPORTS-1:0] system_error_rx,

    // Answers of each egress to requests toward its closed port
    input gen_req_t egress_answer      [NPORTS],
    input logic     egress_answer_ready[NPORTS],

    // Error reporting with the configuration unit
    input  logic [NPORTS-1:0][           4:0]    report_enable,
    output logic [NPORTS-1:0][QPS_STATUS_EVENTS-1:0] status_event,

    // Receive triggers enabled on each port
    output logic [NPORTS-1:0] poison_drop,
    output logic [NPORTS-1:0] overflow_close,
    output logic [NPORTS-1:0] malformed_close,

    // Hot reset of the switch after an upstream link-down, and of the bridges until link-up
    output logic switch_reset,
    output logic bridge_reset
);

  localparam int unsigned RECORDS = 2 * NPORTS;
  localparam int unsigned KINDS = 8;
  localparam int unsigned KIND_W = $clog2(KINDS);
  localparam int unsigned SWITCH_RESET_CYCLES = 8;
  localparam int unsigned SWITCH_RESET_W = $clog2(SWITCH_RESET_CYCLES + 1);

  // One record as the logs see it
  typedef struct packed {
    logic                  valid;
    logic [QPS_PORT_W-1:0] log_port;
    logic [QPS_PORT_W-1:0] source;
    qps_reason_e           reason;
    logic [3:0][31:0]      dw;
  } record_t;

  record_t                                         raw                  [RECORDS];
  logic          [       RECORDS-1:0]              held_valid;
  record_t                                         held                 [RECORDS];
  // Only the upstream link-down matters at this level
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [        NPORTS-1:0]              link_fall;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [              31:0]              port_value           [ NPORTS];
  logic          [        NPORTS-1:0][  KINDS-1:0] msg_new;
  logic          [        NPORTS-1:0][2*KINDS-1:0] severity;
  logic          [        NPORTS-1:0][  KINDS-1:0] error_set;
  logic          [        NPORTS-1:0][  KINDS-1:0] error_set_q;
  logic          [        NPORTS-1:0][        3:0] error_detected;
  logic          [        NPORTS-1:0]              system_error_sent;
  logic          [        NPORTS-1:0][QPS_STATUS_EVENTS-1:0] status_set;
  logic          [        NPORTS-1:0][QPS_STATUS_EVENTS-1:0] status_set_q;

  // Messages
  logic          [        NPORTS-1:0][  KINDS-1:0] pending;
  logic          [        NPORTS-1:0][  KINDS-1:0] pending_clear;
  logic          [        NPORTS-1:0]              port_pending;
  logic          [        NPORTS-1:0]              port_grant;
  logic                                            msg_load;
  logic          [    QPS_PORT_W-1:0]              load_port;
  logic          [        KIND_W-1:0]              load_kind;
  logic          [               1:0]              load_severity;
  logic                                            msg_valid;
  qps_msg_kind_e                                   msg_kind;
  logic          [    QPS_PORT_W-1:0]              msg_port;

  // Switch reset
  logic          [SWITCH_RESET_W-1:0]              switch_reset_count;
  logic                                            upstream_hold;
  logic                                            downstream_hot_reset;

  // Route each record to its log
  for (genvar p = 0; p < NPORTS; p++) begin : g_raw
    always_comb begin
      raw[p].valid = ingress_log[p].valid;
      raw[p].log_port = (ingress_log[p].reason == QPS_RSN_PORT_CLOSED
          && ingress_log[p].closed_valid) ? ingress_log[p].closed_port : ingress_log[p].port;
      raw[p].source = ingress_log[p].port;
      raw[p].reason = ingress_log[p].reason;
      for (int unsigned d = 0; d < 4; d++) raw[p].dw[d] = qps_hdr_dw(ingress_log[p].hdr, d);
      if (!qps_hdr_is_4dw(ingress_log[p].hdr)) raw[p].dw[3] = '0;

      // A closed-port discard goes to the log of the closed egress
      raw[NPORTS+p].valid = egress_log[p].valid;
      raw[NPORTS+p].log_port = (egress_log[p].reason == QPS_RSN_PORT_CLOSED) ?
          QPS_PORT_W'(p) : egress_log[p].port;
      raw[NPORTS+p].source = egress_log[p].port;
      raw[NPORTS+p].reason = egress_log[p].reason;
      for (int unsigned d = 0; d < 4; d++) raw[NPORTS+p].dw[d] = qps_hdr_dw(egress_log[p].hdr, d);
      if (!qps_hdr_is_4dw(egress_log[p].hdr)) raw[NPORTS+p].dw[3] = '0;
    end
  end

  // Error kinds set from outside the logs
  localparam int unsigned KIND_MALFORMED = 0;
  localparam int unsigned KIND_OVERFLOW = 1;
  localparam int unsigned KIND_UNSUPPORTED = 2;
  localparam int unsigned KIND_ACCESS = 4;
  localparam int unsigned KIND_POISONED = 5;

  // Set error kinds of answers and receive events in the bridge of the receiving port. Take
  // MALFORMED, OVERFLOW and POISONED from the events, because a poisoned TLP can end without a
  // record and a record can wait a cycle behind its event.
  always_comb begin
    error_set = '0;
    for (int unsigned p = 0; p < NPORTS; p++) begin
      if (answer_req[p].valid && answer_req[p].status == QPS_CPL_UR)
        error_set[p][KIND_UNSUPPORTED] = 1'b1;
      if (answer_req[p].valid && answer_req[p].status == QPS_CPL_CA)
        error_set[p][KIND_ACCESS] = 1'b1;
      error_set[p][KIND_MALFORMED] = ingress_event[p].malformed;
      error_set[p][KIND_OVERFLOW] = ingress_event[p].overflow;
      error_set[p][KIND_POISONED] = ingress_event[p].poisoned;
    end
  end

  // Collect the Status and Secondary Status events of each bridge
  always_comb begin
    status_set = '0;

    // Signaled Target Abort on the side of the answering bridge where the requester is
    for (int unsigned p = 0; p < NPORTS; p++) begin
      if (answer_req[p].valid && answer_req[p].status == QPS_CPL_CA
          && 32'(answer_req[p].bridge) < NPORTS) begin
        if ((answer_req[p].bridge == '0) ? (p == 0) : (32'(answer_req[p].bridge) != p))
          status_set[answer_req[p].bridge][QPS_EV_TARGET_ABORT] = 1'b1;
        else status_set[answer_req[p].bridge][QPS_EV_SEC_TARGET_ABORT] = 1'b1;
      end
    end

    // Signaled Target Abort of bridge k for a CA answered toward closed port k
    for (int unsigned p = 0; p < NPORTS; p++) begin
      if (egress_answer[p].valid && egress_answer_ready[p]
          && egress_answer[p].status == QPS_CPL_CA) begin
        if ((p == 0) ? (egress_answer[p].src == '0) : (32'(egress_answer[p].src) != p))
          status_set[p][QPS_EV_TARGET_ABORT] = 1'b1;
        else status_set[p][QPS_EV_SEC_TARGET_ABORT] = 1'b1;
      end
    end

    // Received System Error for ERR_NONFATAL or ERR_FATAL from a downstream device
    for (int unsigned p = 1; p < NPORTS; p++) begin
      if (system_error_rx[p]) status_set[p][QPS_EV_SEC_SYSTEM_ERROR] = 1'b1;
    end

    // Detected Parity Error for a poisoned TLP in the bridge of its port
    for (int unsigned p = 0; p < NPORTS; p++) begin
      if (ingress_event[p].poisoned)
        status_set[p][(p == 0) ? QPS_EV_PARITY : QPS_EV_SEC_PARITY] = 1'b1;
    end
  end

  // Register records for the logs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid   <= '0;
      error_set_q  <= '0;
      status_set_q <= '0;
    end else begin
      for (int unsigned i = 0; i < RECORDS; i++) held_valid[i] <= raw[i].valid;
      error_set_q  <= error_set;
      status_set_q <= status_set;
    end
  end

  // Device Status follows the error kinds in the same cycle as QPS_ERR_STS
  always_comb begin
    status_event = status_set_q;
    for (int unsigned p = 0; p < NPORTS; p++) begin
      status_event[p][QPS_EV_UNSUPPORTED:QPS_EV_CORRECTABLE] = error_detected[p];
      status_event[p][QPS_EV_SYSTEM_ERROR] = system_error_sent[p];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < RECORDS; i++) begin
      held[i] <= raw[i];
    end
  end

  // Hot reset of the switch after an upstream link-down
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_reset_count <= '0;
      upstream_hold <= 1'b0;
    end else begin
      if (link_fall[0]) switch_reset_count <= SWITCH_RESET_W'(SWITCH_RESET_CYCLES);
      else if (switch_reset_count != '0) switch_reset_count <= switch_reset_count - 1'b1;
      if (link_fall[0]) upstream_hold <= 1'b1;
      else if (link_up[0]) upstream_hold <= 1'b0;
    end
  end

  assign switch_reset = switch_reset_count != '0;
  assign bridge_reset = switch_reset || upstream_hold;
  assign downstream_hot_reset = upstream_hold || secondary_reset[0];

  // Per-port state and logs
  for (genvar p = 0; p < NPORTS; p++) begin : g_port
    logic [RECORDS-1:0] rec_valid;
    qps_reason_e rec_reason[RECORDS];
    logic [QPS_PORT_W-1:0] rec_source[RECORDS];
    logic [31:0] rec_dw[RECORDS][4];

    always_comb begin
      for (int unsigned i = 0; i < RECORDS; i++) begin
        rec_valid[i]  = held_valid[i] && held[i].log_port == QPS_PORT_W'(unsigned'(p));
        rec_reason[i] = held[i].reason;
        rec_source[i] = held[i].source;
        for (int unsigned d = 0; d < 4; d++) rec_dw[i][d] = held[i].dw[d];
      end
    end

    qps_contain_port #(
        .CFG(CFG),
        .PORT(p),
        .RECORDS(RECORDS)
    ) u_port (
        .clk(clk),
        .rst_n(rst_n),
        .switch_reset(switch_reset),
        .rec_valid(rec_valid),
        .rec_reason(rec_reason),
        .rec_source(rec_source),
        .rec_dw(rec_dw),
        .error_set(error_set_q[p]),
        .event_poison(ingress_event[p].poison_drop),
        .event_overflow(ingress_event[p].overflow),
        .event_malformed(ingress_event[p].malformed),
        .link_up(link_up[p]),
        .fc_limit_valid(fc_limit_valid[p]),
        .secondary_reset(secondary_reset[p]),
        .link_disable_req(link_disable_req[p]),
        .hot_reset_req(downstream_hot_reset),
        .ingress_quiescent(ingress_quiescent[p]),
        .egress_drained(egress_drained[p]),
        .egress_stalled(egress_stalled[p]),
        .report_enable(report_enable[p]),
        .reg_write(reg_req.valid && reg_req.write && reg_req.port == QPS_PORT_W'(unsigned'(p))),
        .reg_dw(reg_req.reg_dw),
        .reg_byte_enable(reg_req.byte_enable),
        .reg_data(reg_req.data),
        .reg_value(port_value[p]),
        .port_open(port_open[p]),
        .contain_drop(contain_drop[p]),
        .fc_enable(fc_enable[p]),
        .link_disable(link_disable[p]),
        .hot_reset(hot_reset[p]),
        .link_fall(link_fall[p]),
        .msg_new(msg_new[p]),
        .severity(severity[p]),
        .error_detected(error_detected[p]),
        .poison_drop(poison_drop[p]),
        .overflow_close(overflow_close[p]),
        .malformed_close(malformed_close[p])
    );
  end

  // Return read data one cycle after the request, valid in that cycle only
  always_ff @(posedge clk) begin
    reg_rdata <= '0;
    for (int unsigned p = 0; p < NPORTS; p++) begin
      if (reg_req.valid && !reg_req.write && reg_req.port == QPS_PORT_W'(p))
        reg_rdata <= port_value[p];
    end
  end

  // Pick the next message, lowest kind first within a port
  always_comb begin
    for (int unsigned p = 0; p < NPORTS; p++) port_pending[p] = pending[p] != '0;
  end

  qps_rr_arb #(
      .N(NPORTS)
  ) u_msg_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(port_pending),
      .advance(msg_load),
      .grant(port_grant)
  );

  assign msg_load = !msg_valid && (port_pending != '0);

  always_comb begin
    load_port = '0;
    load_kind = '0;
    load_severity = '0;
    pending_clear = '0;
    for (int unsigned p = 0; p < NPORTS; p++) begin
      if (port_grant[p]) begin
        load_port = QPS_PORT_W'(p);
        for (int unsigned k = KINDS; k > 0; k--) begin
          if (pending[p][k-1]) load_kind = KIND_W'(k - 1);
        end
        load_severity = severity[p][2*load_kind+:2];
        if (msg_load) pending_clear[p][load_kind] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending   <= '0;
      msg_valid <= 1'b0;
      msg_kind  <= QPS_MSG_ERR_COR;
      msg_port  <= '0;
    end else begin
      pending <= (pending & ~pending_clear) | msg_new;
      if (msg_load) begin
        msg_valid <= 1'b1;
        msg_port  <= load_port;
        case (load_severity)
          2'd0: msg_kind <= QPS_MSG_ERR_COR;
          2'd1: msg_kind <= QPS_MSG_ERR_NONFATAL;
          default: msg_kind <= QPS_MSG_ERR_FATAL;
        endcase
      end else if (msg_req_ready) begin
        msg_valid <= 1'b0;
      end
    end
  end

  always_comb begin
    msg_req = '0;
    msg_req.valid = msg_valid;
    msg_req.kind = msg_kind;
    msg_req.port = msg_port;
    system_error_sent = '0;
    for (int unsigned p = 0; p < NPORTS; p++) begin
      if (msg_valid && msg_req_ready && msg_kind != QPS_MSG_ERR_COR && msg_port == QPS_PORT_W'(p))
        system_error_sent[p] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      msg_req.valid && !msg_req_ready |=> msg_req.valid && $stable(
      msg_kind
  ) && $stable(
      msg_port
  ))
  else $error("qps_contain: message changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) !contain_drop[0] && !link_disable[0])
  else $error("qps_contain: upstream port contained or disabled");

  assert property (@(posedge clk) disable iff (!rst_n) switch_reset |-> fc_enable == '0)
  else $error("qps_contain: credits enabled during a switch reset");

  // Receive events
  assert property (@(posedge clk) disable iff (!rst_n) !ingress_event[0].poison_drop)
  else $error("qps_contain: poisoned write dropped on the upstream port");

  for (genvar p = 0; p < NPORTS; p++) begin : g_event_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        ingress_event[p].poison_drop |-> ingress_event[p].poisoned)
    else $error("qps_contain: poisoned write dropped without its poisoned event");

    assert property (@(posedge clk) disable iff (!rst_n)
        ingress_event[p].poisoned |=> status_event[p][(p == 0) ? QPS_EV_PARITY : QPS_EV_SEC_PARITY])
    else $error("qps_contain: poisoned TLP without Detected Parity Error");
  end

  // Egress answers
  for (genvar p = 0; p < NPORTS; p++) begin : g_egress_answer_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        egress_answer[p].valid |-> 32'(egress_answer[p].src) != p)
    else $error("qps_contain: egress answer to a request of its own port");

    assert property (@(posedge clk) disable iff (!rst_n)
        egress_answer[p].valid && egress_answer_ready[p] && egress_answer[p].status == QPS_CPL_CA
        |=> status_event[p][QPS_EV_TARGET_ABORT] || status_event[p][QPS_EV_SEC_TARGET_ABORT])
    else $error("qps_contain: CA answer without Signaled Target Abort");
  end
`endif

endmodule
