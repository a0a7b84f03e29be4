// Containment state and error log of one port

module qps_contain_port
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 1,
    parameter int unsigned RECORDS = 2,
    localparam int unsigned KINDS = 8,
    localparam int unsigned TRIGGERS = 5
) (
    input logic clk,
    input logic rst_n,
    input logic switch_reset,

    // Records for this log, one cycle after they were produced
    input logic        [   RECORDS-1:0] rec_valid,
    input qps_reason_e                  rec_reason[RECORDS],
    input logic        [QPS_PORT_W-1:0] rec_source[RECORDS],
    input logic        [          31:0] rec_dw    [RECORDS][4],
    input logic        [     KINDS-1:0] error_set,

    // Receive trigger events of this cycle
    input logic event_poison,
    input logic event_overflow,
    input logic event_malformed,

    // Link state and controls
    input logic       link_up,
    input logic       fc_limit_valid,
    input logic       secondary_reset,
    input logic       link_disable_req,
    input logic       hot_reset_req,
    input logic       ingress_quiescent,
    input logic       egress_drained,
    input logic       egress_stalled,
    input logic [4:0] report_enable,

    // Register access
    input  logic        reg_write,
    input  logic [ 9:0] reg_dw,
    input  logic [ 3:0] reg_byte_enable,
    input  logic [31:0] reg_data,
    output logic [31:0] reg_value,

    // Port state
    output logic port_open,
    output logic contain_drop,
    output logic fc_enable,
    output logic link_disable,
    output logic hot_reset,
    output logic link_fall,

    // Error reporting
    output logic [  KINDS-1:0] msg_new,
    output logic [2*KINDS-1:0] severity,
    output logic [        3:0] error_detected,
    output logic               poison_drop,
    output logic               overflow_close,
    output logic               malformed_close
);

  localparam bit DOWN = PORT != 0;
  localparam int unsigned DEPTH = CFG.log_depth;
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned RANK_W = $clog2(RECORDS + 1);
  localparam int unsigned SETTLE_MAX = 3;

  // Register dword indices
  localparam logic [9:0] REG_CTN_CTL = 10'h042;
  localparam logic [9:0] REG_CTN_STS = 10'h043;
  localparam logic [9:0] REG_ERR_STS = 10'h044;
  localparam logic [9:0] REG_ERR_MASK = 10'h045;
  localparam logic [9:0] REG_ERR_SEV = 10'h046;
  localparam logic [9:0] REG_LOG_CTL = 10'h047;
  localparam logic [9:0] REG_LOG_INFO = 10'h048;
  localparam logic [9:0] REG_LOG_HDR0 = 10'h049;
  localparam logic [9:0] REG_FULL_DROPS = 10'h04D;
  localparam logic [9:0] REG_REASON_COUNT0 = 10'h058;

  // QPS_CTN_CTL fields
  localparam int unsigned CTL_POISON_ARM = 8;
  localparam logic [31:0] CTL_WRITABLE = DOWN ? 32'h0000_071F : 32'h0;
  localparam logic [31:0] CTL_RESET = DOWN ? 32'h0000_021F : 32'h0;
  localparam logic [15:0] SEV_RESET = 16'h651A;

  // Error kinds
  localparam int unsigned KIND_UNSUPPORTED = 2;
  localparam int unsigned KIND_UNEXPECTED_CPL = 3;
  localparam int unsigned KIND_ACCESS = 4;
  localparam int unsigned KIND_SURPRISE_DOWN = 6;
  localparam int unsigned KIND_STALL = 7;

  // Reporting enables
  localparam int unsigned EN_COR = 0;
  localparam int unsigned EN_NONFATAL = 1;
  localparam int unsigned EN_FATAL = 2;
  localparam int unsigned EN_UR = 3;
  localparam int unsigned EN_SERR = 4;

  typedef struct packed {
    qps_reason_e           reason;
    logic [QPS_PORT_W-1:0] source;
    logic [3:0][31:0]      dw;
  } log_slot_t;

  function automatic logic [31:0] byte_mask(logic [3:0] byte_enable);
    return {{8{byte_enable[3]}}, {8{byte_enable[2]}}, {8{byte_enable[1]}}, {8{byte_enable[0]}}};
  endfunction

  function automatic logic [31:0] saturating_add(logic [31:0] value, logic [RANK_W-1:0] amount);
    logic [32:0] sum = {1'b0, value} + 33'(amount);
    return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  // Register writes
  logic      [        31:0] write_mask;
  logic                     write_ctl;
  logic                     write_sts;
  logic                     write_err_sts;
  logic                     write_err_mask;
  logic                     write_err_sev;
  logic                     write_log_ctl;

  // Containment state
  logic      [        31:0] control;
  logic                     link_up_q;
  logic                     link_rise;
  logic                     link_clean;
  logic                     controls_quiet;
  logic                     surprise;
  logic                     stalled_q;
  logic                     stall_rise;
  logic      [TRIGGERS-1:0] trigger_now;
  logic      [TRIGGERS-1:0] trigger_field;
  logic                     release_port;
  logic                     latch;
  logic                     contained;
  logic                     contained_next;
  logic                     holding;
  logic                     holding_next;
  logic                     close_event;
  logic                     link_gone;
  logic      [         1:0] settle;
  logic                     disable_hold;
  logic                     disable_hold_next;

  // Error status
  logic                     surprise_q;
  logic                     stall_q;
  logic      [   KINDS-1:0] status;
  logic      [   KINDS-1:0] mask;
  logic      [        15:0] severity_field;
  logic      [   KINDS-1:0] kind_set;
  logic      [   KINDS-1:0] status_cleared;
  logic      [   KINDS-1:0] newly_set;
  logic      [   KINDS-1:0] allowed;

  // Log
  log_slot_t                slots             [      DEPTH];
  logic      [   PTR_W-1:0] head;
  logic      [ COUNT_W-1:0] count;
  logic                     pop;
  logic                     clear;
  logic      [ COUNT_W-1:0] space;
  logic      [  RANK_W-1:0] rank              [    RECORDS];
  logic      [  RANK_W-1:0] total;
  logic      [  RANK_W-1:0] accepted;
  logic      [   PTR_W-1:0] tail;
  log_slot_t                ranked            [      DEPTH];
  logic      [   DEPTH-1:0] ranked_valid;
  logic      [        31:0] full_drops;
  logic      [        31:0] reason_count      [QPS_REASONS];
  logic      [  RANK_W-1:0] reason_add        [QPS_REASONS];
  log_slot_t                head_slot;

  // Decode register writes
  assign write_mask = byte_mask(reg_byte_enable);
  assign write_ctl = reg_write && reg_dw == REG_CTN_CTL;
  assign write_sts = reg_write && reg_dw == REG_CTN_STS;
  assign write_err_sts = reg_write && reg_dw == REG_ERR_STS;
  assign write_err_mask = reg_write && reg_dw == REG_ERR_MASK;
  assign write_err_sev = reg_write && reg_dw == REG_ERR_SEV;
  assign write_log_ctl = reg_write && reg_dw == REG_LOG_CTL;

  // Hold the containment controls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) control <= CTL_RESET;
    else if (switch_reset) control <= CTL_RESET;
    else if (write_ctl)
      control <= (control & ~(write_mask & CTL_WRITABLE)) | (reg_data & write_mask & CTL_WRITABLE);
  end

  // Qualify link-downs as surprises. Judge the controls over the cycles in which the link was
  // up only, so that a containment latched in the cycle the link falls does not hide it.
  assign link_rise = link_up && !link_up_q;
  assign link_fall = !link_up && link_up_q;
  assign controls_quiet = fc_enable && !link_disable && !hot_reset && !link_disable_req &&
      !secondary_reset;
  assign surprise = DOWN && link_fall && link_clean;

  // Take a stall only if the link was still up and the port still open in the cycle the timer
  // reached its limit, because the egress sees both one cycle late. The timer stops when the
  // port closes, so a stall of a contained port is only that late count.
  assign stall_rise = DOWN && egress_stalled && !stalled_q && link_up_q && !contained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q  <= 1'b0;
      link_clean <= 1'b0;
      stalled_q  <= 1'b0;
    end else begin
      link_up_q <= link_up;
      stalled_q <= egress_stalled;
      if (link_rise) link_clean <= controls_quiet;
      else if (link_up) link_clean <= link_clean && controls_quiet;
      else link_clean <= 1'b0;
    end
  end

  // Collect the enabled triggers
  always_comb begin
    trigger_now = '0;
    if (DOWN && !switch_reset) begin
      trigger_now[0] = surprise && control[0];
      trigger_now[1] = event_poison && control[1] && control[CTL_POISON_ARM];
      trigger_now[2] = event_overflow && control[2];
      trigger_now[3] = event_malformed && control[3];
      trigger_now[4] = stall_rise && control[4];
    end
  end

  // Latch containment, a trigger in the release cycle wins
  assign release_port = write_sts && reg_byte_enable[0] && reg_data[0] && contained;
  assign latch = (trigger_now != '0) && (!contained || release_port);
  assign contained_next = !switch_reset && (latch || (contained && !release_port));

  // Wait for the port to hand back everything of its last link. The link and the partner's
  // credits must also have been seen down since the close, so that no credit of the old link
  // is counted against the new one.
  assign close_event = link_fall || latch || release_port || switch_reset;
  assign holding_next = close_event ||
      (holding && !(settle == 2'(SETTLE_MAX) && link_gone && ingress_quiescent && egress_drained));
  assign disable_hold_next = !switch_reset &&
      (latch || (disable_hold && (contained_next || holding_next)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      contained <= 1'b0;
      trigger_field <= '0;
      holding <= 1'b1;
      settle <= '0;
      disable_hold <= 1'b0;
      link_gone <= 1'b0;
    end else begin
      contained <= contained_next;
      if (switch_reset) trigger_field <= '0;
      else if (latch) trigger_field <= trigger_now;
      else if (release_port) trigger_field <= '0;
      holding <= holding_next;
      if (close_event) settle <= '0;
      else if (settle != 2'(SETTLE_MAX)) settle <= settle + 1'b1;
      disable_hold <= disable_hold_next;
      if (link_fall || latch || switch_reset) link_gone <= 1'b0;
      else if (!link_up && !fc_limit_valid) link_gone <= 1'b1;
    end
  end

  // Drive the port state. The port opens in the cycle after link_up rises, whatever is queued
  // toward it, because every token queued while it was closed is stale and never reaches the link.
  assign port_open = link_up_q && !holding && !contained && !disable_hold && !switch_reset;
  assign contain_drop = contained;
  assign fc_enable = !holding && !contained && !disable_hold && !switch_reset;
  assign link_disable = DOWN && (link_disable_req || contained || disable_hold);
  assign hot_reset = DOWN && (secondary_reset || hot_reset_req);
  assign poison_drop = control[1] && control[CTL_POISON_ARM];
  assign overflow_close = DOWN && control[2];
  assign malformed_close = DOWN && control[3];

  // Align link events with the records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      surprise_q <= 1'b0;
      stall_q <= 1'b0;
    end else begin
      surprise_q <= surprise;
      stall_q <= stall_rise;
    end
  end

  // Map records to error kinds. MALFORMED, OVERFLOW and POISONED come with error_set from the
  // receive events instead.
  always_comb begin
    kind_set = error_set;
    kind_set[KIND_SURPRISE_DOWN] = DOWN && (error_set[KIND_SURPRISE_DOWN] || surprise_q);
    kind_set[KIND_STALL] = DOWN && (error_set[KIND_STALL] || stall_q);
    for (int unsigned i = 0; i < RECORDS; i++) begin
      if (rec_valid[i]) begin
        case (rec_reason[i])
          QPS_RSN_UNSUPPORTED: kind_set[KIND_UNSUPPORTED] = 1'b1;
          QPS_RSN_UNEXPECTED_CPL: kind_set[KIND_UNEXPECTED_CPL] = 1'b1;
          QPS_RSN_ACCESS: kind_set[KIND_ACCESS] = 1'b1;
          default: ;
        endcase
      end
    end
  end

  // Find the kinds whose message is due
  assign status_cleared = write_err_sts ? status & ~(reg_data[KINDS-1:0] & write_mask[KINDS-1:0])
                                        : status;
  assign newly_set = kind_set & ~status_cleared;

  always_comb begin
    error_detected = '0;
    for (int unsigned k = 0; k < KINDS; k++) begin
      case (severity_field[2*k+:2])
        2'd0: allowed[k] = report_enable[EN_COR];
        2'd1: allowed[k] = report_enable[EN_NONFATAL] || report_enable[EN_SERR];
        default: allowed[k] = report_enable[EN_FATAL] || report_enable[EN_SERR];
      endcase
      if (k == KIND_UNSUPPORTED) allowed[k] = allowed[k] && report_enable[EN_UR];
      if (kind_set[k]) begin
        case (severity_field[2*k+:2])
          2'd0: error_detected[0] = 1'b1;
          2'd1: error_detected[1] = 1'b1;
          default: error_detected[2] = 1'b1;
        endcase
      end
    end
    error_detected[3] = kind_set[KIND_UNSUPPORTED];
  end

  assign msg_new  = newly_set & ~mask & allowed;
  assign severity = severity_field;

  // Update the sticky error registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
      mask <= '0;
      severity_field <= SEV_RESET;
    end else begin
      status <= status_cleared | kind_set;
      if (write_err_mask)
        mask <= (mask & ~write_mask[KINDS-1:0]) | (reg_data[KINDS-1:0] & write_mask[KINDS-1:0]);
      if (write_err_sev)
        severity_field <= (severity_field & ~write_mask[15:0]) | (reg_data[15:0] & write_mask[15:0]);
    end
  end

  // Rank the records of this cycle
  always_comb begin
    logic [RANK_W-1:0] running;
    running = '0;
    for (int unsigned i = 0; i < RECORDS; i++) begin
      rank[i] = running;
      running = running + RANK_W'(rec_valid[i]);
    end
    total = running;
  end

  // Pop first, so a record that meets a POP on a full FIFO is stored
  assign pop = write_log_ctl && reg_byte_enable[1] && reg_data[8] && count != '0;
  assign clear = write_log_ctl && reg_byte_enable[1] && reg_data[9];
  assign space = COUNT_W'(DEPTH) - count + COUNT_W'(pop);
  assign accepted = (total > RANK_W'(space)) ? RANK_W'(space) : total;

  always_comb begin
    logic [PTR_W:0] position;
    position = {1'b0, head} + (PTR_W + 1)'(count);
    if (position >= (PTR_W + 1)'(DEPTH)) position = position - (PTR_W + 1)'(DEPTH);
    tail = position[PTR_W-1:0];
  end

  // Pick the record of each rank
  always_comb begin
    for (int unsigned r = 0; r < DEPTH; r++) begin
      ranked[r] = '0;
      ranked_valid[r] = 1'b0;
      for (int unsigned i = 0; i < RECORDS; i++) begin
        if (rec_valid[i] && rank[i] == RANK_W'(r)) begin
          ranked[r].reason = rec_reason[i];
          ranked[r].source = rec_source[i];
          for (int unsigned d = 0; d < 4; d++) ranked[r].dw[d] = rec_dw[i][d];
        end
      end
      ranked_valid[r] = RANK_W'(r) < accepted;
    end
  end

  // Store accepted records behind the tail
  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < DEPTH; r++) begin
      logic [PTR_W:0] position;
      position = {1'b0, tail} + (PTR_W + 1)'(r);
      if (position >= (PTR_W + 1)'(DEPTH)) position = position - (PTR_W + 1)'(DEPTH);
      if (ranked_valid[r]) slots[position[PTR_W-1:0]] <= ranked[r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= '0;
      count <= '0;
    end else begin
      if (pop) head <= (head == PTR_W'(DEPTH - 1)) ? '0 : head + 1'b1;
      count <= count - COUNT_W'(pop) + COUNT_W'(accepted);
    end
  end

  // Count records per reason and those that found the FIFO full
  always_comb begin
    for (int unsigned r = 0; r < QPS_REASONS; r++) begin
      reason_add[r] = '0;
      for (int unsigned i = 0; i < RECORDS; i++) begin
        if (rec_valid[i] && rec_reason[i] == qps_reason_e'(r)) reason_add[r] = reason_add[r] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_drops <= '0;
      for (int unsigned r = 0; r < QPS_REASONS; r++) reason_count[r] <= '0;
    end else begin
      full_drops <= saturating_add(clear ? '0 : full_drops, total - accepted);
      for (int unsigned r = 0; r < QPS_REASONS; r++)
      reason_count[r] <= saturating_add(clear ? '0 : reason_count[r], reason_add[r]);
    end
  end

  // Read the addressed register
  assign head_slot = slots[head];

  always_comb begin
    reg_value = '0;
    case (reg_dw)
      REG_CTN_CTL: reg_value = control;
      REG_CTN_STS:
      if (DOWN) begin
        reg_value[0]   = contained;
        reg_value[5:1] = trigger_field;
        reg_value[8]   = !port_open;
        reg_value[9]   = holding && !(ingress_quiescent && egress_drained);
      end
      REG_ERR_STS: reg_value[KINDS-1:0] = status;
      REG_ERR_MASK: reg_value[KINDS-1:0] = mask;
      REG_ERR_SEV: reg_value[15:0] = severity_field;
      REG_LOG_CTL: reg_value[2:0] = 3'(count);
      REG_LOG_INFO:
      if (count != '0) begin
        reg_value[0] = 1'b1;
        reg_value[7:4] = head_slot.reason;
        reg_value[10:8] = head_slot.source;
      end
      REG_FULL_DROPS: reg_value = full_drops;
      default: begin
        for (int unsigned d = 0; d < 4; d++) begin
          if (reg_dw == REG_LOG_HDR0 + 10'(d) && count != '0) reg_value = head_slot.dw[d];
        end
        for (int unsigned r = 0; r < QPS_REASONS; r++) begin
          if (reg_dw == REG_REASON_COUNT0 + 10'(r)) reg_value = reason_count[r];
        end
      end
    endcase
  end

`ifndef SYNTHESIS
  // Count the cycles a port that holds nothing of its last link waits to reopen
  localparam int unsigned REOPEN_LAG = SETTLE_MAX + 1;
  logic [2:0] reopen_wait;
  logic       open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= 1'b0;
    else open_q <= port_open;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reopen_wait <= '0;
    else if (!fc_enable && !contained && !switch_reset && link_gone && ingress_quiescent &&
             egress_drained)
      reopen_wait <= (reopen_wait == '1) ? reopen_wait : reopen_wait + 1'b1;
    else reopen_wait <= '0;
  end

  assert property (@(posedge clk) disable iff (!rst_n) reopen_wait <= 3'(REOPEN_LAG))
  else $error("qps_contain_port %0d: port holds nothing but stays closed", PORT);

  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("qps_contain_port %0d: log FIFO holds more than its depth", PORT);

  assert property (@(posedge clk) disable iff (!rst_n) DOWN || !contained)
  else $error("qps_contain_port %0d: upstream port contained", PORT);

  assert property (@(posedge clk) disable iff (!rst_n) contained |-> !port_open && !fc_enable)
  else $error("qps_contain_port %0d: contained port open", PORT);

  assert property (@(posedge clk) disable iff (!rst_n) contained |-> link_disable)
  else $error("qps_contain_port %0d: contained port without link_disable", PORT);

  assert property (@(posedge clk) disable iff (!rst_n) port_open |-> fc_enable && link_up_q)
  else $error("qps_contain_port %0d: open port without link", PORT);

  assert property (@(posedge clk) disable iff (!rst_n) port_open && !open_q |-> !$past(link_up_q))
  else $error("qps_contain_port %0d: opened other than in the cycle after link-up", PORT);

  assert property (@(posedge clk) disable iff (!rst_n) fc_enable && !$past(
      fc_enable
  ) |-> $past(
      ingress_quiescent && egress_drained
  ))
  else $error("qps_contain_port %0d: reopened while holding TLPs", PORT);

  assert property (@(posedge clk) disable iff (!rst_n) fc_enable && !$past(
      fc_enable
  ) |-> $past(
      link_gone
  ))
  else $error("qps_contain_port %0d: reopened before the old link was seen down", PORT);

  for (genvar t = 1; t < 4; t++) begin : g_receive_trigger_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        trigger_now[t] && !contained |=> contained && trigger_field[t])
    else $error("qps_contain_port %0d: receive trigger %0d did not latch", PORT, t);
  end

  assert property (@(posedge clk) disable iff (!rst_n) accepted <= total)
  else $error("qps_contain_port %0d: more records stored than received", PORT);
`endif

endmodule
