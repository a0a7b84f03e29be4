// Ingress tail tracker

module qps_ingress_track
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter type enq_t = qps_enq_t,
    parameter type takeback_req_t = qps_takeback_req_t,
    parameter type takeback_rsp_t = qps_takeback_rsp_t,
    parameter type live_t = qps_live_t,
    parameter type line_ref_t = qps_line_ref_t,
    parameter type gen_req_t = qps_gen_req_t,
    parameter type cfg_req_t = qps_cfg_req_t,
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned READER_W = 3
) (
    input logic clk,
    input logic rst_n,

    // New stored TLP
    input logic                            push_valid,
    input logic        [  QPS_ENTRY_W-1:0] push_entry,
    input qps_class_e                      push_cls,
    input qps_target_e                     push_target,
    input logic        [QPS_MAX_PORTS-1:0] push_mask,
    input qps_token_t                      push_token,
    input logic                            push_packs,
    input logic        [   QPS_PORT_W-1:0] push_bridge,
    input logic                            push_write,
    input logic                            push_answer_ur,
    input logic        [              9:0] push_reg_dw,
    input logic        [              3:0] push_byte_enable,
    input logic        [             31:0] push_data,
    input logic        [              7:0] push_bus,
    input logic                            push_abort,

    // Tail of the newest stored TLP
    input logic                         tail_valid,
    input qps_tail_e                    tail_state,
    input logic      [QPS_LCOUNT_W-1:0] tail_lines,

    // Lines written by the buffer
    input line_ref_t line_wr_done,

    // Order queues
    output enq_t          enq,
    output takeback_req_t takeback_req,
    input  takeback_rsp_t takeback_rsp[NPORTS],
    output live_t         live,

    // Header store updates
    output logic                              readers_set,
    output logic            [QPS_ENTRY_W-1:0] readers_entry,
    output logic            [   READER_W-1:0] readers_count,
    output logic                              final_valid,
    output logic            [QPS_ENTRY_W-1:0] final_entry,
    output qps_line_entry_t                   final_data,
    output logic                              takeback_hold,
    output logic            [QPS_ENTRY_W-1:0] takeback_entry,
    output logic            [   READER_W-1:0] takeback_taken,

    // Requests answered by the switch
    output gen_req_t gen_req,
    output cfg_req_t cfg_req,

    // Status
    output logic empty
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  function automatic logic [READER_W-1:0] count_ports(logic [QPS_MAX_PORTS-1:0] mask);
    logic [READER_W-1:0] total = '0;
    for (int unsigned p = 0; p < QPS_MAX_PORTS; p++) total = total + READER_W'(mask[p]);
    return total;
  endfunction

  // Queue of stored TLPs waiting for their tail
  logic [DEPTH-1:0] used;
  logic [DEPTH-1:0] queued;
  logic [DEPTH-1:0] tail_seen;
  logic [DEPTH-1:0] packs;
  logic [QPS_ENTRY_W-1:0] entry[DEPTH];
  qps_class_e cls[DEPTH];
  qps_target_e target[DEPTH];
  logic [QPS_MAX_PORTS-1:0] mask[DEPTH];
  qps_token_t token[DEPTH];
  qps_tail_e state[DEPTH];
  logic [QPS_LCOUNT_W-1:0] expect_lines[DEPTH];
  logic [QPS_LCOUNT_W-1:0] have_lines[DEPTH];
  logic [QPS_MAX_TLP_LINES-1:0][QPS_LINE_W-1:0] lines[DEPTH];
  logic [QPS_PORT_W-1:0] bridge[DEPTH];
  logic [DEPTH-1:0] write;
  logic [DEPTH-1:0] answer_ur;
  logic [9:0] reg_dw[DEPTH];
  logic [3:0] byte_enable[DEPTH];
  logic [31:0] data[DEPTH];
  logic [7:0] bus[DEPTH];
  logic [DEPTH-1:0] abort;

  logic [PTR_W-1:0] head;
  logic [PTR_W-1:0] tail;
  logic [PTR_W-1:0] newest;
  logic wait_answer;

  // Find the TLP that the next written line belongs to
  logic [DEPTH-1:0] wants_line;
  logic line_hit;
  logic [PTR_W-1:0] line_slot;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++)
    wants_line[i] = used[i] && packs[i] && !(tail_seen[i] && have_lines[i] == expect_lines[i]);
    line_hit  = 1'b0;
    line_slot = head;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (wants_line[head+PTR_W'(i)]) begin
        line_hit  = 1'b1;
        line_slot = head + PTR_W'(i);
      end
    end
  end

  // Head decisions
  logic head_used;
  logic head_final;
  logic head_good;
  logic head_egress;
  logic enq_now;
  logic fin_now;

  always_comb begin
    head_used = used[head] && !wait_answer;
    head_final = tail_seen[head] && have_lines[head] == expect_lines[head];
    head_good = state[head] == QPS_TAIL_GOOD;
    head_egress = target[head] == QPS_TGT_EGRESS;
    enq_now = head_used && head_egress && !queued[head] && !(head_final && !head_good);
    fin_now = head_used && head_final;
  end

  // Enqueue, live context and tail actions of the head
  always_comb begin
    enq = '0;
    enq.valid = enq_now;
    enq.mask = mask[head];
    enq.cls = cls[head];
    enq.token = token[head];
    enq.token.entry = entry[head];

    live = '0;
    live.active = head_used && head_egress && (queued[head] || enq_now);
    live.entry = entry[head];
    live.count = have_lines[head];
    live.lines = lines[head];
    live.state = fin_now ? state[head] : QPS_TAIL_OPEN;

    takeback_req = '0;
    takeback_req.valid = fin_now && head_egress && queued[head] && !head_good;
    takeback_req.mask = mask[head];
    takeback_req.cls = cls[head];
    takeback_req.entry = entry[head];

    final_valid = fin_now;
    final_entry = entry[head];
    final_data.state = state[head];
    final_data.count = have_lines[head];
    final_data.lines = lines[head];

    readers_set = 1'b0;
    readers_entry = entry[head];
    readers_count = '0;
    if (enq_now) begin
      readers_set   = 1'b1;
      readers_count = count_ports(mask[head]);
    end else if (fin_now && !head_egress && head_good) begin
      readers_set   = 1'b1;
      readers_count = READER_W'(1);
    end

    gen_req = '0;
    gen_req.valid = fin_now && head_good
        && (target[head] == QPS_TGT_UR || (target[head] == QPS_TGT_CONFIG && answer_ur[head]));
    gen_req.src = QPS_PORT_W'(PORT);
    gen_req.entry = entry[head];
    gen_req.status = abort[head] ? QPS_CPL_CA : QPS_CPL_UR;
    gen_req.passes_posted = write[head];
    gen_req.bridge = bridge[head];

    cfg_req = '0;
    cfg_req.valid = fin_now && head_good && target[head] == QPS_TGT_CONFIG && !answer_ur[head];
    cfg_req.src = QPS_PORT_W'(PORT);
    cfg_req.entry = entry[head];
    cfg_req.bridge = bridge[head];
    cfg_req.write = write[head];
    cfg_req.reg_dw = reg_dw[head];
    cfg_req.byte_enable = byte_enable[head];
    cfg_req.data = data[head];
    cfg_req.bus = bus[head];
  end

  // Count the take-back answers
  logic [QPS_MAX_PORTS-1:0] answer_mask;

  always_comb begin
    takeback_taken = '0;
    for (int unsigned p = 0; p < NPORTS; p++) begin
      if (answer_mask[p] && takeback_rsp[p].valid && takeback_rsp[p].taken)
        takeback_taken = takeback_taken + 1'b1;
    end
    takeback_hold = wait_answer;
  end

  // Queue updates
  logic [PTR_W-1:0] tail_slot;

  assign tail_slot = push_valid ? tail : newest;
  assign empty = used == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= '0;
      queued <= '0;
      tail_seen <= '0;
      packs <= '0;
      head <= '0;
      tail <= '0;
      newest <= '0;
      wait_answer <= 1'b0;
      takeback_entry <= '0;
      answer_mask <= '0;
      write <= '0;
      answer_ur <= '0;
      abort <= '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        have_lines[i] <= '0;
        expect_lines[i] <= '0;
        state[i] <= QPS_TAIL_OPEN;
      end
    end else begin
      wait_answer <= takeback_req.valid;
      if (takeback_req.valid) begin
        takeback_entry <= entry[head];
        answer_mask <= mask[head];
      end

      if (line_wr_done.valid && line_hit) have_lines[line_slot] <= have_lines[line_slot] + 1'b1;

      if (enq_now) queued[head] <= 1'b1;
      if (fin_now) begin
        used[head] <= 1'b0;
        head <= head + 1'b1;
      end

      if (push_valid) begin
        used[tail] <= 1'b1;
        queued[tail] <= 1'b0;
        tail_seen[tail] <= 1'b0;
        packs[tail] <= push_packs;
        have_lines[tail] <= '0;
        expect_lines[tail] <= '0;
        state[tail] <= QPS_TAIL_OPEN;
        write[tail] <= push_write;
        answer_ur[tail] <= push_answer_ur;
        abort[tail] <= push_abort;
        newest <= tail;
        tail <= tail + 1'b1;
      end

      if (tail_valid) begin
        tail_seen[tail_slot] <= 1'b1;
        state[tail_slot] <= tail_state;
        expect_lines[tail_slot] <= tail_lines;
      end
    end
  end

  // Slot contents, read only while the slot is used
  always_ff @(posedge clk) begin
    if (line_wr_done.valid && line_hit)
      lines[line_slot][have_lines[line_slot]] <= line_wr_done.line;
    if (push_valid) begin
      entry[tail] <= push_entry;
      cls[tail] <= push_cls;
      target[tail] <= push_target;
      mask[tail] <= push_mask;
      token[tail] <= push_token;
      bridge[tail] <= push_bridge;
      reg_dw[tail] <= push_reg_dw;
      byte_enable[tail] <= push_byte_enable;
      data[tail] <= push_data;
      bus[tail] <= push_bus;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !used[tail])
  else $error("qps_ingress_track: tail queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) line_wr_done.valid |-> line_hit)
  else $error("qps_ingress_track: written line without a TLP");
  assert property (@(posedge clk) disable iff (!rst_n)
      line_wr_done.valid |-> have_lines[line_slot] < QPS_LCOUNT_W'(QPS_MAX_TLP_LINES))
  else $error("qps_ingress_track: more lines than a TLP holds");
  assert property (@(posedge clk) disable iff (!rst_n)
      tail_valid |-> (push_valid || (used[newest] && !tail_seen[newest])))
  else $error("qps_ingress_track: tail without an open TLP");
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_answer |-> (answer_mask[NPORTS-1:0] & ~takeback_valid_mask()) == '0)
  else $error("qps_ingress_track: take-back answer missing");
  // Live context rules
  assert property (@(posedge clk) disable iff (!rst_n) (live.active && $past(
      live.active
  ) && live.entry == $past(
      live.entry
  )) |-> live.count >= $past(
      live.count
  ))
  else $error("qps_ingress_track: live line count decreased");
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      live.active
  ) && $past(
      live.state
  ) == QPS_TAIL_OPEN) |-> live.active)
  else $error("qps_ingress_track: live context withdrawn before its tail");
  assert property (@(posedge clk) disable iff (!rst_n)
      (live.active && live.state != QPS_TAIL_OPEN) |-> final_valid)
  else $error("qps_ingress_track: final live state without a tail record");

  function automatic logic [NPORTS-1:0] takeback_valid_mask();
    logic [NPORTS-1:0] result;
    for (int unsigned p = 0; p < NPORTS; p++) result[p] = takeback_rsp[p].valid;
    return result;
  endfunction
`endif

endmodule
