// Egress scheduler

module qps_egress_sched
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter type token_t = qps_token_t,
    parameter type live_t = qps_live_t,
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned NSRC = NPORTS + 1
) (
    input logic clk,
    input logic rst_n,

    // Queue heads
    input  logic   [QPS_CLASSES-1:0] head_valid   [NSRC],
    input  token_t                   head_token   [NSRC][QPS_CLASSES],
    input  logic   [QPS_CLASSES-1:0] head_order_ok[NSRC],
    input  logic   [QPS_CLASSES-1:0] head_removed [NSRC],
    output logic   [QPS_CLASSES-1:0] pop          [NSRC],

    // Picked token
    output logic                       pick_valid,
    output logic                       pick_drain,
    output logic       [QPS_SRC_W-1:0] pick_src,
    output qps_class_e                 pick_cls,
    output token_t                     pick_token,

    // Mode and room
    input logic open,
    input logic closing,
    input logic room,

    // Source progress and link rates
    input live_t                        live_in   [NPORTS],
    input logic  [            3:0]      link_speed[NPORTS],
    input logic  [            5:0]      link_width[NPORTS],
    input logic  [QPS_MAX_SRC-1:0][7:0] weights,

    // Partner credits
    input qps_fc_t                       fc_limit,
    input qps_fc_inf_t                   fc_inf,
    input logic                          fc_limit_valid,
    input logic                          restore_valid,
    input qps_class_e                    restore_cls,
    input logic        [QPS_DCRED_W-1:0] restore_data
);

  localparam int unsigned GEN = NSRC - 1;
  localparam int unsigned FLAT = NSRC * QPS_CLASSES;
  localparam int unsigned DEFICIT_W = 16;
  localparam int unsigned QUANTUM_SHIFT = 5;
  localparam int unsigned MAX_TLP_CREDITS = QPS_MAX_PAYLOAD_BYTES / 16;
  localparam logic signed [DEFICIT_W-1:0] DEFICIT_MIN = -(1 <<< (DEFICIT_W - 2));

  localparam int unsigned RATE_W = 9;
  localparam int unsigned LINE_PACE = QPS_LINE_BITS / qps_port_width(CFG, PORT);
  localparam int unsigned SOP_LINES = qps_sop_lines(qps_port_width(CFG, PORT));

  // Credit comparison of the specification
  function automatic logic hdr_fits(logic [7:0] limit, logic [7:0] consumed, logic [7:0] need);
    logic [7:0] left = limit - consumed - need;
    return left <= 8'd128;
  endfunction

  function automatic logic data_fits(logic [11:0] limit, logic [11:0] consumed, logic [11:0] need);
    logic [11:0] left = limit - consumed - need;
    return left <= 12'd2048;
  endfunction

  // Line rate of one lane in 1/256 line per cycle at 575 MHz, rounded down
  function automatic logic [4:0] lane_rate(logic [3:0] speed);
    case (speed)
      4'd1: return 5'd1;
      4'd2: return 5'd3;
      4'd3: return 5'd6;
      4'd4: return 5'd13;
      4'd5: return 5'd27;
      default: return 5'd0;
    endcase
  endfunction

  function automatic logic [RATE_W-1:0] link_rate(logic [3:0] speed, logic [5:0] width);
    logic [RATE_W-1:0] rate = '0;
    for (int b = 0; b < 5; b++) if (width[b]) rate = RATE_W'(lane_rate(speed)) << b;
    return rate;
  endfunction

  // Registered partner limits
  qps_fc_t                       limit_q;
  qps_fc_inf_t                   inf_q;
  logic                          limit_valid_q;
  logic        [            7:0] hdr_consumed  [QPS_CLASSES];
  logic        [           11:0] data_consumed [QPS_CLASSES];
  logic        [            7:0] hdr_limit     [QPS_CLASSES];
  logic        [           11:0] data_limit    [QPS_CLASSES];
  logic        [QPS_CLASSES-1:0] hdr_inf;
  logic        [QPS_CLASSES-1:0] data_inf;

  always_comb begin
    hdr_limit[QPS_CLS_P] = limit_q.ph;
    hdr_limit[QPS_CLS_NP] = limit_q.nph;
    hdr_limit[QPS_CLS_CPL] = limit_q.cplh;
    data_limit[QPS_CLS_P] = limit_q.pd;
    data_limit[QPS_CLS_NP] = limit_q.npd;
    data_limit[QPS_CLS_CPL] = limit_q.cpld;
    hdr_inf = {inf_q.cplh, inf_q.nph, inf_q.ph};
    data_inf = {inf_q.cpld, inf_q.npd, inf_q.pd};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= '0;
      inf_q <= '0;
      limit_valid_q <= 1'b0;
    end else begin
      limit_q <= fc_limit;
      inf_q <= fc_inf;
      limit_valid_q <= fc_limit_valid;
    end
  end

  // Start thresholds of each source, two register stages from the link state
  // A TLP of n lines may start with
  // floor(((n - 1) * LINE_PACE + min(n, SOP_LINES)) * rate / 256)
  // of them missing. The egress takes a line every LINE_PACE cycles, and a line
  // listed after the start reaches the beat stage two cycles sooner than the
  // first one, of which one cycle is kept for a write or read that waits. The
  // sop also waits for min(n, SOP_LINES) lines, which arrive at most one per
  // cycle, and that adds min(n, SOP_LINES) - 1 cycles.
  logic [RATE_W-1:0] rate_q[NPORTS];
  logic [QPS_MAX_TLP_LINES:1][QPS_LCOUNT_W-1:0] start_lines[NPORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q <= '{default: '0};
      for (int s = 0; s < NPORTS; s++)
      for (int n = 1; n <= QPS_MAX_TLP_LINES; n++) start_lines[s][n] <= QPS_LCOUNT_W'(n);
    end else begin
      for (int s = 0; s < NPORTS; s++) begin
        rate_q[s] <= link_rate(link_speed[s], link_width[s]);
        for (int n = 1; n <= QPS_MAX_TLP_LINES; n++) begin
          logic [RATE_W+4:0] span;
          logic [RATE_W+4:0] missing;
          span = (RATE_W + 5)'((n - 1) * LINE_PACE + ((n < SOP_LINES) ? n : SOP_LINES))
              * (RATE_W + 5)'(rate_q[s]);
          missing = span >> 8;
          if (missing >= (RATE_W + 5)'(n - 1)) start_lines[s][n] <= QPS_LCOUNT_W'(1);
          else start_lines[s][n] <= QPS_LCOUNT_W'(n) - QPS_LCOUNT_W'(missing);
        end
      end
    end
  end

  // Eligibility of every head, registered
  logic       [QPS_CLASSES-1:0] elig_q        [NSRC];
  logic       [QPS_CLASSES-1:0] covers_two_q;
  logic                         granted_q;
  qps_class_e                   granted_cls_q;

  // The function reads only a few fields of the token and the live context
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic data_ready(int unsigned src, token_t token, live_t live,
                                      logic [QPS_MAX_TLP_LINES:1][QPS_LCOUNT_W-1:0] start);
    if (token.lines == '0 || src >= NPORTS) return 1'b1;
    if (!live.active || live.entry != token.entry) return 1'b1;
    case (live.state)
      QPS_TAIL_OPEN: return live.count >= start[token.lines];
      QPS_TAIL_GOOD: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elig_q <= '{default: '0};
      covers_two_q <= '0;
    end else begin
      for (int c = 0; c < QPS_CLASSES; c++) begin
        covers_two_q[c] <= (hdr_inf[c] || hdr_fits(hdr_limit[c], hdr_consumed[c], 8'd2)) &&
            (data_inf[c] || data_fits(data_limit[c], data_consumed[c], 12'(2 * MAX_TLP_CREDITS)));
      end
      for (int s = 0; s < NSRC; s++) begin
        for (int c = 0; c < QPS_CLASSES; c++) begin
          logic credit_ok;
          logic ready;
          credit_ok = (hdr_inf[c] || hdr_fits(hdr_limit[c], hdr_consumed[c], 8'd1)) &&
              (data_inf[c] ||
               data_fits(data_limit[c], data_consumed[c], 12'(head_token[s][c].data_credits)));
          ready = data_ready(s, head_token[s][c], live_in[(s<NPORTS)?s : 0],
                             start_lines[(s<NPORTS)?s : 0]);
          elig_q[s][c] <= open && limit_valid_q && head_valid[s][c] && !pop[s][c]
              && !head_removed[s][c] && !head_token[s][c].stale && head_order_ok[s][c]
              && credit_ok && ready;
        end
      end
    end
  end

  // A class granted last cycle is eligible only if its credits covered two TLPs
  logic [QPS_CLASSES-1:0] elig     [NSRC];
  logic [       NSRC-1:0] src_req;
  logic [     NPORTS-1:0] port_req;

  always_comb begin
    for (int s = 0; s < NSRC; s++) begin
      for (int c = 0; c < QPS_CLASSES; c++) begin
        elig[s][c] = elig_q[s][c] && open
            && !(granted_q && granted_cls_q == qps_class_e'(c) && !covers_two_q[c]);
      end
      src_req[s] = |elig[s];
    end
    port_req = src_req[NPORTS-1:0];
  end

  // Deficit-weighted round robin among ports, generator first
  logic signed [DEFICIT_W-1:0] deficit      [NPORTS];
  logic        [   NPORTS-1:0] positive;
  logic        [   NPORTS-1:0] port_pref;
  logic        [   NPORTS-1:0] port_grant;
  logic        [     NSRC-1:0] src_grant;
  logic                        gen_first;
  logic                        pick_open;
  logic                        pick_stale;
  logic                        replenish_q;
  logic                        cost_valid_q;
  logic        [QPS_SRC_W-1:0] cost_src_q;
  logic        [DEFICIT_W-1:0] cost_q;

  always_comb begin
    for (int s = 0; s < NPORTS; s++) positive[s] = deficit[s] > 0;
    port_pref = ((port_req & positive) != '0) ? (port_req & positive) : port_req;
    gen_first = src_req[GEN];
    src_grant = gen_first ? (NSRC'(1) << GEN) : NSRC'(port_grant);
    pick_open = open && room && (src_req != '0) && !pick_stale;
  end

  qps_rr_arb #(
      .N(NPORTS)
  ) u_port_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(port_pref),
      .advance(pick_open && !gen_first),
      .grant(port_grant)
  );

  // Round robin among the classes of each source
  logic [QPS_CLASSES-1:0] cls_grant[NSRC];

  for (genvar s = 0; s < NSRC; s++) begin : g_cls_arb
    qps_rr_arb #(
        .N(QPS_CLASSES)
    ) u_cls_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(elig[s]),
        .advance(pick_open && src_grant[s]),
        .grant(cls_grant[s])
    );
  end

  // Drain one token per cycle while the port is closed, and stale heads while it is open. An
  // open port alternates stale and fresh picks when it has both, so that neither waits long.
  logic [FLAT-1:0] drain_req;
  logic [FLAT-1:0] drain_grant;
  logic            pick_closed;
  logic            stale_turn;

  always_comb begin
    for (int s = 0; s < NSRC; s++)
    for (int c = 0; c < QPS_CLASSES; c++)
    drain_req[s*QPS_CLASSES+c] = head_valid[s][c] && (closing || head_token[s][c].stale);
    pick_closed = closing && room && (drain_req != '0);
    pick_stale = open && room && (drain_req != '0) && (src_req == '0 || stale_turn);
  end

  qps_rr_arb #(
      .N(FLAT)
  ) u_drain_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(drain_req),
      .advance(pick_closed || pick_stale),
      .grant(drain_grant)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stale_turn <= 1'b0;
    else if (pick_stale) stale_turn <= 1'b0;
    else if (pick_open) stale_turn <= 1'b1;
  end

  // Pop and the picked token
  logic [QPS_CLASSES-1:0] pick_of_cls;
  logic [QPS_DCRED_W-1:0] pick_data   [QPS_CLASSES];

  always_comb begin
    pick_valid = pick_open || pick_closed || pick_stale;
    pick_drain = !pick_open;
    pick_src = '0;
    pick_cls = QPS_CLS_P;
    pick_token = '0;
    pick_of_cls = '0;
    for (int c = 0; c < QPS_CLASSES; c++) pick_data[c] = '0;
    for (int s = 0; s < NSRC; s++) begin
      for (int c = 0; c < QPS_CLASSES; c++) begin
        pop[s][c] = pick_open ? (src_grant[s] && cls_grant[s][c])
            : ((pick_closed || pick_stale) && drain_grant[s*QPS_CLASSES+c]);
        if (pop[s][c]) begin
          pick_src   = QPS_SRC_W'(s);
          pick_cls   = qps_class_e'(c);
          pick_token = pick_token | head_token[s][c];
        end
        if (pick_open && pop[s][c]) begin
          pick_of_cls[c] = 1'b1;
          pick_data[c]   = pick_data[c] | head_token[s][c].data_credits;
        end
      end
    end
  end

  // Consume credits at the pick, restore them on nullify and unwind
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_consumed <= '{default: '0};
      data_consumed <= '{default: '0};
      granted_q <= 1'b0;
      granted_cls_q <= QPS_CLS_P;
    end else begin
      granted_q <= pick_open;
      granted_cls_q <= pick_cls;
      for (int c = 0; c < QPS_CLASSES; c++) begin
        logic restore_here;
        restore_here = restore_valid && restore_cls == qps_class_e'(c);
        if (!fc_limit_valid) begin
          hdr_consumed[c]  <= '0;
          data_consumed[c] <= '0;
        end else begin
          hdr_consumed[c] <= hdr_consumed[c] + 8'(pick_of_cls[c]) - 8'(restore_here);
          data_consumed[c] <= data_consumed[c] + 12'(pick_data[c])
              - (restore_here ? 12'(restore_data) : 12'd0);
        end
      end
    end
  end

  // Charge the picked port a cycle later and refill when no port had credit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit <= '{default: '0};
      replenish_q <= 1'b0;
      cost_valid_q <= 1'b0;
      cost_src_q <= '0;
      cost_q <= '0;
    end else begin
      replenish_q <= pick_open && !gen_first && ((port_req & positive) == '0);
      cost_valid_q <= pick_open && !gen_first;
      cost_src_q <= pick_src;
      cost_q <= DEFICIT_W'(pick_token.data_credits) + 1'b1;
      for (int s = 0; s < NPORTS; s++) begin
        logic signed [DEFICIT_W+1:0] sum;
        logic [7:0] weight;
        weight = (weights[s] == '0) ? 8'd1 : weights[s];
        sum = (DEFICIT_W + 2)'(deficit[s]);
        if (replenish_q && deficit[s] <= 0) sum = sum + ((DEFICIT_W + 2)'(weight) << QUANTUM_SHIFT);
        if (cost_valid_q && cost_src_q == QPS_SRC_W'(s)) sum = sum - (DEFICIT_W + 2)'(cost_q);
        if (sum < (DEFICIT_W + 2)'(DEFICIT_MIN)) deficit[s] <= DEFICIT_MIN;
        else deficit[s] <= DEFICIT_W'(sum);
      end
    end
  end

`ifndef SYNTHESIS
  logic [FLAT-1:0] pop_flat;
  logic [FLAT-1:0] valid_flat;
  always_comb begin
    for (int s = 0; s < NSRC; s++) begin
      for (int c = 0; c < QPS_CLASSES; c++) begin
        pop_flat[s*QPS_CLASSES+c]   = pop[s][c];
        valid_flat[s*QPS_CLASSES+c] = head_valid[s][c];
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop_flat))
  else $error("qps_egress_sched: more than one pick in a cycle");
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> (pop_flat & ~valid_flat) == '0)
  else $error("qps_egress_sched: pick of an empty FIFO");
  assert property (@(posedge clk) disable iff (!rst_n) !(open && closing))
  else $error("qps_egress_sched: open and closing together");
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid && pick_token.stale |-> pick_drain)
  else $error("qps_egress_sched: stale token picked for the link");
  assert property (@(posedge clk) disable iff (!rst_n) pick_of_cls != '0 |-> !pick_token.stale)
  else $error("qps_egress_sched: stale token consumed partner credits");
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid && pick_drain && open |-> pick_token.stale)
  else $error("qps_egress_sched: fresh token drained from an open port");
  for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_credit_check
    // At the pick the TLP fits the partner's limit by the credit formula
    assert property (@(posedge clk) disable iff (!rst_n)
        pick_open && pick_cls == qps_class_e'(c) && fc_limit_valid |->
        (hdr_inf[c] || hdr_fits(
        hdr_limit[c], hdr_consumed[c], 8'd1
    )) && (data_inf[c] || data_fits(
        data_limit[c], data_consumed[c], 12'(pick_token.data_credits)
    )))
    else $error("qps_egress_sched: pick beyond the partner's credits");
  end
`endif

endmodule
