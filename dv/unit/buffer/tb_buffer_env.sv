// Line buffer test environment for one build

module qps_tb_buffer_env
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter string NAME = "storage"
) (
    input  logic clk,
    output int   passed,
    output int   failed,
    output bit   finished
);

  localparam int unsigned NPORTS = qps_num_ports(CFG);
  localparam int unsigned POOL_LINES = qps_pool_lines(CFG);
  localparam int unsigned LINE_LIMIT = QPS_LINES - CFG.bank_reserve;
  localparam int unsigned POOL_LOW_LINES = 8;
  localparam int unsigned POOL_HIGH_LINES = 24;
  localparam int unsigned DONE_TIMEOUT = 64;
  localparam int unsigned GRANT_TIMEOUT = 2000;
  localparam int unsigned REUSE_GAP = 4;
  localparam int unsigned DONE_LATENCY = 2;
  localparam int unsigned PRESSURE_WINDOW = 3;

  typedef logic [QPS_LINE_BITS-1:0] line_data_t;

  logic                            rst_n;
  qps_line_wr_t                    line_wr     [NPORTS];
  qps_line_ref_t                   line_wr_done[NPORTS];
  qps_line_ref_t                   line_rd_req [NPORTS];
  logic                            line_rd_gnt [NPORTS];
  qps_line_rd_rsp_t                line_rd_rsp [NPORTS];
  qps_line_ref_t                   egress_free [NPORTS];
  qps_line_ref_t                   ingress_free[NPORTS];
  qps_pool_req_t                   pool_req    [NPORTS];
  logic                            pool_gnt    [NPORTS];
  logic                            pool_low;
  logic             [QPS_LINE_W:0] allocated;

  qps_buffer #(
      .CFG(CFG)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .line_wr(line_wr),
      .line_wr_done(line_wr_done),
      .line_rd_req(line_rd_req),
      .line_rd_gnt(line_rd_gnt),
      .line_rd_rsp(line_rd_rsp),
      .egress_free(egress_free),
      .ingress_free(ingress_free),
      .pool_req(pool_req),
      .pool_gnt(pool_gnt),
      .pool_low(pool_low),
      .allocated(allocated)
  );

  // Reference model of the line store
  line_data_t                 line_data        [QPS_LINES];
  bit                         line_held        [QPS_LINES];
  int                         line_locks       [QPS_LINES];
  int                         line_freed_at    [QPS_LINES];
  int                         held_list        [        $];
  int                         held_pos         [QPS_LINES];
  int                         recent_frees     [        $];

  // Writers and readers
  line_data_t                 offer_data       [   NPORTS] [          $];
  int                         offer_cycle      [   NPORTS] [          $];
  int                         offered_total;
  bit                         read_active      [   NPORTS];
  int                         read_line        [   NPORTS];
  int                         read_since       [   NPORTS];
  int                         rsp_due          [   NPORTS] [          $];
  int                         rsp_line         [   NPORTS] [          $];
  int                         max_done_wait;
  int                         min_done_wait;
  int                         max_waiting;
  int                         pressure_cycle;
  int                         reset_end;
  int                         reads_refused;
  int                         reads_refused_twice;
  bit                         refused_last                [NPORTS];
  int                         reads_granted;

  // Pool model
  int                         pool_avail;
  bit                         pool_model_low;
  int                         pool_band_cycles;
  int                         pool_grown       [   NPORTS] [QPS_CLASSES];
  bit                         last_grow        [   NPORTS];
  bit                         last_shrink      [   NPORTS];
  int                         last_cls         [   NPORTS];
  bit                         older_grow       [   NPORTS];
  bit                         older_shrink     [   NPORTS];
  int                         older_cls        [   NPORTS];

  // Phase knobs
  int                         cycle;
  int                         write_pct;
  int                         read_pct;
  int                         pool_pct;
  int                         hold_target;
  bit                         free_only_target;
  bit                         no_frees;
  bit                         pool_exhaust;
  bit         [QPS_BANKS-1:0] target_banks;

  function automatic int bank_of(int line);
    return line / QPS_ROWS;
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int i = 0; i < QPS_LINE_BITS / 32; i++) data[32*i+:32] = $urandom;
    return data;
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("[%s] cycle %0d FAIL: %s", NAME, cycle, what);
    end
  endfunction

  function automatic void hold_line(int line);
    line_held[line] = 1'b1;
    held_pos[line]  = held_list.size();
    held_list.push_back(line);
  endfunction

  function automatic void release_line(int line);
    int pos = held_pos[line];
    int last = held_list[held_list.size()-1];
    held_list[pos] = last;
    held_pos[last] = pos;
    void'(held_list.pop_back());
    line_held[line] = 1'b0;
    line_freed_at[line] = cycle;
    recent_frees.push_back(cycle);
  endfunction

  // Lines the buffer may count now or soon: held, offered, recently freed
  function automatic int committed_lines();
    while (recent_frees.size() > 0 && recent_frees[0] < cycle - 3) void'(recent_frees.pop_front());
    return held_list.size() + offered_total + recent_frees.size();
  endfunction

  function automatic int free_outside_target();
    int count = 0;
    for (int line = 0; line < QPS_LINES; line++) begin
      if (!target_banks[bank_of(line)] && !line_held[line]) count++;
    end
    return count;
  endfunction

  function automatic int held_in_target();
    int count = 0;
    foreach (held_list[i]) if (target_banks[bank_of(held_list[i])]) count++;
    return count;
  endfunction

  function automatic void clear_model();
    for (int line = 0; line < QPS_LINES; line++) begin
      line_held[line] = 1'b0;
      line_locks[line] = 0;
      line_freed_at[line] = -100;
    end
    held_list.delete();
    recent_frees.delete();
    offered_total = 0;
    for (int p = 0; p < NPORTS; p++) begin
      offer_data[p].delete();
      offer_cycle[p].delete();
      read_active[p] = 1'b0;
      rsp_due[p].delete();
      rsp_line[p].delete();
      last_grow[p] = 1'b0;
      last_shrink[p] = 1'b0;
      last_cls[p] = 0;
      older_grow[p] = 1'b0;
      older_shrink[p] = 1'b0;
      older_cls[p] = 0;
      for (int c = 0; c < QPS_CLASSES; c++) pool_grown[p][c] = 0;
    end
    pool_avail = POOL_LINES;
    pool_model_low = 1'b0;
  endfunction

  task automatic idle_inputs();
    for (int p = 0; p < NPORTS; p++) begin
      line_wr[p] <= '0;
      line_rd_req[p] <= '0;
      egress_free[p] <= '0;
      ingress_free[p] <= '0;
      pool_req[p] <= '0;
    end
  endtask

  // Check the outputs of the cycle that ends at this edge
  function automatic void check_outputs();
    int grants;
    int requests;

    // Writes come back in order with a free line
    for (int w = 0; w < NPORTS; w++) begin
      if (line_wr_done[w].valid) begin
        int line = int'(line_wr_done[w].line);
        if (offer_data[w].size() == 0) begin
          check(0, $sformatf("writer %0d got a line it did not offer", w));
        end else begin
          int wait_cycles = cycle - offer_cycle[w][0];
          check(!line_held[line], $sformatf("writer %0d got line %0d, which is held", w, line));
          check(cycle - line_freed_at[line] >= REUSE_GAP, $sformatf(
                "line %0d reused %0d cycles after its free", line, cycle - line_freed_at[line]));
          check(wait_cycles <= DONE_TIMEOUT, $sformatf(
                "writer %0d waited %0d cycles for a line", w, wait_cycles));
          if (wait_cycles > max_done_wait) max_done_wait = wait_cycles;
          if (wait_cycles < min_done_wait) min_done_wait = wait_cycles;
          line_data[line] = offer_data[w].pop_front();
          void'(offer_cycle[w].pop_front());
          offered_total--;
          if (!line_held[line]) hold_line(line);
        end
      end
    end

    // Note a writer whose line waits for a bank
    for (int w = 0; w < NPORTS; w++)
    if (offer_data[w].size() > 0 && cycle - offer_cycle[w][0] >= DONE_LATENCY) pressure_cycle = cycle;

    // A read is refused only for an earlier reader of its bank or a waiting writer
    // A reader refused twice in a row must have met a rival that was also refused
    // in the cycle before.
    for (int r = 0; r < NPORTS; r++) begin
      bit rival = 1'b0;
      bit waited_rival = 1'b0;
      if (!read_active[r]) continue;
      if (line_rd_gnt[r]) begin
        reads_granted++;
        continue;
      end
      reads_refused++;
      for (int v = 0; v < NPORTS; v++) begin
        if (v != r && read_active[v] && bank_of(read_line[v]) == bank_of(read_line[r])) begin
          rival = 1'b1;
          if (refused_last[v]) waited_rival = 1'b1;
        end
      end
      check(rival || cycle - pressure_cycle <= PRESSURE_WINDOW || cycle - reset_end <= 1, $sformatf(
            "reader %0d refused on bank %0d with no rival reader and no waiting writer", r,
            bank_of(read_line[r])));
      if (refused_last[r]) begin
        reads_refused_twice++;
        check(waited_rival || cycle - pressure_cycle <= PRESSURE_WINDOW || cycle - reset_end <= 1,
              $sformatf(
              "reader %0d refused twice in a row on bank %0d with no rival refused before it",
              r, bank_of(read_line[r])));
      end
    end
    for (int r = 0; r < NPORTS; r++) refused_last[r] = read_active[r] && !line_rd_gnt[r];

    // Reads return the written data QPS_BUF_RD_LAT cycles after the grant
    for (int r = 0; r < NPORTS; r++) begin
      bit due = rsp_due[r].size() > 0 && rsp_due[r][0] == cycle;
      check(line_rd_rsp[r].valid == due, $sformatf(
            "reader %0d response valid %0b, expected %0b", r, line_rd_rsp[r].valid, due));
      if (due) begin
        int line = rsp_line[r].pop_front();
        void'(rsp_due[r].pop_front());
        check(line_rd_rsp[r].data == line_data[line], $sformatf(
              "reader %0d read wrong data from line %0d", r, line));
        line_locks[line]--;
      end
      if (line_rd_gnt[r]) begin
        check(read_active[r], $sformatf("reader %0d granted without a request", r));
        if (read_active[r]) begin
          rsp_due[r].push_back(cycle + QPS_BUF_RD_LAT);
          rsp_line[r].push_back(read_line[r]);
          read_active[r] = 1'b0;
        end
      end else if (read_active[r]) begin
        check(cycle - read_since[r] <= GRANT_TIMEOUT, $sformatf(
              "reader %0d starved on line %0d", r, read_line[r]));
        if (cycle - read_since[r] > GRANT_TIMEOUT) read_active[r] = 1'b0;
      end
    end

    // Pool grants answer the requests of the previous cycle
    grants   = 0;
    requests = 0;
    for (int p = 0; p < NPORTS; p++) begin
      requests += int'(older_grow[p]);
      if (pool_gnt[p]) begin
        check(older_grow[p], $sformatf("pool grant to port %0d without a request", p));
        grants++;
        if (older_grow[p]) pool_grown[p][older_cls[p]]++;
      end
    end
    check(grants <= pool_avail, $sformatf("pool gave %0d lines with %0d left", grants, pool_avail));
    check(grants == ((requests < pool_avail) ? requests : pool_avail), $sformatf(
          "pool granted %0d of %0d requests with %0d lines left", grants, requests, pool_avail));
    pool_avail -= grants;
    for (int p = 0; p < NPORTS; p++) if (older_shrink[p]) pool_avail++;
    pool_model_low = (pool_avail < POOL_LOW_LINES) ||
        (pool_model_low && pool_avail < POOL_HIGH_LINES);
    if (pool_model_low && pool_avail >= POOL_LOW_LINES) pool_band_cycles++;

    // Lines given back on this cycle's requests already count against the high mark
    begin
      int giving = 0;
      bit expected_low;
      for (int p = 0; p < NPORTS; p++) giving += int'(last_shrink[p]);
      expected_low = pool_model_low && pool_avail + giving < POOL_HIGH_LINES;
      check(pool_low == expected_low, $sformatf(
            "pool_low %0b with %0d lines left and %0d coming back, expected %0b", pool_low,
            pool_avail, giving, expected_low));
    end

    // Allocated lines include frees not yet applied
    begin
      int expected = held_list.size();
      foreach (recent_frees[i]) if (recent_frees[i] >= cycle - 2) expected++;
      check(int'(allocated) == expected, $sformatf(
            "allocated %0d, expected %0d", allocated, expected));
    end
  endfunction

  // Drive the inputs of the next cycle
  task automatic drive_inputs();
    int busy_ports  [$];
    int free_budget;

    // Offer lines within the bank reserve
    for (int w = 0; w < NPORTS; w++) begin
      qps_line_wr_t wr = '0;
      if ($urandom_range(99) < write_pct && committed_lines() < LINE_LIMIT) begin
        wr.valid = 1'b1;
        wr.data  = random_line();
        offer_data[w].push_back(wr.data);
        offer_cycle[w].push_back(cycle + 1);
        offered_total++;
        if (offer_data[w].size() > max_waiting) max_waiting = offer_data[w].size();
      end
      line_wr[w] <= wr;
    end

    // Start reads of held lines
    for (int r = 0; r < NPORTS; r++) begin
      qps_line_ref_t req = '0;
      if (!read_active[r] && held_list.size() > 0 && $urandom_range(99) < read_pct) begin
        int line = held_list[$urandom_range(held_list.size()-1)];
        read_active[r] = 1'b1;
        read_line[r]   = line;
        read_since[r]  = cycle + 1;
        line_locks[line]++;
      end
      if (read_active[r]) begin
        req.valid = 1'b1;
        req.line  = QPS_LINE_W'(read_line[r]);
      end
      line_rd_req[r] <= req;
    end

    // Free lines in random order on random ports
    for (int p = 0; p < NPORTS; p++) begin
      egress_free[p]  <= '0;
      ingress_free[p] <= '0;
    end
    free_budget = 0;
    if (!no_frees) begin
      if (held_list.size() > hold_target) free_budget = $urandom_range(2 * NPORTS);
      else free_budget = ($urandom_range(99) < 20) ? 1 : 0;
    end
    for (int attempt = 0; attempt < 4 * NPORTS && free_budget > 0; attempt++) begin
      int line;
      int port;
      bit taken = 0;
      if (held_list.size() == 0) break;
      line = held_list[$urandom_range(held_list.size()-1)];
      if (line_locks[line] != 0) continue;
      if (free_only_target && !target_banks[bank_of(line)]) continue;
      port = $urandom_range(2 * NPORTS - 1);
      foreach (busy_ports[i]) if (busy_ports[i] == port) taken = 1;
      if (taken) continue;
      busy_ports.push_back(port);
      release_line(line);
      if (port < NPORTS) begin
        egress_free[port] <= '{valid: 1'b1, line: QPS_LINE_W'(line)};
      end else begin
        ingress_free[port-NPORTS] <= '{valid: 1'b1, line: QPS_LINE_W'(line)};
      end
      free_budget--;
    end

    // Grow and shrink pool lines
    for (int p = 0; p < NPORTS; p++) begin
      qps_pool_req_t req = '0;
      int cls = $urandom_range(QPS_CLASSES - 1);
      if (pool_exhaust) begin
        req.grow = 1'b1;
      end else if ($urandom_range(99) < pool_pct) begin
        if ($urandom_range(1) == 0) req.grow = 1'b1;
        if (pool_grown[p][cls] > 0 && $urandom_range(1) == 0) req.shrink = 1'b1;
      end
      req.cls = qps_class_e'(cls);
      if (req.shrink) pool_grown[p][cls]--;
      older_grow[p] = last_grow[p];
      older_shrink[p] = last_shrink[p];
      older_cls[p] = last_cls[p];
      last_grow[p] = req.grow;
      last_shrink[p] = req.shrink;
      last_cls[p] = cls;
      pool_req[p] <= req;
    end
  endtask

  // Reset in the middle of whatever is running
  task automatic pulse_reset(int cycles);
    $display("[%s] cycle %0d: reset for %0d cycles", NAME, cycle, cycles);
    rst_n <= 1'b0;
    idle_inputs();
    clear_model();
    repeat (cycles) begin
      @(posedge clk);
      cycle++;
    end
    rst_n <= 1'b1;
    reset_end = cycle + 1;
    drive_inputs();
  endtask

  // Reset while every reader and pool client keeps asking
  task automatic reset_with_requests(int cycles);
    $display("[%s] cycle %0d: reset for %0d cycles with reads held", NAME, cycle, cycles);
    rst_n <= 1'b0;
    idle_inputs();
    for (int p = 0; p < NPORTS; p++) begin
      qps_line_ref_t req = '0;
      qps_pool_req_t grow = '0;
      req.valid = 1'b1;
      req.line = (held_list.size() > 0) ? QPS_LINE_W'(held_list[$urandom_range(held_list.size()-1)])
          : QPS_LINE_W'($urandom_range(QPS_LINES - 1));
      line_rd_req[p] <= req;
      grow.grow = 1'b1;
      grow.cls = qps_class_e'($urandom_range(QPS_CLASSES - 1));
      pool_req[p] <= grow;
    end
    clear_model();
    repeat (cycles) begin
      @(posedge clk);
      cycle++;

      // Nothing is accepted in reset
      for (int p = 0; p < NPORTS; p++) begin
        check(!line_rd_gnt[p], $sformatf("reader %0d granted in reset", p));
        check(!pool_gnt[p], $sformatf("pool grant to port %0d in reset", p));
      end
    end
    rst_n <= 1'b1;
    reset_end = cycle + 1;
    drive_inputs();
  endtask

  task automatic run_cycles(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      cycle++;
      check_outputs();
      drive_inputs();
    end
  endtask

  task automatic set_phase(int write, int read, int pool, int hold);
    write_pct = write;
    read_pct = read;
    pool_pct = pool;
    hold_target = hold;
  endtask

  // Fill the banks outside the target set and empty the target set
  task automatic concentrate(int banks);
    int guard = 0;
    target_banks = '0;
    while ($countones(target_banks) < banks) target_banks[$urandom_range(QPS_BANKS-1)] = 1'b1;
    $display("[%s] cycle %0d: moving free lines into banks %b", NAME, cycle, target_banks);
    free_only_target = 1'b1;
    set_phase(100, 20, 0, 0);
    while (free_outside_target() > 0 && guard < 40000) begin
      run_cycles(1);
      guard++;
    end
    check(free_outside_target() == 0, "free lines could not be moved into the target banks");
    set_phase(0, 0, 0, 0);
    while ((held_in_target() > 0 || offered_total > 0) && guard < 50000) begin
      run_cycles(1);
      guard++;
    end
    check(held_in_target() == 0, "target banks could not be emptied");
    run_cycles(8);
    free_only_target = 1'b0;
    $display("[%s] cycle %0d: %0d lines held, all free lines in %0d banks", NAME, cycle,
             held_list.size(), banks);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    finished = 0;
    cycle = 0;
    max_done_wait = 0;
    min_done_wait = DONE_TIMEOUT;
    max_waiting = 0;
    pressure_cycle = -100;
    reset_end = -100;
    reads_refused = 0;
    reads_refused_twice = 0;
    for (int r = 0; r < NPORTS; r++) refused_last[r] = 1'b0;
    reads_granted = 0;
    pool_band_cycles = 0;
    free_only_target = 0;
    no_frees = 0;
    pool_exhaust = 0;
    target_banks = '0;
    rst_n = 1'b0;
    idle_inputs();
    clear_model();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    $display("[%s] random traffic on %0d ports, pool of %0d lines", NAME, NPORTS, POOL_LINES);
    set_phase(40, 50, 30, 500);
    run_cycles(3000);

    $display("[%s] cycle %0d: reset in mid-traffic", NAME, cycle);
    run_cycles($urandom_range(200, 50));
    pulse_reset($urandom_range(4, 1));
    run_cycles(2000);

    $display("[%s] cycle %0d: reset with reads held, writes from the first cycle", NAME, cycle);
    set_phase(60, 80, 30, 500);
    run_cycles($urandom_range(300, 100));
    set_phase(100, 80, 30, 500);
    reset_with_requests($urandom_range(6, 2));
    run_cycles(1);
    set_phase(40, 50, 30, 500);
    run_cycles(1000);

    $display("[%s] cycle %0d: every writer at full rate against the bank reserve", NAME, cycle);
    set_phase(100, 80, 30, 850);
    run_cycles(4000);

    $display("[%s] cycle %0d: burst into five banks", NAME, cycle);
    concentrate(5);
    no_frees = 1'b1;
    set_phase(100, 30, 0, LINE_LIMIT);
    run_cycles(400);
    check(committed_lines() == LINE_LIMIT, "burst did not reach the bank reserve");
    no_frees = 1'b0;

    $display("[%s] cycle %0d: steady flow through three banks", NAME, cycle);
    concentrate(3);
    set_phase(100, 50, 0, LINE_LIMIT - 64);
    free_only_target = 1'b1;
    run_cycles(3000);
    free_only_target = 1'b0;

    $display("[%s] cycle %0d: reset under full load", NAME, cycle);
    set_phase(100, 80, 50, 850);
    run_cycles(500);
    pulse_reset(1);
    run_cycles(1500);

    $display("[%s] cycle %0d: pool exhaustion", NAME, cycle);
    set_phase(30, 30, 0, 300);
    pool_exhaust = 1'b1;
    run_cycles(POOL_LINES / NPORTS + 20);
    pool_exhaust = 1'b0;
    check(pool_avail == 0, "pool not exhausted");
    run_cycles(2);
    set_phase(30, 30, 100, 300);
    run_cycles(2000);

    check(pool_band_cycles > 0, "the pool never stayed low between its low and high marks");
    $display("[%s] cycle %0d: pool low between the marks for %0d cycles", NAME, cycle,
             pool_band_cycles);

    $display("[%s] cycle %0d: drain", NAME, cycle);
    set_phase(0, 0, 0, 0);
    while (held_list.size() > 0 || offered_total > 0) run_cycles(1);
    run_cycles(10);
    check(allocated == '0, "lines still allocated after the drain");

    check(min_done_wait == DONE_LATENCY, $sformatf(
          "shortest wait for a line %0d cycles, expected %0d", min_done_wait, DONE_LATENCY));
    $display(
        "[%s] done at cycle %0d, longest wait for a line %0d cycles, at most %0d lines waiting at one writer",
        NAME, cycle, max_done_wait, max_waiting);
    $display("[%s] %0d reads granted, %0d read cycles refused, %0d of them twice in a row", NAME,
             reads_granted, reads_refused, reads_refused_twice);
    finished = 1;
  end

endmodule
