// Shared line buffer

module qps_buffer
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter type line_wr_t = qps_line_wr_t,
    parameter type line_ref_t = qps_line_ref_t,
    parameter type line_rd_rsp_t = qps_line_rd_rsp_t,
    parameter type pool_req_t = qps_pool_req_t,
    localparam int unsigned NPORTS = qps_num_ports(CFG)
) (
    input logic clk,
    input logic rst_n,

    // Line writes of each ingress, answered in order with the line used
    input  line_wr_t  line_wr     [NPORTS],
    output line_ref_t line_wr_done[NPORTS],

    // Line reads of each egress
    input  line_ref_t    line_rd_req[NPORTS],
    output logic         line_rd_gnt[NPORTS],
    output line_rd_rsp_t line_rd_rsp[NPORTS],

    // Frees from egresses and ingresses
    input line_ref_t egress_free [NPORTS],
    input line_ref_t ingress_free[NPORTS],

    // Shared pool
    input  pool_req_t pool_req[NPORTS],
    output logic      pool_gnt[NPORTS],
    output logic      pool_low,

    // Accounting for checks
    output logic [QPS_LINE_W:0] allocated
);

  // Skid depth per writer and pool marks
  // With three writers a line waits at most one cycle, because reads give up
  // the eligible banks in the cycle after a writer waited and the bank reserve
  // keeps three banks eligible. With five writers the depth covers the burst
  // worked out in the microarchitecture document.
  localparam int unsigned SKID_DEPTH = (NPORTS <= 3) ? 2 : 8;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);
  localparam int unsigned POOL_LOW_LINES = 8;
  localparam int unsigned POOL_HIGH_LINES = 24;
  localparam int unsigned POOL_LINES = qps_pool_lines(CFG);
  localparam int unsigned WRITER_W = (NPORTS > 1) ? $clog2(NPORTS) : 1;
  localparam int unsigned FREE_PORTS = 2 * NPORTS;
  localparam int unsigned FREE_COUNT_W = $clog2(FREE_PORTS + 1);
  localparam int unsigned BANK_COUNT_W = $clog2(QPS_BANKS + 1);

  typedef logic [QPS_LINE_BITS-1:0] line_data_t;

  // Writer skids
  line_data_t                    skid_head     [    NPORTS];
  logic       [      NPORTS-1:0] skid_empty;
  logic       [      NPORTS-1:0] skid_full;
  logic       [SKID_COUNT_W-1:0] skid_count    [    NPORTS];
  logic       [      NPORTS-1:0] pending;
  logic       [      NPORTS-1:0] urgent;

  // Allocation
  logic       [   QPS_BANKS-1:0] eligible;
  logic       [   QPS_BANKS-1:0] write_ok;
  logic       [      NPORTS-1:0] place;
  logic       [  QPS_BANK_W-1:0] place_bank    [    NPORTS];
  logic       [   QPS_BANKS-1:0] alloc;
  logic       [    WRITER_W-1:0] alloc_writer  [ QPS_BANKS];

  // Write pipeline
  logic       [      NPORTS-1:0] done_q;
  logic       [  QPS_BANK_W-1:0] done_bank_q   [    NPORTS];
  line_data_t                    data1_q       [    NPORTS];
  line_data_t                    data2_q       [    NPORTS];
  logic       [    WRITER_W-1:0] writer1_q     [ QPS_BANKS];
  logic       [    WRITER_W-1:0] writer2_q     [ QPS_BANKS];

  // Bank interface
  logic       [   QPS_BANKS-1:0] write_next;
  logic       [   QPS_ROW_W-1:0] write_next_row[ QPS_BANKS];
  line_data_t                    bank_wdata    [ QPS_BANKS];
  logic       [   QPS_BANKS-1:0] bank_rgrant;
  logic       [   QPS_ROW_W-1:0] bank_rrow     [ QPS_BANKS];
  line_data_t                    bank_rdata    [ QPS_BANKS];
  logic       [    QPS_ROWS-1:0] free_set      [ QPS_BANKS];
  logic       [    QPS_ROWS-1:0] free_map      [ QPS_BANKS];

  // Read arbitration and pipeline
  logic                          running_q;
  logic                          hold_reads_q;
  logic       [    WRITER_W-1:0] reader_ptr_q;
  logic       [      NPORTS-1:0] reader_late;
  logic       [      NPORTS-1:0] reader_waited_q;
  logic       [  QPS_BANK_W-1:0] rd_bank       [    NPORTS];
  logic       [      NPORTS-1:0] rd_grant;
  logic       [   QPS_BANKS-1:0] read_claim;
  logic       [      NPORTS-1:0] stage_q;
  logic       [  QPS_BANK_W-1:0] stage_bank_q  [    NPORTS];
  logic       [   QPS_ROW_W-1:0] stage_row_q   [    NPORTS];
  logic       [      NPORTS-1:0] rsp1_q;
  logic       [  QPS_BANK_W-1:0] rsp1_bank_q   [    NPORTS];
  logic       [      NPORTS-1:0] rsp2_q;
  logic       [  QPS_BANK_W-1:0] rsp2_bank_q   [    NPORTS];

  // Frees and accounting
  logic       [  FREE_PORTS-1:0] free_valid_q;
  logic       [  QPS_LINE_W-1:0] free_line_q   [FREE_PORTS];
  logic       [FREE_COUNT_W-1:0] free_count_d;
  logic       [FREE_COUNT_W-1:0] free_count_q;
  logic       [    QPS_LINE_W:0] count_q;
  logic       [BANK_COUNT_W-1:0] alloc_count;

  // Pool interface
  logic       [      NPORTS-1:0] pool_grow;
  logic       [      NPORTS-1:0] pool_shrink;
  logic       [             1:0] pool_cls      [    NPORTS];
  logic       [      NPORTS-1:0] pool_grant;

  // Skid buffer per writer
  for (genvar w = 0; w < NPORTS; w++) begin : g_skid
    qps_fifo #(
        .data_t(line_data_t),
        .DEPTH (SKID_DEPTH)
    ) u_skid (
        .clk(clk),
        .rst_n(rst_n),
        .push(line_wr[w].valid),
        .push_data(line_wr[w].data),
        .pop(place[w]),
        .head(skid_head[w]),
        .empty(skid_empty[w]),
        .full(skid_full[w]),
        .count(skid_count[w])
    );

    assign pending[w] = !skid_empty[w];
    assign urgent[w]  = (32'(skid_count[w]) >= 2);
  end

  // Choose banks for the skid heads
  qps_buffer_alloc #(
      .WRITERS(NPORTS),
      .BANKS  (QPS_BANKS)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .pending(pending),
      .urgent(urgent),
      .eligible(write_ok),
      .place(place),
      .place_bank(place_bank),
      .alloc(alloc),
      .alloc_writer(alloc_writer)
  );

  // Carry placed lines to the macro cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
      for (int w = 0; w < NPORTS; w++) done_bank_q[w] <= '0;
      for (int b = 0; b < QPS_BANKS; b++) begin
        writer1_q[b] <= '0;
        writer2_q[b] <= '0;
      end
    end else begin
      done_q <= place;
      for (int w = 0; w < NPORTS; w++) done_bank_q[w] <= place_bank[w];
      for (int b = 0; b < QPS_BANKS; b++) begin
        writer1_q[b] <= alloc_writer[b];
        writer2_q[b] <= writer1_q[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < NPORTS; w++) begin
      if (place[w]) data1_q[w] <= skid_head[w];
      data2_q[w] <= data1_q[w];
    end
  end

  // Report the line of each placed write
  always_comb begin
    for (int w = 0; w < NPORTS; w++) begin
      line_wr_done[w] = '0;
      line_wr_done[w].valid = done_q[w];
      line_wr_done[w].line = {done_bank_q[w], write_next_row[done_bank_q[w]]};
    end
  end

  // Readers on x8 ports come first, because they take a line in every beat
  function automatic logic [NPORTS-1:0] wide_readers();
    logic [NPORTS-1:0] wide = '0;
    for (int r = 0; r < NPORTS; r++) wide[r] = qps_port_width(CFG, r) == QPS_LINE_BITS;
    return wide;
  endfunction

  localparam logic [NPORTS-1:0] WIDE_READER = wide_readers();

  // Accept reads one cycle ahead of their bank
  // An accepted read owns its bank in the macro cycle two cycles later, and the
  // allocator keeps this cycle's writes, which reach the macros then, off that
  // bank. In the cycle after a writer had to wait, reads of banks that can take
  // a write are held back, so the writers keep the bank reserve and their skid
  // bound. A reader refused in the last cycle ranks first, so that two readers
  // walking the banks in step cannot make one of them wait twice in a row.
  always_comb begin
    read_claim = '0;
    for (int r = 0; r < NPORTS; r++) begin
      reader_late[r] = (WRITER_W'(r) >= reader_ptr_q);
      rd_bank[r] = line_rd_req[r].line[QPS_LINE_W-1-:QPS_BANK_W];
    end
    for (int r = 0; r < NPORTS; r++) begin
      rd_grant[r] = running_q && line_rd_req[r].valid && !(hold_reads_q && eligible[rd_bank[r]]);
      for (int v = 0; v < NPORTS; v++) begin
        if (v != r && line_rd_req[v].valid && rd_bank[v] == rd_bank[r]
            && ((reader_waited_q[v] && !reader_waited_q[r])
            || ((reader_waited_q[v] == reader_waited_q[r])
            && ((WIDE_READER[v] && !WIDE_READER[r]) || ((WIDE_READER[v] == WIDE_READER[r])
            && ((reader_late[v] && !reader_late[r])
            || ((v < r) && (reader_late[v] == reader_late[r])))))))) begin
          rd_grant[r] = 1'b0;
        end
      end
      if (rd_grant[r]) read_claim[rd_bank[r]] = 1'b1;
      line_rd_gnt[r] = rd_grant[r];
    end
    write_ok = eligible & ~read_claim;
  end

  // Issue accepted reads to their banks
  always_comb begin
    for (int b = 0; b < QPS_BANKS; b++) begin
      bank_rgrant[b] = 1'b0;
      bank_rrow[b]   = '0;
    end
    for (int r = 0; r < NPORTS; r++) begin
      if (stage_q[r]) begin
        bank_rgrant[stage_bank_q[r]] = 1'b1;
        bank_rrow[stage_bank_q[r]]   = stage_row_q[r];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      hold_reads_q <= 1'b0;
      reader_ptr_q <= '0;
      reader_waited_q <= '0;
      stage_q <= '0;
      rsp1_q <= '0;
      rsp2_q <= '0;
      for (int r = 0; r < NPORTS; r++) begin
        stage_bank_q[r] <= '0;
        rsp1_bank_q[r]  <= '0;
        rsp2_bank_q[r]  <= '0;
      end
    end else begin
      running_q <= 1'b1;
      hold_reads_q <= |(pending & ~place);
      reader_ptr_q <= (reader_ptr_q == WRITER_W'(NPORTS - 1)) ? '0 : reader_ptr_q + 1'b1;
      for (int r = 0; r < NPORTS; r++) reader_waited_q[r] <= line_rd_req[r].valid && !rd_grant[r];
      stage_q <= rd_grant;
      rsp1_q <= stage_q;
      rsp2_q <= rsp1_q;
      for (int r = 0; r < NPORTS; r++) begin
        stage_bank_q[r] <= rd_bank[r];
        rsp1_bank_q[r]  <= stage_bank_q[r];
        rsp2_bank_q[r]  <= rsp1_bank_q[r];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NPORTS; r++) stage_row_q[r] <= line_rd_req[r].line[QPS_ROW_W-1:0];
  end

  // Return read data from the bank read last cycle
  always_comb begin
    for (int r = 0; r < NPORTS; r++) begin
      line_rd_rsp[r] = '0;
      line_rd_rsp[r].valid = rsp2_q[r];
      line_rd_rsp[r].data = bank_rdata[rsp2_bank_q[r]];
    end
  end

  // Register frees, then set bitmap bits
  always_comb begin
    free_count_d = '0;
    for (int p = 0; p < NPORTS; p++) begin
      free_count_d = free_count_d + FREE_COUNT_W'(egress_free[p].valid)
          + FREE_COUNT_W'(ingress_free[p].valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= '0;
      free_count_q <= '0;
      for (int i = 0; i < FREE_PORTS; i++) free_line_q[i] <= '0;
    end else begin
      free_count_q <= free_count_d;
      for (int p = 0; p < NPORTS; p++) begin
        free_valid_q[p] <= egress_free[p].valid;
        free_line_q[p] <= egress_free[p].line;
        free_valid_q[NPORTS+p] <= ingress_free[p].valid;
        free_line_q[NPORTS+p] <= ingress_free[p].line;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < QPS_BANKS; b++) free_set[b] = '0;
    for (int i = 0; i < FREE_PORTS; i++) begin
      if (free_valid_q[i]) begin
        free_set[free_line_q[i][QPS_LINE_W-1-:QPS_BANK_W]][free_line_q[i][QPS_ROW_W-1:0]] = 1'b1;
      end
    end
  end

  // Banks
  for (genvar b = 0; b < QPS_BANKS; b++) begin : g_bank
    assign bank_wdata[b] = data2_q[writer2_q[b]];

    qps_buffer_bank #(
        .ROWS (QPS_ROWS),
        .WIDTH(QPS_LINE_BITS)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .eligible(eligible[b]),
        .alloc(alloc[b]),
        .write_next(write_next[b]),
        .write_next_row(write_next_row[b]),
        .write_data(bank_wdata[b]),
        .read_grant(bank_rgrant[b]),
        .read_row(bank_rrow[b]),
        .read_data(bank_rdata[b]),
        .free_set(free_set[b]),
        .free_map(free_map[b])
    );
  end

  // Count allocated lines
  // count_q lags the bitmap by last cycle's allocations, which are added
  // here from write_next so the decision path carries no counter.
  always_comb begin
    alloc_count = '0;
    for (int b = 0; b < QPS_BANKS; b++) alloc_count = alloc_count + BANK_COUNT_W'(write_next[b]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else count_q <= count_q + (QPS_LINE_W + 1)'(alloc_count) - (QPS_LINE_W + 1)'(free_count_q);
  end

  assign allocated = count_q + (QPS_LINE_W + 1)'(alloc_count);

  // Shared pool
  always_comb begin
    for (int p = 0; p < NPORTS; p++) begin
      pool_grow[p] = pool_req[p].grow;
      pool_shrink[p] = pool_req[p].shrink;
      pool_cls[p] = pool_req[p].cls;
      pool_gnt[p] = pool_grant[p];
    end
  end

  qps_buffer_pool #(
      .PORTS(NPORTS),
      .CLASSES(QPS_CLASSES),
      .POOL_LINES(POOL_LINES),
      .LOW_LINES(POOL_LOW_LINES),
      .HIGH_LINES(POOL_HIGH_LINES)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .grow(pool_grow),
      .shrink(pool_shrink),
      .cls(pool_cls),
      .grant(pool_grant),
      .low(pool_low)
  );

`ifndef SYNTHESIS
  logic [31:0] free_total;
  logic [31:0] skid_total;
  always_comb begin
    free_total = '0;
    skid_total = '0;
    for (int b = 0; b < QPS_BANKS; b++) free_total = free_total + $countones(free_map[b]);
    for (int w = 0; w < NPORTS; w++) skid_total = skid_total + 32'(skid_count[w]);
  end

  // Free plus allocated lines
  assert property (@(posedge clk) disable iff (!rst_n) free_total + 32'(allocated) == QPS_LINES)
  else $error("qps_buffer: %0d free plus %0d allocated lines", free_total, allocated);

  // Bank reserve kept outside every reservation
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(allocated) + skid_total <= QPS_LINES - CFG.bank_reserve)
  else
    $error(
        "qps_buffer: %0d allocated and %0d waiting lines eat into the bank reserve",
        allocated,
        skid_total
    );

  // With the reserve kept, at least three banks can take a line
  assert property (@(posedge clk) disable iff (!rst_n) $countones(eligible) >= 3)
  else $error("qps_buffer: only %0d banks can take a line", $countones(eligible));

  for (genvar w = 0; w < NPORTS; w++) begin : g_writer_checks
    // Skid bound
    assert property (@(posedge clk) disable iff (!rst_n)
        line_wr[w].valid |-> !skid_full[w] || place[w])
    else $error("qps_buffer: skid of writer %0d overflows its bound of %0d lines", w, SKID_DEPTH);
  end

  logic [NPORTS-1:0] req_valid;
  logic [NPORTS-1:0][QPS_LINE_W-1:0] req_line;
  logic [NPORTS-1:0] rsp_valid;
  always_comb begin
    for (int r = 0; r < NPORTS; r++) begin
      req_valid[r] = line_rd_req[r].valid;
      req_line[r]  = line_rd_req[r].line;
      rsp_valid[r] = line_rd_rsp[r].valid;
    end
  end

  for (genvar r = 0; r < NPORTS; r++) begin : g_reader_checks
    assert property (@(posedge clk) disable iff (!rst_n) rd_grant[r] |-> ##QPS_BUF_RD_LAT rsp_valid[r])
    else $error("qps_buffer: read of egress %0d lost its response", r);
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_valid[r] |-> $past(rd_grant[r], QPS_BUF_RD_LAT))
    else $error("qps_buffer: response to egress %0d without a grant", r);
    assert property (@(posedge clk) disable iff (!rst_n) stage_q[r] |-> !write_next[stage_bank_q[r]])
    else $error("qps_buffer: read of egress %0d meets a write in its bank", r);
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[r] && !rd_grant[r] |=> req_valid[r] && req_line[r] == $past(
        req_line[r]
    ))
    else $error("qps_buffer: egress %0d dropped or changed a read before its grant", r);
  end

  for (genvar i = 0; i < FREE_PORTS; i++) begin : g_free_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid_q[i] |-> !free_map[free_line_q[i][QPS_LINE_W-1-:QPS_BANK_W]]
        [free_line_q[i][QPS_ROW_W-1:0]])
    else $error("qps_buffer: free of line %0d, which is free", free_line_q[i]);
    for (genvar j = i + 1; j < FREE_PORTS; j++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          !(free_valid_q[i] && free_valid_q[j] && free_line_q[i] == free_line_q[j]))
      else $error("qps_buffer: line %0d freed twice in one cycle", free_line_q[i]);
    end
  end
`endif

endmodule
