// Ingress header store

module qps_ingress_store
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter type hdr_rd_req_t = qps_hdr_rd_req_t,
    parameter type hdr_rd_rsp_t = qps_hdr_rd_rsp_t,
    parameter type release_t = qps_release_t,
    parameter type line_ref_t = qps_line_ref_t,
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned NSRC = NPORTS + 1,
    localparam int unsigned NENT = qps_port_entries(CFG, PORT),
    localparam int unsigned READER_W = 3,
    localparam int unsigned RET_HDR_W = 2,
    localparam int unsigned RET_DATA_W = 11
) (
    input logic clk,
    input logic rst_n,

    // Entry allocation
    input  qps_class_e                   alloc_cls,
    input  logic                         alloc_take,
    input  logic       [QPS_DCRED_W-1:0] alloc_credits,
    input  logic                         alloc_converted,
    output logic                         alloc_ok,
    output logic       [QPS_ENTRY_W-1:0] alloc_entry,

    // Header RAM write
    input logic                             hdr_wr_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Entry numbers are 7 bits, and a 46-entry store uses 6 of them.
    input logic           [QPS_ENTRY_W-1:0] hdr_wr_entry,
    // verilator lint_on UNUSEDSIGNAL
    input qps_hdr_entry_t                   hdr_wr_data,

    // Readers of an entry, set at enqueue or at the tail
    input logic                   readers_set,
    input logic [QPS_ENTRY_W-1:0] readers_entry,
    input logic [   READER_W-1:0] readers_count,

    // Tail record
    input logic                              tail_valid,
    input logic            [QPS_ENTRY_W-1:0] tail_entry,
    input qps_line_entry_t                   tail_data,

    // Take-back in progress and its result
    input logic                   takeback_hold,
    input logic [QPS_ENTRY_W-1:0] takeback_entry,
    input logic [   READER_W-1:0] takeback_taken,

    // Read port and releases
    input  hdr_rd_req_t hdr_rd_req[NSRC],
    output logic        hdr_rd_gnt[NSRC],
    output hdr_rd_rsp_t hdr_rd_rsp,
    input  release_t    release_in[NSRC],

    // Disposal
    output line_ref_t                                    line_free,
    output logic      [ QPS_CLASSES-1:0][ RET_HDR_W-1:0] return_hdr,
    output logic      [ QPS_CLASSES-1:0][RET_DATA_W-1:0] return_data,
    output logic                                         closed_valid,
    output logic      [  QPS_PORT_W-1:0]                 closed_port,
    output logic      [QPS_HDR_BITS-1:0]                 closed_hdr,
    input  logic                                         closed_ready,

    // Status
    output logic                                    empty,
    output logic [QPS_CLASSES-1:0][QPS_ENTRY_W-1:0] entries_in_use
);

  localparam int unsigned ARB_N = NSRC + 1;
  localparam int unsigned DISPOSER = NSRC;
  localparam int unsigned ADDR_W = $clog2(NENT);
  localparam int unsigned HDR_ENTRY_BITS = $bits(qps_hdr_entry_t);
  localparam int unsigned LINE_ENTRY_BITS = $bits(qps_line_entry_t);

  // Compute the class layout once as localparams. The slang frontend of Yosys
  // does not fold the package functions inside procedural loops, and it would
  // unroll those loops to its limit.
  localparam int unsigned NP_BASE = qps_class_base(CFG, PORT, 32'(QPS_CLS_NP));
  localparam int unsigned CPL_BASE = qps_class_base(CFG, PORT, 32'(QPS_CLS_CPL));
  localparam int unsigned CLASS_BASE[QPS_CLASSES] = '{0, NP_BASE, CPL_BASE};
  localparam int unsigned CLASS_END[QPS_CLASSES] = '{NP_BASE, CPL_BASE, NENT};

  function automatic qps_class_e entry_class(logic [QPS_ENTRY_W-1:0] entry);
    if (32'(entry) >= CPL_BASE) return QPS_CLS_CPL;
    if (32'(entry) >= NP_BASE) return QPS_CLS_NP;
    return QPS_CLS_P;
  endfunction

  // Per-entry state
  logic [NENT-1:0] free_map;
  logic [NENT-1:0] tail_done;
  logic [NENT-1:0] abandoned;
  logic [NENT-1:0] counted;
  logic [NENT-1:0] good;
  logic [NENT-1:0] converted;
  logic [NENT-1:0] disposing;
  logic [READER_W-1:0] readers[NENT];
  logic [QPS_LCOUNT_W-1:0] freed[NENT];
  logic [QPS_LCOUNT_W-1:0] line_count[NENT];
  logic [QPS_DCRED_W-1:0] credits[NENT];

  // Allocate the lowest free entry of the class
  logic [QPS_CLASSES-1:0] class_ok;
  logic [QPS_CLASSES-1:0][QPS_ENTRY_W-1:0] class_pick;

  always_comb begin
    for (int unsigned c = 0; c < QPS_CLASSES; c++) begin
      class_ok[c]   = 1'b0;
      class_pick[c] = '0;
      for (int i = int'(CLASS_END[c]) - 1; i >= int'(CLASS_BASE[c]); i--) begin
        if (free_map[i]) begin
          class_ok[c]   = 1'b1;
          class_pick[c] = QPS_ENTRY_W'(i);
        end
      end
    end
    alloc_ok = class_ok[alloc_cls];
    alloc_entry = class_pick[alloc_cls];
  end

  // Register releases aimed at this store
  release_t release_q[NSRC];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NSRC; i++) release_q[i] <= '0;
    end else begin
      for (int unsigned i = 0; i < NSRC; i++) begin
        release_q[i] <= release_in[i];
        release_q[i].valid <= release_in[i].valid && 32'(release_in[i].store) == PORT;
      end
    end
  end

  // Disposal candidates
  logic [NENT-1:0] ready_map;
  logic [NENT-1:0] fast_map;
  logic fast_pick;
  logic [QPS_ENTRY_W-1:0] fast_entry;
  logic slow_pick;
  logic [QPS_ENTRY_W-1:0] slow_entry;
  logic uncounted_pick;
  logic [QPS_ENTRY_W-1:0] uncounted_entry;
  logic uncounted_later;
  logic [QPS_ENTRY_W-1:0] null_last_entry;

  typedef enum logic [1:0] {
    SLOW_IDLE,
    SLOW_READ,
    SLOW_WAIT
  } slow_state_e;

  slow_state_e slow_state;
  logic fetch_room;
  logic null_room;

  always_comb begin
    for (int unsigned e = 0; e < NENT; e++) begin
      ready_map[e] = !free_map[e] && tail_done[e] && readers[e] == '0 && !disposing[e]
          && !(takeback_hold && 32'(takeback_entry) == e);
      fast_map[e] = freed[e] >= line_count[e] && !(abandoned[e] && good[e]);
    end
    fast_pick = 1'b0;
    fast_entry = '0;
    slow_pick = 1'b0;
    slow_entry = '0;
    uncounted_pick = 1'b0;
    uncounted_entry = '0;
    uncounted_later = 1'b0;
    for (int e = NENT - 1; e >= 0; e--) begin
      if (ready_map[e] && fast_map[e]) begin
        fast_pick  = 1'b1;
        fast_entry = QPS_ENTRY_W'(e);
      end
      if (ready_map[e] && !fast_map[e] && slow_state == SLOW_IDLE) begin
        if (counted[e] && fetch_room) begin
          slow_pick  = 1'b1;
          slow_entry = QPS_ENTRY_W'(e);
        end
        // Rotate past the last nullified pick. A fixed order let a run that reuses entries pass
        // over the highest one until it was held far beyond its bound.
        if (!counted[e] && null_room && (!uncounted_later || e > int'(null_last_entry))) begin
          uncounted_pick  = 1'b1;
          uncounted_entry = QPS_ENTRY_W'(e);
          uncounted_later = e > int'(null_last_entry);
        end
      end
    end

    // Take an entry without credits first, because it holds one of the spares
    if (uncounted_pick) begin
      slow_pick  = 1'b1;
      slow_entry = uncounted_entry;
    end
  end

  // Read arbiter
  // Give the disposer the port in the cycle it asks, so that reader load never stretches a
  // disposal while nullified TLPs hold the spares. It asks in at most one cycle of four.
  logic [ARB_N-1:0] arb_request;
  logic [ARB_N-1:0] arb_grant;
  logic [QPS_ENTRY_W-1:0] slow_cur;
  logic disposer_first;

  assign disposer_first = slow_state == SLOW_READ;

  always_comb begin
    for (int unsigned i = 0; i < NSRC; i++) begin
      arb_request[i] = hdr_rd_req[i].valid && 32'(hdr_rd_req[i].store) == PORT && !disposer_first;
    end
    arb_request[DISPOSER] = disposer_first;
  end

  qps_rr_arb #(
      .N(ARB_N)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(arb_request),
      .advance(1'b1),
      .grant(arb_grant)
  );

  logic read_go;
  // verilator lint_off UNUSEDSIGNAL
  logic [QPS_ENTRY_W-1:0] read_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic [READER_W-1:0] read_reader;

  always_comb begin
    read_go = arb_grant != '0;
    read_entry = '0;
    read_reader = '0;
    for (int unsigned i = 0; i < NSRC; i++) begin
      hdr_rd_gnt[i] = arb_grant[i];
      if (arb_grant[i]) begin
        read_entry  = hdr_rd_req[i].entry;
        read_reader = READER_W'(i);
      end
    end
    if (arb_grant[DISPOSER]) begin
      read_entry  = slow_cur;
      read_reader = READER_W'(DISPOSER);
    end
  end

  // Header and line RAMs
  logic [ HDR_ENTRY_BITS-1:0] hdr_ram_q;
  logic [LINE_ENTRY_BITS-1:0] line_ram_q;

  qps_ram_1r1w #(
      .DEPTH(NENT),
      .WIDTH(HDR_ENTRY_BITS)
  ) u_hdr_ram (
      .clk(clk),
      .read_enable(read_go),
      .read_addr(ADDR_W'(read_entry)),
      .read_data(hdr_ram_q),
      .write_enable(hdr_wr_valid),
      .write_addr(ADDR_W'(hdr_wr_entry)),
      .write_data(hdr_wr_data)
  );

  qps_ram_1r1w #(
      .DEPTH(NENT),
      .WIDTH(LINE_ENTRY_BITS)
  ) u_line_ram (
      .clk(clk),
      .read_enable(read_go),
      .read_addr(ADDR_W'(read_entry)),
      .read_data(line_ram_q),
      .write_enable(tail_valid),
      .write_addr(ADDR_W'(tail_entry)),
      .write_data(tail_data)
  );

  // Read response pipeline
  logic read_p1;
  logic [READER_W-1:0] reader_p1;
  logic final_p1;
  logic slow_rsp;
  logic rsp_valid;
  logic [READER_W-1:0] rsp_reader;
  logic rsp_final;
  qps_hdr_entry_t rsp_hdr;
  qps_line_entry_t rsp_lines;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_p1 <= 1'b0;
      reader_p1 <= '0;
      final_p1 <= 1'b0;
      rsp_valid <= 1'b0;
      rsp_reader <= '0;
      rsp_final <= 1'b0;
      slow_rsp <= 1'b0;
    end else begin
      read_p1 <= read_go;
      reader_p1 <= read_reader;
      // The disposer reads only entries with a final tail, whose state it has already cleared
      final_p1 <= tail_done[ADDR_W'(read_entry)] || arb_grant[DISPOSER];
      rsp_valid <= read_p1 && 32'(reader_p1) != DISPOSER;
      rsp_reader <= reader_p1;
      rsp_final <= final_p1;
      slow_rsp <= read_p1 && 32'(reader_p1) == DISPOSER;
    end
  end

  // Register the RAM data of a read
  always_ff @(posedge clk) begin
    if (read_p1) begin
      rsp_hdr   <= hdr_ram_q;
      rsp_lines <= final_p1 ? qps_line_entry_t'(line_ram_q) : '0;
    end
  end

  always_comb begin
    hdr_rd_rsp = '0;
    hdr_rd_rsp.valid = rsp_valid;
    hdr_rd_rsp.reader = rsp_reader;
    hdr_rd_rsp.final_valid = rsp_final;
    hdr_rd_rsp.hdr = rsp_hdr;
    hdr_rd_rsp.lines = rsp_lines;
  end

  // Slow disposal, fetch stage: read the entry and capture what its disposal needs
  // The entry is freed at its pick. A new TLP can take it in the next cycle at the earliest, and
  // the read and the copy of the entry state happen in that cycle, before the take or the header
  // RAM write of the new TLP lands. A run of nullified TLPs therefore holds entries only until
  // they are picked, and the fetch of the next entry overlaps the line frees of the last one.
  logic slow_grant;
  logic slow_capture;
  logic [QPS_PORT_W-1:0] abandon_port[NENT];
  logic [QPS_LCOUNT_W-1:0] flight_next;
  logic [QPS_LCOUNT_W-1:0] flight_count;
  logic flight_log;
  logic [QPS_PORT_W-1:0] flight_port;
  logic flight_converted;
  logic flight_counted;
  qps_class_e flight_cls;
  logic [QPS_DCRED_W-1:0] flight_credits;
  logic fetched_full;
  logic [QPS_LCOUNT_W-1:0] fetched_next;
  logic [QPS_LCOUNT_W-1:0] fetched_count;
  logic fetched_log;
  logic [QPS_PORT_W-1:0] fetched_port;
  logic [QPS_HDR_BITS-1:0] fetched_hdr;
  logic [QPS_MAX_TLP_LINES-1:0][QPS_LINE_W-1:0] fetched_lines;
  logic fetched_counted;
  qps_class_e fetched_cls;
  logic [QPS_DCRED_W-1:0] fetched_credits;

  assign slow_grant = arb_grant[DISPOSER];
  assign slow_capture = slow_state == SLOW_WAIT && slow_rsp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slow_state <= SLOW_IDLE;
      slow_cur   <= '0;
      null_last_entry <= '0;
    end else begin
      case (slow_state)
        SLOW_IDLE: begin
          if (uncounted_pick) null_last_entry <= uncounted_entry;
          if (slow_pick) begin
            slow_cur   <= slow_entry;
            slow_state <= SLOW_READ;
          end
        end
        SLOW_READ: begin
          if (arb_grant[DISPOSER]) slow_state <= SLOW_WAIT;
        end
        SLOW_WAIT: begin
          if (slow_rsp) slow_state <= SLOW_IDLE;
        end
        default: slow_state <= SLOW_IDLE;
      endcase
    end
  end

  // Copy the entry state at the read, before a new TLP can have changed it
  always_ff @(posedge clk) begin
    if (slow_grant) begin
      flight_next <= freed[ADDR_W'(slow_cur)];
      flight_count <= line_count[ADDR_W'(slow_cur)];
      flight_log <= abandoned[ADDR_W'(slow_cur)] && good[ADDR_W'(slow_cur)];
      flight_port <= abandon_port[ADDR_W'(slow_cur)];
      flight_converted <= converted[ADDR_W'(slow_cur)];
      flight_counted <= counted[ADDR_W'(slow_cur)];
      flight_cls <= entry_class(slow_cur);
      flight_credits <= credits[ADDR_W'(slow_cur)];
    end

    // Hold a counted entry until its drain is free
    if (slow_capture && flight_counted) begin
      fetched_next <= flight_next;
      fetched_count <= flight_count;
      fetched_log <= flight_log;
      fetched_port <= flight_port;
      fetched_counted <= flight_counted;
      fetched_cls <= flight_cls;
      fetched_credits <= flight_credits;
      fetched_hdr <= hdr_rd_rsp.hdr.hdr;
      fetched_hdr[0] <= hdr_rd_rsp.hdr.hdr[0] | flight_converted;
      fetched_lines <= hdr_rd_rsp.lines.lines;
    end
  end

  // Slow disposal, drain stages: free the remaining lines, log a closed port, return the credits
  // A nullified entry skips the hold register and goes to a drain of its own, whose lines take
  // the free port ahead of a counted drain. The counted drain gives way between two lines, so
  // the lines of a closing or stale drain never hold back the nullified TLPs behind them.
  logic drain_busy;
  logic [QPS_LCOUNT_W-1:0] drain_next;
  logic [QPS_LCOUNT_W-1:0] drain_count;
  logic drain_log;
  logic [QPS_MAX_TLP_LINES-1:0][QPS_LINE_W-1:0] drain_lines;
  logic drain_counted;
  qps_class_e drain_cls;
  logic [QPS_DCRED_W-1:0] drain_credits;
  logic drain_left;
  logic drain_free;
  logic drain_finish;
  logic drain_load;
  logic [QPS_LCOUNT_W-1:0] null_next;
  logic [QPS_LCOUNT_W-1:0] null_count;
  logic [QPS_MAX_TLP_LINES-1:0][QPS_LINE_W-1:0] null_lines;
  logic [QPS_LCOUNT_W:0] null_remaining;
  logic null_left;
  logic null_load;
  logic null_last;
  logic null_ends;
  logic queue_valid;
  logic [QPS_LCOUNT_W-1:0] queue_next;
  logic [QPS_LCOUNT_W-1:0] queue_count;
  logic [QPS_MAX_TLP_LINES-1:0][QPS_LINE_W-1:0] queue_lines;
  logic queue_load;
  logic queue_move;

  // Finish only after the record is taken, so that closed_ready does not reach the returns
  always_comb begin
    null_left = null_next < null_count;
    null_last = null_left
        && (QPS_LCOUNT_W + 1)'(null_next) + 1'b1 == (QPS_LCOUNT_W + 1)'(null_count);
    null_ends = !null_left || null_last;
    null_remaining = (QPS_LCOUNT_W + 1)'(null_count - null_next)
        + (queue_valid ? (QPS_LCOUNT_W + 1)'(queue_count - queue_next) : '0);
    null_load = slow_capture && !flight_counted;

    // Queue a capture behind a list still freeing, and move it up as that list frees its last
    // line, so that the free port sees no gap between two nullified TLPs
    queue_move = queue_valid && null_ends;
    queue_load = null_load && (!null_ends || queue_valid);
    drain_left = drain_next < drain_count;
    drain_free = drain_busy && drain_left && !null_left;
    drain_finish = drain_busy && !drain_log
        && (!drain_left || (drain_free
        && (QPS_LCOUNT_W + 1)'(drain_next) + 1'b1 == (QPS_LCOUNT_W + 1)'(drain_count)));
    drain_load = fetched_full && (!drain_busy || drain_finish);
    fetch_room = !fetched_full || drain_load;

    // Only one fetch is in flight, so a free queue slot at the pick is still free at its capture
    null_room = !queue_valid;
  end

  assign closed_valid = drain_busy && drain_log;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetched_full <= 1'b0;
      drain_busy <= 1'b0;
      drain_next <= '0;
      drain_count <= '0;
      drain_log <= 1'b0;
      drain_counted <= 1'b0;
      drain_cls <= QPS_CLS_P;
      drain_credits <= '0;
      null_next <= '0;
      null_count <= '0;
      queue_valid <= 1'b0;
      queue_next <= '0;
      queue_count <= '0;
      line_free <= '0;
    end else begin
      if (slow_capture && flight_counted) fetched_full <= 1'b1;
      else if (drain_load) fetched_full <= 1'b0;

      // Free one line, nullified first
      line_free.valid <= 1'b0;
      if (null_left) begin
        line_free.valid <= 1'b1;
        line_free.line <= null_lines[null_next];
        null_next <= null_next + 1'b1;
      end else if (drain_free) begin
        line_free.valid <= 1'b1;
        line_free.line <= drain_lines[drain_next];
        drain_next <= drain_next + 1'b1;
      end
      if (closed_ready) drain_log <= 1'b0;
      if (drain_finish) drain_busy <= 1'b0;

      if (drain_load) begin
        drain_busy <= 1'b1;
        drain_next <= fetched_next;
        drain_count <= fetched_count;
        drain_log <= fetched_log;
        drain_counted <= fetched_counted;
        drain_cls <= fetched_cls;
        drain_credits <= fetched_credits;
      end

      if (queue_move) begin
        null_next  <= queue_next;
        null_count <= queue_count;
      end else if (null_load && !queue_load) begin
        null_next  <= flight_next;
        null_count <= flight_count;
      end

      if (queue_load) begin
        queue_valid <= 1'b1;
        queue_next  <= flight_next;
        queue_count <= flight_count;
      end else if (queue_move) begin
        queue_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drain_load) begin
      drain_lines <= fetched_lines;
      closed_hdr  <= fetched_hdr;
      closed_port <= fetched_port;
    end
    if (queue_move) null_lines <= queue_lines;
    else if (null_load && !queue_load) null_lines <= hdr_rd_rsp.lines.lines;
    if (queue_load) queue_lines <= hdr_rd_rsp.lines.lines;
  end

  // Fast disposal, one entry per cycle
  logic fast_q;
  logic [QPS_ENTRY_W-1:0] fast_q_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fast_q <= 1'b0;
      fast_q_entry <= '0;
    end else begin
      fast_q <= fast_pick;
      fast_q_entry <= fast_entry;
    end
  end

  // Credits of disposed entries
  always_comb begin
    for (int unsigned c = 0; c < QPS_CLASSES; c++) begin
      return_hdr[c]  = '0;
      return_data[c] = '0;
      if (fast_q && counted[ADDR_W'(fast_q_entry)] && entry_class(
              fast_q_entry
          ) == qps_class_e'(c)) begin
        return_hdr[c]  = return_hdr[c] + 1'b1;
        return_data[c] = return_data[c] + RET_DATA_W'(credits[ADDR_W'(fast_q_entry)]);
      end
      if (drain_finish && drain_counted && drain_cls == qps_class_e'(c)) begin
        return_hdr[c]  = return_hdr[c] + 1'b1;
        return_data[c] = return_data[c] + RET_DATA_W'(drain_credits);
      end
    end
  end

  // Per-entry update
  for (genvar e = 0; e < NENT; e++) begin : g_entry
    logic take;
    logic [READER_W-1:0] hits;
    logic [QPS_LCOUNT_W-1:0] freed_hit;
    logic abandon_hit;
    logic [QPS_PORT_W-1:0] abandon_from;

    assign take = alloc_take && alloc_entry == QPS_ENTRY_W'(e);

    always_comb begin
      hits = '0;
      freed_hit = '0;
      abandon_hit = 1'b0;
      abandon_from = '0;
      for (int unsigned i = 0; i < NSRC; i++) begin
        if (release_q[i].valid && release_q[i].entry == QPS_ENTRY_W'(e)) begin
          hits = hits + 1'b1;
          freed_hit = freed_hit | release_q[i].freed;
          abandon_hit = abandon_hit | release_q[i].abandoned;
          if (release_q[i].abandoned) abandon_from = QPS_PORT_W'(i);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (abandon_hit) abandon_port[e] <= abandon_from;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_map[e] <= 1'b1;
        tail_done[e] <= 1'b0;
        abandoned[e] <= 1'b0;
        counted[e] <= 1'b0;
        good[e] <= 1'b0;
        converted[e] <= 1'b0;
        disposing[e] <= 1'b0;
        readers[e] <= '0;
        freed[e] <= '0;
        line_count[e] <= '0;
        credits[e] <= '0;
      end else begin
        if (take) begin
          free_map[e] <= 1'b0;
          tail_done[e] <= 1'b0;
          abandoned[e] <= 1'b0;
          counted[e] <= 1'b0;
          good[e] <= 1'b0;
          converted[e] <= alloc_converted;
          disposing[e] <= 1'b0;
          readers[e] <= '0;
          freed[e] <= '0;
          line_count[e] <= '0;
          credits[e] <= alloc_credits;
        end else begin
          if (readers_set && readers_entry == QPS_ENTRY_W'(e)) readers[e] <= readers_count - hits;
          else
            readers[e] <= readers[e] - hits
                - ((takeback_hold && takeback_entry == QPS_ENTRY_W'(e)) ? takeback_taken : '0);
          freed[e] <= freed[e] | freed_hit;
          abandoned[e] <= abandoned[e] | abandon_hit;
          if (tail_valid && tail_entry == QPS_ENTRY_W'(e)) begin
            tail_done[e] <= 1'b1;
            counted[e] <= tail_data.state != QPS_TAIL_NULLIFIED;
            good[e] <= tail_data.state == QPS_TAIL_GOOD;
            line_count[e] <= tail_data.count;
          end
          if ((fast_pick && fast_entry == QPS_ENTRY_W'(e))
              || (slow_pick && slow_entry == QPS_ENTRY_W'(e)))
            disposing[e] <= 1'b1;
          if ((fast_q && fast_q_entry == QPS_ENTRY_W'(e))
              || (slow_pick && slow_entry == QPS_ENTRY_W'(e))) begin
            free_map[e]  <= 1'b1;
            tail_done[e] <= 1'b0;
            disposing[e] <= 1'b0;
          end
        end
      end
    end
  end

  // Status
  always_comb begin
    empty = &free_map && slow_state == SLOW_IDLE && !fetched_full && !drain_busy && !null_left
        && !queue_valid;
    for (int unsigned c = 0; c < QPS_CLASSES; c++) begin
      entries_in_use[c] = '0;
      for (int unsigned e = CLASS_BASE[c]; e < CLASS_END[c]; e++)
      entries_in_use[c] = entries_in_use[c] + QPS_ENTRY_W'(!free_map[e]);
    end
  end

`ifndef SYNTHESIS
  // Show the ingress checks the lines of a nullified entry between its pick and its capture
  logic [QPS_LCOUNT_W-1:0] null_flight_lines;

  always_comb begin
    null_flight_lines = '0;
    if (slow_state == SLOW_READ && !counted[ADDR_W'(slow_cur)])
      null_flight_lines = line_count[ADDR_W'(slow_cur)] - freed[ADDR_W'(slow_cur)];
    if (slow_state == SLOW_WAIT && !flight_counted) null_flight_lines = flight_count - flight_next;
  end

  for (genvar e = 0; e < NENT; e++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n)
        (fast_q && fast_q_entry == QPS_ENTRY_W'(e)) |-> !free_map[e])
    else $error("qps_ingress_store: double free of entry %0d", e);
    assert property (@(posedge clk) disable iff (!rst_n)
        g_entry[e].hits != '0 |-> !free_map[e] && g_entry[e].hits <= readers[e])
    else $error("qps_ingress_store: release of entry %0d without a reader", e);
    assert property (@(posedge clk) disable iff (!rst_n)
        (g_entry[e].hits != '0 && readers[e] > 1) |-> g_entry[e].freed_hit == '0)
    else $error("qps_ingress_store: lines freed by a reader of a shared entry %0d", e);
    assert property (@(posedge clk) disable iff (!rst_n)
        (tail_valid && tail_entry == QPS_ENTRY_W'(e)) |-> !free_map[e] && !tail_done[e])
    else $error("qps_ingress_store: tail of entry %0d not held", e);
  end
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> alloc_ok)
  else $error("qps_ingress_store: allocation without a free entry");
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fast_q && slow_pick && fast_q_entry == slow_entry))
  else $error("qps_ingress_store: entry disposed twice");
  assert property (@(posedge clk) disable iff (!rst_n)
      (slow_capture && flight_counted) |-> !fetched_full)
  else $error("qps_ingress_store: slow fetch captured over a held entry");
  assert property (@(posedge clk) disable iff (!rst_n)
      (slow_capture && !flight_counted) |-> !queue_valid || null_ends)
  else $error("qps_ingress_store: nullified fetch captured over a busy drain");
  assert property (@(posedge clk) disable iff (!rst_n) queue_valid |-> null_left)
  else $error("qps_ingress_store: queued nullified lines behind an idle drain");
  assert property (@(posedge clk) disable iff (!rst_n) null_left |-> !drain_free)
  else $error("qps_ingress_store: counted line freed ahead of a nullified one");
  assert property (@(posedge clk) disable iff (!rst_n)
      slow_state == SLOW_READ |-> arb_grant[DISPOSER])
  else $error("qps_ingress_store: slow disposal waited for the read port");
`endif

endmodule
