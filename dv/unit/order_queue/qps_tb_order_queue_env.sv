// Order queue test environment for one egress

module qps_tb_order_queue_env
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter string NAME = "storage",
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    output int   passed,
    output int   failed,
    output bit   finished
);

  localparam int unsigned NPORTS = qps_num_ports(CFG);
  localparam int unsigned NSRC = NPORTS + 1;
  localparam int unsigned GEN = NSRC - 1;
  localparam int unsigned ENTRIES = 1 << QPS_ENTRY_W;

  typedef struct {
    qps_class_e  cls;
    qps_token_t  token;
    logic [15:0] id;
  } model_token_t;

  // DUT
  logic                                rst_n;
  qps_enq_t                            enq_in       [  NSRC];
  qps_takeback_req_t                   takeback_req [NPORTS];
  qps_takeback_rsp_t                   takeback_rsp [NPORTS];
  logic              [QPS_CLASSES-1:0] pop          [  NSRC];
  logic              [QPS_CLASSES-1:0] head_valid   [  NSRC];
  qps_token_t                          head_token   [  NSRC] [QPS_CLASSES];
  logic              [QPS_CLASSES-1:0] head_order_ok[  NSRC];
  logic              [QPS_CLASSES-1:0] head_removed [  NSRC];
  logic                                empty;
  logic                                fresh;

  qps_order_queue #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .enq_in(enq_in),
      .takeback_req(takeback_req),
      .takeback_rsp(takeback_rsp),
      .pop(pop),
      .head_valid(head_valid),
      .head_token(head_token),
      .head_order_ok(head_order_ok),
      .head_removed(head_removed),
      .empty(empty),
      .fresh(fresh)
  );

  // Reference model: tokens of each path in arrival order
  model_token_t                   queue             [  NSRC] [          $];
  bit                             entry_used        [  NSRC] [    ENTRIES];
  bit                             last_valid        [  NSRC] [QPS_CLASSES];
  logic         [QPS_ENTRY_W-1:0] last_entry        [  NSRC] [QPS_CLASSES];
  bit                             tb_expect         [NPORTS];
  bit                             tb_expect_taken   [NPORTS];
  int                             depth             [  NSRC] [QPS_CLASSES];
  int                             picks;
  int                             takebacks_taken;
  int                             takebacks_refused;
  int                             same_cycle_races;
  int                             forbidden_checks;
  int                             stale_picks;
  int                             closes;
  longint                         cycle;
  logic         [QPS_CLASSES-1:0] removed_expect    [  NSRC];
  bit                             removed_check;

  // The head-removed flags follow this cycle's take-backs, so sample them at the edge
  always @(posedge clk) begin
    if (removed_check && rst_n) begin
      for (int s = 0; s < NSRC; s++)
      check(head_removed[s] == removed_expect[s], $sformatf(
            "head removed flags of source %0d are %b, expected %b",
            s,
            head_removed[s],
            removed_expect[s]
            ));
    end
  end

  function automatic void check(bit condition, string text);
    if (condition) passed++;
    else begin
      failed++;
      if (failed <= 30)
        $display("order_queue %s port %0d [%0d] ERROR: %s", NAME, PORT, cycle, text);
    end
  endfunction

  function automatic int count_of(int s, int c);
    int n = 0;
    for (int i = 0; i < queue[s].size(); i++) if (queue[s][i].cls == qps_class_e'(c)) n++;
    return n;
  endfunction

  function automatic bit any_fresh();
    for (int s = 0; s < NSRC; s++)
    for (int i = 0; i < queue[s].size(); i++) if (!queue[s][i].token.stale) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int head_index(int s, int c);
    for (int i = 0; i < queue[s].size(); i++) if (queue[s][i].cls == qps_class_e'(c)) return i;
    return -1;
  endfunction

  // Whether the architecture's rule lets the token at index i leave now
  function automatic bit expect_order_ok(int s, int i);
    model_token_t t = queue[s][i];
    bit clear = 1'b1;
    bit same_hash = 1'b0;
    if (t.cls == QPS_CLS_P) return 1'b1;
    for (int j = 0; j < i; j++) if (queue[s][j].cls == QPS_CLS_P) clear = 1'b0;
    for (int j = 0; j < queue[s].size(); j++)
    if (queue[s][j].cls == QPS_CLS_P && queue[s][j].token.id_hash == t.token.id_hash)
      same_hash = 1'b1;
    return clear || t.token.passes_posted || (t.cls == QPS_CLS_CPL && t.token.relaxed)
        || (t.token.id_based && !same_hash);
  endfunction

  // Whether leaving now would be a pass the specification forbids
  function automatic bit forbidden_pass(int s, int i);
    model_token_t t = queue[s][i];
    for (int j = 0; j < i; j++) begin
      model_token_t e = queue[s][j];
      if (e.cls == t.cls) return 1'b1;
      if (e.cls == QPS_CLS_P && t.cls != QPS_CLS_P) begin
        if (t.token.passes_posted) continue;
        if (t.cls == QPS_CLS_CPL && t.token.relaxed) continue;
        if (t.token.id_based && e.id != t.id) continue;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void model_reset();
    for (int s = 0; s < NSRC; s++) begin
      queue[s].delete();
      for (int e = 0; e < ENTRIES; e++) entry_used[s][e] = 1'b0;
      for (int c = 0; c < QPS_CLASSES; c++) last_valid[s][c] = 1'b0;
    end
    for (int s = 0; s < NPORTS; s++) tb_expect[s] = 1'b0;
  endfunction

  function automatic qps_token_t random_token(int s, int c, logic [15:0] id);
    qps_token_t t = '0;
    int e;
    do e = $urandom_range(ENTRIES - 1); while (entry_used[s][e]);
    t.entry = QPS_ENTRY_W'(e);
    t.data_credits = QPS_DCRED_W'($urandom_range(32));
    t.lines = QPS_LCOUNT_W'($urandom_range(9));
    t.relaxed = (c == QPS_CLS_CPL) && ($urandom_range(5) == 0);
    t.passes_posted = (c == QPS_CLS_CPL) && ($urandom_range(9) == 0);
    t.id_based = (c != QPS_CLS_P || $urandom_range(1) == 0) && ($urandom_range(3) == 0);
    t.shared = (c == QPS_CLS_P) && ($urandom_range(15) == 0);
    t.id_hash = qps_id_hash(id);
    return t;
  endfunction

  function automatic void idle_inputs();
    for (int s = 0; s < NSRC; s++) begin
      enq_in[s] = '0;
      pop[s] = '0;
    end
    for (int s = 0; s < NPORTS; s++) takeback_req[s] = '0;
  endfunction

  initial begin
    bit drain_mode;
    bit stall_cls[QPS_CLASSES];
    int pick_percent;
    int enq_percent;
    int tb_percent;
    int reset_at;
    bit ending;
    bit closed;

    removed_check = 1'b0;
    passed = 0;
    failed = 0;
    finished = 1'b0;
    cycle = 0;
    picks = 0;
    takebacks_taken = 0;
    takebacks_refused = 0;
    same_cycle_races = 0;
    forbidden_checks = 0;
    stale_picks = 0;
    closes = 0;
    closed = 1'b0;
    for (int s = 0; s < NSRC; s++)
    for (int c = 0; c < QPS_CLASSES; c++) depth[s][c] = qps_path_depth(CFG, s, PORT, c);
    model_reset();
    idle_inputs();
    drain_mode = 1'b0;
    ending = 1'b0;
    for (int c = 0; c < QPS_CLASSES; c++) stall_cls[c] = 1'b0;
    pick_percent = 60;
    enq_percent = 40;
    tb_percent = 8;
    reset_at = $urandom_range(CYCLES / 4, 3 * CYCLES / 4);

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("order_queue %s port %0d: start", NAME, PORT);

    while (cycle < CYCLES + 4000) begin
      int pick_s;
      int pick_c;
      bit tb_issue[NPORTS];
      int tb_cls[NPORTS];
      bit tb_here[NPORTS];
      bit enq_cls_blocked[NSRC][QPS_CLASSES];
      int cand_s[$];
      int cand_c[$];

      @(negedge clk);
      cycle++;

      // Reset in mid-traffic
      if (cycle == reset_at) begin
        $display("order_queue %s port %0d: reset at cycle %0d", NAME, PORT, cycle);
        idle_inputs();
        removed_check = 1'b0;
        rst_n = 1'b0;
        model_reset();
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        continue;
      end

      // Change phases
      if (cycle == CYCLES) begin
        ending = 1'b1;
        drain_mode = 1'b0;
        closed = 1'b0;
        for (int c = 0; c < QPS_CLASSES; c++) stall_cls[c] = 1'b0;
        pick_percent = 100;
        $display("order_queue %s port %0d: draining, %0d picks so far", NAME, PORT, picks);
      end
      if (!ending) begin
        for (int c = 0; c < QPS_CLASSES; c++)
        if ($urandom_range(79) == 0) stall_cls[c] = !stall_cls[c];
        if ($urandom_range(drain_mode ? 299 : 1999) == 0) drain_mode = !drain_mode;
        if ($urandom_range(499) == 0) pick_percent = $urandom_range(10, 100);
        if ($urandom_range(499) == 0) enq_percent = $urandom_range(5, 80);

        // Close the port now and then, and reopen it only once no fresh token is left, as the
        // egress does
        if (!closed && $urandom_range(1499) == 0) begin
          closed = 1'b1;
          closes++;
        end else if (closed && !any_fresh() && $urandom_range(99) == 0) begin
          closed = 1'b0;
        end
      end

      // Take-back answers of the last cycle
      for (int s = 0; s < NPORTS; s++) begin
        if (tb_expect[s]) begin
          check(takeback_rsp[s].valid && takeback_rsp[s].taken == tb_expect_taken[s], $sformatf(
                "take-back answer of source %0d: got valid %0d taken %0d, expected taken %0d",
                s,
                takeback_rsp[s].valid,
                takeback_rsp[s].taken,
                tb_expect_taken[s]
                ));
        end else begin
          check(!takeback_rsp[s].valid, $sformatf("unexpected take-back answer to source %0d", s));
        end
        tb_expect[s] = 1'b0;
      end

      // Heads against the model
      for (int s = 0; s < NSRC; s++) begin
        for (int c = 0; c < QPS_CLASSES; c++) begin
          automatic int i = head_index(s, c);
          check(head_valid[s][c] == (i >= 0), $sformatf(
                "head valid of source %0d class %0d is %0d", s, c, head_valid[s][c]));
          if (i >= 0 && head_valid[s][c]) begin
            check(head_token[s][c] == queue[s][i].token, $sformatf(
                  "head token of source %0d class %0d: entry %0d, expected %0d",
                  s,
                  c,
                  head_token[s][c].entry,
                  queue[s][i].token.entry
                  ));
            check(head_order_ok[s][c] == expect_order_ok(s, i), $sformatf(
                  "order check of source %0d class %0d entry %0d is %0d",
                  s,
                  c,
                  queue[s][i].token.entry,
                  head_order_ok[s][c]
                  ));
          end
        end
      end
      begin
        automatic bit all_empty = 1'b1;
        for (int s = 0; s < NSRC; s++) if (queue[s].size() != 0) all_empty = 1'b0;
        check(empty == all_empty, "empty flag");
        check(fresh == any_fresh(), $sformatf("fresh flag is %0d", fresh));
        if (ending && all_empty) break;
      end

      // Choose a pick as the scheduler would
      cand_s.delete();
      cand_c.delete();
      pick_s = -1;
      pick_c = -1;
      for (int s = 0; s < NSRC; s++) begin
        for (int c = 0; c < QPS_CLASSES; c++) begin
          if (head_valid[s][c] && (drain_mode || head_token[s][c].stale
                                   || (head_order_ok[s][c] && !stall_cls[c]))) begin
            cand_s.push_back(s);
            cand_c.push_back(c);
          end
        end
      end
      if (cand_s.size() != 0 && $urandom_range(99) < pick_percent) begin
        automatic int k = $urandom_range(cand_s.size() - 1);
        pick_s = cand_s[k];
        pick_c = cand_c[k];
      end

      // Choose take-backs, racing the pick now and then
      for (int s = 0; s < NPORTS; s++) begin
        tb_issue[s] = 1'b0;
        tb_here[s]  = 1'b0;
        tb_cls[s]   = 0;
        if (ending) continue;
        if (pick_s == s && last_valid[s][pick_c] && count_of(
                s, pick_c
            ) == 1 && queue[s][head_index(
                s, pick_c
            )].token.entry == last_entry[s][pick_c] && $urandom_range(
                1
            ) == 0) begin
          tb_issue[s] = 1'b1;
          tb_cls[s]   = pick_c;
        end else if ($urandom_range(99) < tb_percent) begin
          automatic int c = $urandom_range(QPS_CLASSES - 1);
          if (last_valid[s][c]) begin
            tb_issue[s] = 1'b1;
            tb_cls[s]   = c;
          end
        end
        if (tb_issue[s]) tb_here[s] = ($urandom_range(9) != 0);
      end

      // Drive pick, take-backs and enqueues
      idle_inputs();
      if (pick_s >= 0) pop[pick_s][pick_c] = 1'b1;
      for (int s = 0; s < NPORTS; s++) begin
        if (tb_issue[s]) begin
          takeback_req[s].valid = 1'b1;
          takeback_req[s].cls   = qps_class_e'(tb_cls[s]);
          takeback_req[s].entry = last_entry[s][tb_cls[s]];
          takeback_req[s].mask  = QPS_MAX_PORTS'($urandom) & ~(QPS_MAX_PORTS'(1) << PORT);
          if (tb_here[s]) takeback_req[s].mask[PORT] = 1'b1;
        end
      end
      for (int s = 0; s < NSRC; s++) begin
        for (int c = 0; c < QPS_CLASSES; c++) enq_cls_blocked[s][c] = 1'b0;
        if (s < NPORTS && tb_issue[s]) enq_cls_blocked[s][tb_cls[s]] = 1'b1;
      end

      // Model update: take-back first, then pick, then enqueue
      for (int s = 0; s < NSRC; s++) removed_expect[s] = '0;
      removed_check = 1'b1;
      for (int s = 0; s < NPORTS; s++) begin
        if (!tb_issue[s]) continue;
        last_valid[s][tb_cls[s]] = 1'b0;
        if (!tb_here[s]) continue;
        tb_expect[s] = 1'b1;
        tb_expect_taken[s] = 1'b0;
        for (int i = 0; i < queue[s].size(); i++) begin
          if (queue[s][i].cls == qps_class_e'(tb_cls[s])
              && queue[s][i].token.entry == last_entry[s][tb_cls[s]]) begin
            automatic
            bit
            popped_now = (pick_s == s && pick_c == tb_cls[s] && head_index(
                s, pick_c
            ) == i);
            if (popped_now) begin
              same_cycle_races++;
              removed_expect[s] = '0;
            end else begin
              if (count_of(s, tb_cls[s]) == 1) removed_expect[s][tb_cls[s]] = 1'b1;
              tb_expect_taken[s] = 1'b1;
              entry_used[s][queue[s][i].token.entry] = 1'b0;
              queue[s].delete(i);
              takebacks_taken++;
            end
            break;
          end
        end
        if (!tb_expect_taken[s]) takebacks_refused++;
      end

      if (pick_s >= 0) begin
        automatic int i = head_index(pick_s, pick_c);
        if (queue[pick_s][i].token.stale) stale_picks++;
        if (!drain_mode && !queue[pick_s][i].token.stale) begin
          forbidden_checks++;
          check(!forbidden_pass(pick_s, i), $sformatf(
                "forbidden pass by source %0d class %0d entry %0d",
                pick_s,
                pick_c,
                queue[pick_s][i].token.entry
                ));
        end
        entry_used[pick_s][queue[pick_s][i].token.entry] = 1'b0;
        queue[pick_s].delete(i);
        picks++;
      end

      for (int s = 0; s < NSRC; s++) begin
        int c;
        if (ending || $urandom_range(99) >= enq_percent) continue;
        c = $urandom_range(QPS_CLASSES - 1);
        if (depth[s][c] == 0 || enq_cls_blocked[s][c] || count_of(s, c) >= depth[s][c]) continue;
        begin
          model_token_t t;
          automatic logic [15:0] ids[4] = '{16'h0100, 16'h0108, 16'h0201, 16'h0100 ^ 16'h0808};
          t.cls = qps_class_e'(c);
          t.id = ids[$urandom_range(3)];
          t.token = random_token(s, c, t.id);
          t.token.stale = closed;
          t.token.stale_ca = closed && $urandom_range(1);
          if (s == GEN) begin
            t.token.id_based = 1'b0;
            t.token.relaxed  = 1'b0;
          end
          enq_in[s].valid = 1'b1;
          enq_in[s].cls = t.cls;
          enq_in[s].token = t.token;
          enq_in[s].mask = QPS_MAX_PORTS'($urandom);
          enq_in[s].mask[PORT] = ($urandom_range(7) != 0);
          if (enq_in[s].mask[PORT]) begin
            queue[s].push_back(t);
            entry_used[s][t.token.entry] = 1'b1;
            last_valid[s][c] = 1'b1;
            last_entry[s][c] = t.token.entry;
          end
        end
      end
    end

    idle_inputs();
    removed_check = 1'b0;
    @(negedge clk);
    begin
      automatic bit all_empty = 1'b1;
      for (int s = 0; s < NSRC; s++) if (queue[s].size() != 0) all_empty = 1'b0;
      check(all_empty && empty, "queue did not drain at the end");
    end
    check(same_cycle_races > 0, "no take-back raced a pick in the same cycle");
    check(closes > 0 && stale_picks > 0, "no stale token was picked");
    check(takebacks_taken > 0 && takebacks_refused > 0,
          "take-backs were not both taken and refused");
    $display(
        "order_queue %s port %0d: %0d picks, %0d take-backs taken, %0d refused, %0d same-cycle races, %0d order checks, %0d closes, %0d stale picks",
        NAME, PORT, picks, takebacks_taken, takebacks_refused, same_cycle_races, forbidden_checks,
        closes, stale_picks);
    finished = 1'b1;
  end

endmodule
