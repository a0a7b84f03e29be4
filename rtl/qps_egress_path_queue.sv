// Token queues of one path

module qps_egress_path_queue
  import qps_pkg::*;
#(
    parameter type token_t = qps_token_t,
    parameter int unsigned DEPTH_P = 4,
    parameter int unsigned DEPTH_NP = 4,
    parameter int unsigned DEPTH_CPL = 4
) (
    input logic clk,
    input logic rst_n,

    // Enqueue
    input logic       enq_valid,
    input qps_class_e enq_cls,
    input token_t     enq_token,

    // Take-back of the newest token of a class
    input  logic                         takeback_valid,
    input  qps_class_e                   takeback_cls,
    input  logic       [QPS_ENTRY_W-1:0] takeback_entry,
    output logic                         takeback_taken,

    // Heads
    input  logic   [QPS_CLASSES-1:0] pop,
    output logic   [QPS_CLASSES-1:0] head_valid,
    output token_t                   head_token   [QPS_CLASSES],
    output logic   [QPS_CLASSES-1:0] head_order_ok,
    output logic   [QPS_CLASSES-1:0] head_removed,

    // Holds a token enqueued while the port was open
    output logic fresh
);

  // Posted sequence numbers need a window wider than the posted FIFO
  localparam int unsigned SEQ_W = $clog2(DEPTH_P + 1) + 1;
  localparam int unsigned ID_COUNT_W = (DEPTH_P > 0) ? $clog2(DEPTH_P + 1) : 1;
  localparam int unsigned ID_SLOTS = 1 << QPS_ID_HASH_W;
  localparam int unsigned FRESH_W = $clog2(DEPTH_P + DEPTH_NP + DEPTH_CPL + 1);

  logic   [QPS_CLASSES-1:0] push;
  logic   [QPS_CLASSES-1:0] taken;
  logic   [QPS_CLASSES-1:0] head_clear;
  token_t                   tail_token      [QPS_CLASSES];

  logic   [      SEQ_W-1:0] posted_enq;
  logic   [      SEQ_W-1:0] posted_dep;
  logic   [      SEQ_W-1:0] posted_enq_next;
  logic   [      SEQ_W-1:0] posted_dep_next;
  logic   [      SEQ_W-1:0] posted_dep_plus;
  logic   [ ID_COUNT_W-1:0] id_count        [   ID_SLOTS];
  logic   [    FRESH_W-1:0] fresh_count;
  logic                     fresh_in;
  logic                     fresh_out;
  logic                     fresh_back;

`ifndef SYNTHESIS
  int                       shadow_fresh    [QPS_CLASSES];
`endif

  always_comb begin
    for (int c = 0; c < QPS_CLASSES; c++) push[c] = enq_valid && enq_cls == qps_class_e'(c);
  end

  assign takeback_taken  = |taken;
  assign posted_enq_next = posted_enq + SEQ_W'(push[QPS_CLS_P]) - SEQ_W'(taken[QPS_CLS_P]);
  assign posted_dep_plus = posted_dep + 1'b1;
  assign posted_dep_next = pop[QPS_CLS_P] ? posted_dep_plus : posted_dep;

  // One FIFO per class
  for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_class
    localparam int unsigned DEPTH = (c == 0) ? DEPTH_P : (c == 1) ? DEPTH_NP : DEPTH_CPL;

    if (DEPTH == 0) begin : g_absent
      assign head_valid[c] = 1'b0;
      assign head_token[c] = '0;
      assign tail_token[c] = '0;
      assign taken[c] = 1'b0;
      assign head_clear[c] = 1'b0;
      assign head_removed[c] = 1'b0;

`ifndef SYNTHESIS
      assign shadow_fresh[c] = 0;

      assert property (@(posedge clk) disable iff (!rst_n) !push[c] && !pop[c])
      else $error("qps_egress_path_queue: token for an absent FIFO");
`endif

    end else begin : g_fifo
      localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
      localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

      token_t               slots     [DEPTH];
      logic   [  PTR_W-1:0] read_ptr;
      logic   [  PTR_W-1:0] write_ptr;
      logic   [  PTR_W-1:0] tail_ptr;
      logic   [COUNT_W-1:0] count;

      assign tail_ptr = (write_ptr == '0) ? PTR_W'(DEPTH - 1) : write_ptr - 1'b1;
      assign head_valid[c] = (count != '0);
      assign head_token[c] = slots[read_ptr];
      assign tail_token[c] = slots[tail_ptr];

      // Take back the newest token unless it leaves in this cycle
      assign taken[c] = takeback_valid && takeback_cls == qps_class_e'(c) && count != '0
          && slots[tail_ptr].entry == takeback_entry && !(pop[c] && count == COUNT_W'(1));
      assign head_removed[c] = taken[c] && count == COUNT_W'(1);

      // Pointers and count
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_ptr <= '0;
          write_ptr <= '0;
          count <= '0;
        end else begin
          if (pop[c]) read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
          if (push[c]) write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
          else if (taken[c]) write_ptr <= tail_ptr;
          count <= count + COUNT_W'(push[c]) - COUNT_W'(pop[c]) - COUNT_W'(taken[c]);
        end
      end

      always_ff @(posedge clk) begin
        if (push[c]) slots[write_ptr] <= enq_token;
      end

      // Posted barrier of each queued request or completion
      if (c == 0) begin : g_posted
        assign head_clear[c] = 1'b1;
      end else begin : g_barrier
        logic [SEQ_W-1:0] barrier    [DEPTH];
        logic [SEQ_W-1:0] barrier_adj[DEPTH];
        logic [DEPTH-1:0] clear;

        assign head_clear[c] = clear[read_ptr];

        // A taken-back posted TLP no longer counts for tokens behind it
        always_comb begin
          for (int j = 0; j < DEPTH; j++) begin
            barrier_adj[j] = barrier[j];
            if (taken[QPS_CLS_P] && barrier[j] == posted_enq) barrier_adj[j] = barrier[j] - 1'b1;
          end
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            barrier <= '{default: '0};
            clear   <= '0;
          end else begin
            for (int j = 0; j < DEPTH; j++) begin
              if (push[c] && write_ptr == PTR_W'(j)) begin
                barrier[j] <= posted_enq_next;
                clear[j]   <= (posted_enq_next == posted_dep_next);
              end else begin
                barrier[j] <= barrier_adj[j];
                clear[j] <= clear[j] || (pop[QPS_CLS_P] ? (barrier_adj[j] == posted_dep_plus)
                                                        : (barrier_adj[j] == posted_dep));
              end
            end
          end
        end
      end

`ifndef SYNTHESIS
      assert property (@(posedge clk) disable iff (!rst_n) push[c] |-> count < COUNT_W'(DEPTH) || pop[c])
      else $error("qps_egress_path_queue: enqueue into a full FIFO");
      assert property (@(posedge clk) disable iff (!rst_n) pop[c] |-> count != '0)
      else $error("qps_egress_path_queue: pop of an empty FIFO");
      assert property (@(posedge clk) disable iff (!rst_n) !(push[c] && taken[c]))
      else $error("qps_egress_path_queue: enqueue and take-back of one FIFO in one cycle");
      if (c == 0) begin : g_posted_count
        assert property (@(posedge clk) disable iff (!rst_n)
            (posted_enq - posted_dep) == SEQ_W'(count))
        else $error("qps_egress_path_queue: posted sequence numbers out of step");
      end

      // Track the stale tokens ahead of the fresh group and the stale tokens behind it. A port
      // reopens only without fresh tokens, so there is never more than one fresh group.
      int lead;
      int middle;
      int trail;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lead   <= 0;
          middle <= 0;
          trail  <= 0;
        end else begin
          automatic int ahead = lead;
          automatic int group = middle;
          automatic int behind = trail;
          if (pop[c]) begin
            if (ahead > 0) ahead--;
            else if (group > 0) group--;
            if (group == 0 && ahead == 0) begin
              ahead  = behind;
              behind = 0;
            end
          end
          if (taken[c]) begin
            if (behind > 0) behind--;
            else if (group > 0) group--;
            else ahead--;
          end
          if (push[c]) begin
            if (!enq_token.stale) group++;
            else if (group == 0) ahead++;
            else behind++;
          end
          lead   <= ahead;
          middle <= group;
          trail  <= behind;
        end
      end

      assign shadow_fresh[c] = middle;

      assert property (@(posedge clk) disable iff (!rst_n)
          push[c] && !enq_token.stale |-> trail == 0)
      else $error("qps_egress_path_queue: fresh token queued behind a stale one that follows a fresh one");
      assert property (@(posedge clk) disable iff (!rst_n) pop[c] |-> head_token[c].stale == (lead > 0))
      else $error("qps_egress_path_queue: stale token behind a fresh one at the head");
      assert property (@(posedge clk) disable iff (!rst_n)
          taken[c] |-> tail_token[c].stale == (trail > 0 || middle == 0))
      else $error("qps_egress_path_queue: taken-back token out of its stale or fresh group");
`endif

    end
  end

  // A request or completion passes queued posted TLPs only by an exception
  always_comb begin
    head_order_ok[QPS_CLS_P] = head_valid[QPS_CLS_P];
    for (int c = 1; c < QPS_CLASSES; c++) begin
      head_order_ok[c] = head_valid[c] && (head_clear[c] || head_token[c].passes_posted
          || (c == 32'(QPS_CLS_CPL) && head_token[c].relaxed)
          || (head_token[c].id_based && id_count[head_token[c].id_hash] == '0));
    end
  end

  // Posted counters and queued posted TLPs per ID hash
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_enq <= '0;
      posted_dep <= '0;
      id_count   <= '{default: '0};
    end else begin
      posted_enq <= posted_enq_next;
      posted_dep <= posted_dep_next;
      for (int h = 0; h < ID_SLOTS; h++) begin
        id_count[h] <= id_count[h]
            + ID_COUNT_W'(push[QPS_CLS_P] && enq_token.id_hash == QPS_ID_HASH_W'(h))
            - ID_COUNT_W'(pop[QPS_CLS_P] && head_token[QPS_CLS_P].id_hash == QPS_ID_HASH_W'(h))
            - ID_COUNT_W'(taken[QPS_CLS_P] && tail_token[QPS_CLS_P].id_hash == QPS_ID_HASH_W'(h));
      end
    end
  end

  // Count fresh tokens in and out
  always_comb begin
    fresh_in   = enq_valid && !enq_token.stale;
    fresh_out  = 1'b0;
    fresh_back = 1'b0;
    for (int c = 0; c < QPS_CLASSES; c++) begin
      if (pop[c] && !head_token[c].stale) fresh_out = 1'b1;
      if (taken[c] && !tail_token[c].stale) fresh_back = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fresh_count <= '0;
    else fresh_count <= fresh_count + FRESH_W'(fresh_in) - FRESH_W'(fresh_out) - FRESH_W'(fresh_back);
  end

  assign fresh = fresh_count != '0;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop))
  else $error("qps_egress_path_queue: two pops in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(taken))
  else $error("qps_egress_path_queue: two take-backs in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(fresh_count) == shadow_fresh[0] + shadow_fresh[1] + shadow_fresh[2])
  else $error("qps_egress_path_queue: fresh token count out of step");
`endif

endmodule
