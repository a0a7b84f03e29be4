// Path queue reference and properties

`include "qps_fv_defs.svh"

module qps_path_props
  import qps_pkg::*;
#(
    parameter int unsigned DEPTH_P = 4,
    parameter int unsigned DEPTH_NP = 4,
    parameter int unsigned DEPTH_CPL = 4,
    parameter bit TAKEBACK = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic                         enq_valid,
    input qps_class_e                   enq_cls,
    input qps_token_t                   enq_token,
    input logic                         takeback_valid,
    input qps_class_e                   takeback_cls,
    input logic       [QPS_ENTRY_W-1:0] takeback_entry,

    input logic       [QPS_CLASSES-1:0] pop,
    input logic       [QPS_CLASSES-1:0] head_valid,
    input qps_token_t                   head_token   [QPS_CLASSES],
    input logic       [QPS_CLASSES-1:0] head_order_ok,

    output logic                   expect_taken,
    output logic                   model_fresh,
    output logic [QPS_CLASSES-1:0] stale_queued
);

  localparam int unsigned DEPTH_MAX = (DEPTH_P > DEPTH_NP)
      ? ((DEPTH_P > DEPTH_CPL) ? DEPTH_P : DEPTH_CPL)
      : ((DEPTH_NP > DEPTH_CPL) ? DEPTH_NP : DEPTH_CPL);
  localparam int unsigned SLOTS = (DEPTH_MAX > 0) ? DEPTH_MAX : 1;
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned AHEAD_W = $clog2(DEPTH_P + 1) + 1;
  localparam int unsigned FRESH_W = $clog2(DEPTH_P + DEPTH_NP + DEPTH_CPL + 1);

  function automatic int unsigned class_depth(int unsigned cls);
    return (cls == 0) ? DEPTH_P : (cls == 1) ? DEPTH_NP : DEPTH_CPL;
  endfunction

  // Reference queues, one ring per class
  qps_token_t                   model_token[QPS_CLASSES][SLOTS];
  logic       [  AHEAD_W-1:0]   model_ahead[QPS_CLASSES][SLOTS];
  logic       [  COUNT_W-1:0]   model_count[QPS_CLASSES];
  logic       [  COUNT_W-1:0]   model_read [QPS_CLASSES];
  logic       [  COUNT_W-1:0]   model_write[QPS_CLASSES];
  logic       [  COUNT_W-1:0]   model_last [QPS_CLASSES];
  logic       [  AHEAD_W-1:0]   next_ahead [QPS_CLASSES][SLOTS];
  logic       [  COUNT_W-1:0]   next_count [QPS_CLASSES];

  qps_token_t                   model_head [QPS_CLASSES];
  logic       [  AHEAD_W-1:0]   head_ahead [QPS_CLASSES];
  logic       [QPS_CLASSES-1:0] id_blocked;
  logic       [QPS_CLASSES-1:0] may_pass;
  logic       [QPS_CLASSES-1:0] nonempty;
  logic       [QPS_CLASSES-1:0] removed;
  qps_token_t                   model_tail;
  logic       [  FRESH_W-1:0]   fresh_count;
  logic                         fresh_in;
  logic                         fresh_out;
  logic                         fresh_back;

  function automatic logic [COUNT_W-1:0] ring_next(logic [COUNT_W-1:0] index, int unsigned cls);
    return (32'(index) + 1 >= class_depth(cls)) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [COUNT_W-1:0] ring_prev(logic [COUNT_W-1:0] index, int unsigned cls);
    return (index == '0) ? COUNT_W'(class_depth(cls) - 1) : index - 1'b1;
  endfunction

  // Look at heads and the tail named by a take-back
  always_comb begin
    for (int c = 0; c < QPS_CLASSES; c++) begin
      nonempty[c] = model_count[c] != '0;
      model_head[c] = model_token[c][model_read[c]];
      head_ahead[c] = model_ahead[c][model_read[c]];
      model_last[c] = ring_prev(model_write[c], c);
    end
    model_tail = model_token[takeback_cls][model_last[takeback_cls]];
  end

  // Take back the newest token unless it leaves in this cycle
  assign expect_taken = TAKEBACK && takeback_valid && nonempty[takeback_cls]
      && model_tail.entry == takeback_entry
      && !(pop[takeback_cls] && model_count[takeback_cls] == COUNT_W'(1));

  always_comb begin
    for (int c = 0; c < QPS_CLASSES; c++) removed[c] = expect_taken && takeback_cls == qps_class_e'(c);
  end

  // Find an earlier posted token with the same ID hash
  always_comb begin
    logic [COUNT_W-1:0] index;
    for (int c = 0; c < QPS_CLASSES; c++) begin
      id_blocked[c] = 1'b0;
      index = model_read[QPS_CLS_P];
      for (int i = 0; i < DEPTH_P; i++) begin
        if (AHEAD_W'(i) < head_ahead[c] && model_token[QPS_CLS_P][index].id_hash == model_head[c].id_hash)
          id_blocked[c] = 1'b1;
        index = ring_next(index, QPS_CLS_P);
      end
    end
  end

  // Decide which heads the ordering rules let leave
  always_comb begin
    may_pass[QPS_CLS_P] = 1'b1;
    for (int c = 1; c < QPS_CLASSES; c++) begin
      may_pass[c] = head_ahead[c] == '0
          || (c == 32'(QPS_CLS_CPL) && (model_head[c].relaxed || model_head[c].passes_posted))
          || (model_head[c].id_based && !id_blocked[c]);
    end
  end

  // Count tokens and posted tokens ahead of each request or completion
  always_comb begin
    next_ahead = model_ahead;
    for (int c = 0; c < QPS_CLASSES; c++) begin
      next_count[c] = model_count[c] + COUNT_W'(enq_valid && enq_cls == qps_class_e'(c))
          - COUNT_W'(pop[c] && nonempty[c]) - COUNT_W'(removed[c]);
    end
    for (int c = 1; c < QPS_CLASSES; c++) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (pop[QPS_CLS_P] && nonempty[QPS_CLS_P] && next_ahead[c][i] != '0)
          next_ahead[c][i] = next_ahead[c][i] - 1'b1;
        if (next_ahead[c][i] > AHEAD_W'(next_count[QPS_CLS_P]))
          next_ahead[c][i] = AHEAD_W'(next_count[QPS_CLS_P]);
      end
    end
    if (enq_valid && enq_cls != QPS_CLS_P) next_ahead[enq_cls][model_write[enq_cls]] = AHEAD_W'(next_count[QPS_CLS_P]);
  end

  // Count the fresh tokens of the reference
  always_comb begin
    fresh_in   = enq_valid && !enq_token.stale;
    fresh_out  = 1'b0;
    fresh_back = expect_taken && !model_tail.stale;
    for (int c = 0; c < QPS_CLASSES; c++) begin
      if (pop[c] && nonempty[c] && !model_head[c].stale) fresh_out = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fresh_count <= '0;
    else fresh_count <= fresh_count + FRESH_W'(fresh_in) - FRESH_W'(fresh_out) - FRESH_W'(fresh_back);
  end

  assign model_fresh = fresh_count != '0;

  // Find the FIFOs that hold a stale token
  always_comb begin
    logic [COUNT_W-1:0] index;
    for (int c = 0; c < QPS_CLASSES; c++) begin
      stale_queued[c] = 1'b0;
      index = model_read[c];
      for (int i = 0; i < SLOTS; i++) begin
        if (COUNT_W'(i) < model_count[c] && model_token[c][index].stale) stale_queued[c] = 1'b1;
        index = ring_next(index, c);
      end
    end
  end

  // Advance the rings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= '{default: '0};
      model_read  <= '{default: '0};
      model_write <= '{default: '0};
      model_ahead <= '{default: '0};
    end else begin
      model_count <= next_count;
      model_ahead <= next_ahead;
      for (int c = 0; c < QPS_CLASSES; c++) begin
        if (pop[c] && nonempty[c]) model_read[c] <= ring_next(model_read[c], c);
        if (enq_valid && enq_cls == qps_class_e'(c)) model_write[c] <= ring_next(model_write[c], c);
        else if (removed[c]) model_write[c] <= model_last[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (enq_valid) model_token[enq_cls][model_write[enq_cls]] <= enq_token;
  end

  // Contract of the surroundings
  `QPS_ASSUME(enq_known_class, enq_valid, enq_cls != 2'd3)
  `QPS_ASSUME(enq_has_room, enq_valid,
              model_count[enq_cls] < COUNT_W'(class_depth(enq_cls)) || pop[enq_cls])
  `QPS_ASSUME(enq_passes_posted_cpl, enq_valid && enq_token.passes_posted, enq_cls == QPS_CLS_CPL)
  `QPS_ASSUME(takeback_not_enq, takeback_valid, !(enq_valid && enq_cls == takeback_cls))
  `QPS_ASSUME(takeback_known_class, takeback_valid, takeback_cls != 2'd3)
  `QPS_ASSUME(pop_one_class, 1'b1, (pop & (pop - 1'b1)) == '0)
  `QPS_ASSUME(pop_p_has_head, pop[QPS_CLS_P], head_valid[QPS_CLS_P])
  `QPS_ASSUME(pop_np_has_head, pop[QPS_CLS_NP], head_valid[QPS_CLS_NP])
  `QPS_ASSUME(pop_cpl_has_head, pop[QPS_CLS_CPL], head_valid[QPS_CLS_CPL])
  `QPS_ASSUME_FORMAL(pop_np_ordered, pop[QPS_CLS_NP], head_order_ok[QPS_CLS_NP])
  `QPS_ASSUME_FORMAL(pop_cpl_ordered, pop[QPS_CLS_CPL], head_order_ok[QPS_CLS_CPL])

  // Nothing lost, duplicated or reordered within a class
  `QPS_ASSERT(p_valid_matches, 1'b1, head_valid[QPS_CLS_P] == nonempty[QPS_CLS_P])
  `QPS_ASSERT(np_valid_matches, 1'b1, head_valid[QPS_CLS_NP] == nonempty[QPS_CLS_NP])
  `QPS_ASSERT(cpl_valid_matches, 1'b1, head_valid[QPS_CLS_CPL] == nonempty[QPS_CLS_CPL])
  `QPS_ASSERT(p_head_in_order, nonempty[QPS_CLS_P], head_token[QPS_CLS_P] == model_head[QPS_CLS_P])
  `QPS_ASSERT(np_head_in_order, nonempty[QPS_CLS_NP], head_token[QPS_CLS_NP] == model_head[QPS_CLS_NP])
  `QPS_ASSERT(cpl_head_in_order, nonempty[QPS_CLS_CPL],
              head_token[QPS_CLS_CPL] == model_head[QPS_CLS_CPL])

  // Posted heads never wait
  `QPS_ASSERT(p_never_waits, 1'b1, head_order_ok[QPS_CLS_P] == head_valid[QPS_CLS_P])

  // No forbidden pass of a posted token
  `QPS_ASSERT(np_ok_allowed, head_order_ok[QPS_CLS_NP], nonempty[QPS_CLS_NP] && may_pass[QPS_CLS_NP])
  `QPS_ASSERT(cpl_ok_allowed, head_order_ok[QPS_CLS_CPL],
              nonempty[QPS_CLS_CPL] && may_pass[QPS_CLS_CPL])

  // A closed egress drains its FIFOs without ordering, and the queue has no
  // drain input, so pops are checked against the rules in the formal build only.
`ifdef FORMAL
  `QPS_ASSERT(np_pop_allowed, pop[QPS_CLS_NP], may_pass[QPS_CLS_NP])
  `QPS_ASSERT(cpl_pop_allowed, pop[QPS_CLS_CPL], may_pass[QPS_CLS_CPL])
`endif

  // A head with no earlier posted token queued is eligible at once
  `QPS_ASSERT(np_progress, nonempty[QPS_CLS_NP] && head_ahead[QPS_CLS_NP] == '0,
              head_order_ok[QPS_CLS_NP])
  `QPS_ASSERT(cpl_progress, nonempty[QPS_CLS_CPL] && (head_ahead[QPS_CLS_CPL] == '0
              || model_head[QPS_CLS_CPL].relaxed || model_head[QPS_CLS_CPL].passes_posted),
              head_order_ok[QPS_CLS_CPL])

endmodule
