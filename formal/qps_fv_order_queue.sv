// Order queue formal harness

module qps_fv_order_queue
  import qps_pkg::*;
#(
    localparam qps_fc_t FC_UP = '{ph: 8'd0, nph: 8'd0, cplh: 8'd0, pd: 12'd8, npd: 12'd4, cpld: 12'd8},
    localparam qps_fc_t FC_DOWN = '{ph: 8'd1, nph: 8'd0, cplh: 8'd1, pd: 12'd4, npd: 12'd4, cpld: 12'd4},
    localparam qps_cfg_t CFG = '{
        num_down: 1,
        down_width: 256,
        down_lanes: 4,
        p2p_enable: 1'b0,
        up_credits: FC_UP,
        down_credits: FC_DOWN,
        data_credit_growth: 0,
        bank_reserve: 0,
        nullify_reserve_x8: 0,
        nullify_reserve_x4: 0,
        gen_msg_entries: 2,
        rx_gap_limit: 64,
        stall_timeout: 64,
        log_depth: 1
    },
    parameter int unsigned PORT = 1,
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned NSRC = NPORTS + 1
) (
    input logic                               clk,
    input logic                               rst_n,
    input qps_enq_t                           enq_in      [  NSRC],
    input qps_takeback_req_t                  takeback_req[NPORTS],
    input logic              [QPS_CLASSES-1:0] pop         [  NSRC],
    input logic                                port_open
);

  qps_takeback_rsp_t                   takeback_rsp [NPORTS];
  logic              [QPS_CLASSES-1:0] head_valid   [  NSRC];
  qps_token_t                          head_token   [  NSRC][QPS_CLASSES];
  logic              [QPS_CLASSES-1:0] head_order_ok[  NSRC];
  logic              [QPS_CLASSES-1:0] head_removed [  NSRC];
  logic                                empty;
  logic                                fresh;
  logic              [QPS_CLASSES-1:0] stale_queued [  NSRC];
  logic                                open_q;

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Narrow the token fields that the queue only carries. The queue treats
  // every value of these fields alike, so small domains keep the proof short.
  for (genvar s = 0; s < NSRC; s++) begin : g_domain
    always_comb begin
      assume (enq_in[s].token.data_credits == '0);
      assume (enq_in[s].token.lines == '0);
      assume (!enq_in[s].token.shared && !enq_in[s].token.intx);
      assume (!enq_in[s].token.stale_ca);
      assume (enq_in[s].token.entry[QPS_ENTRY_W-1:2] == '0);
      assume (enq_in[s].token.id_hash[QPS_ID_HASH_W-1:1] == '0);
    end
  end
  // Stamp tokens queued while the port is closed as stale, and reopen the
  // port only when no fresh token is left, as the egress does
  always_ff @(posedge clk) open_q <= port_open;

  for (genvar s = 0; s < NSRC; s++) begin : g_stamp
    always_comb if (enq_in[s].valid) assume (enq_in[s].token.stale == !port_open);
  end

  always @(posedge clk) if (rst_n && started && port_open && !open_q) assume (!fresh);

  // Keep every path but one idle when a task names a single source
`ifdef QPS_FV_SOURCE
  for (genvar s = 0; s < NSRC; s++) begin : g_idle
    if (s != `QPS_FV_SOURCE) begin : g_other
      always_comb assume (!enq_in[s].valid);
    end
  end
`endif

  // Leave one class idle when a task names it
`ifdef QPS_FV_IDLE_CLASS
  for (genvar s = 0; s < NSRC; s++) begin : g_idle_class
    always_comb assume (!(enq_in[s].valid && enq_in[s].cls == qps_class_e'(`QPS_FV_IDLE_CLASS)));
  end
`endif

  for (genvar s = 0; s < NPORTS; s++) begin : g_takeback_domain
    always_comb assume (takeback_req[s].entry[QPS_ENTRY_W-1:2] == '0);
  end

  qps_order_queue #(
      .CFG (CFG),
      .PORT(PORT),
      .DEPTH_LIMIT(2)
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

  qps_order_queue_props #(
      .CFG (CFG),
      .PORT(PORT),
      .DEPTH_LIMIT(2)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .enq_in(enq_in),
      .takeback_req(takeback_req),
      .takeback_rsp(takeback_rsp),
      .pop(pop),
      .head_valid(head_valid),
      .head_token(head_token),
      .head_order_ok(head_order_ok),
      .fresh(fresh),
      .stale_queued(stale_queued)
  );

  // Check that an open port pops a fresh head only after every stale token of its FIFO
  for (genvar s = 0; s < NSRC; s++) begin : g_stale
    for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_class
      always @(posedge clk)
        if (rst_n) stale_first: assert (!(port_open && pop[s][c] && !head_token[s][c].stale)
            || !stale_queued[s][c]);
    end
  end

endmodule
