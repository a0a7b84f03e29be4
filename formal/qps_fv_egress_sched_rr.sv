// Egress scheduler round-robin formal harness

module qps_fv_egress_sched_rr
  import qps_pkg::*;
#(
    parameter int unsigned DECISIONS = 5,
    parameter int unsigned MAX_WEIGHT = 1,
    parameter int unsigned MIN_DATA_CREDITS = 0,
    localparam qps_fc_t FC_UP = '{ph: 8'd4, nph: 8'd2, cplh: 8'd4, pd: 12'd8, npd: 12'd4, cpld: 12'd8},
    localparam qps_fc_t FC_DOWN = '{ph: 8'd2, nph: 8'd2, cplh: 8'd2, pd: 12'd4, npd: 12'd4, cpld: 12'd4},
    localparam qps_cfg_t CFG = '{
        num_down: 2,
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
    localparam int unsigned PORT = 0,
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned NSRC = NPORTS + 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic        [QPS_CLASSES-1:0]       head_valid   [NSRC],
    input qps_token_t                          head_token   [NSRC][QPS_CLASSES],
    input logic        [QPS_CLASSES-1:0]       head_order_ok[NSRC],
    input logic        [QPS_CLASSES-1:0]       head_removed [NSRC],
    input logic                                open,
    input logic                                room,
    input qps_live_t                           live_in      [NPORTS],
    input logic        [            3:0]       link_speed   [NPORTS],
    input logic        [            5:0]       link_width   [NPORTS],
    input logic        [QPS_MAX_SRC-1:0][7:0]  weights,
    input qps_fc_t                             fc_limit,
    input logic                                fc_limit_valid
);

  logic       [QPS_CLASSES-1:0] pop[NSRC];
  logic                         pick_valid;
  logic                         pick_drain;
  logic       [  QPS_SRC_W-1:0] pick_src;
  qps_class_e                   pick_cls;
  qps_token_t                   pick_token;

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // The partner advertises infinite credits, so eligibility rests on the heads alone. The
  // credit checks of the scheduler are proved by the bounded task of the one-port harness.
  localparam qps_fc_inf_t INFINITE = '1;

  // Keep the heads to the paths toward the upstream port, under the queue contract
  logic [QPS_CLASSES-1:0] was_valid[NSRC];
  logic [QPS_CLASSES-1:0] was_popped[NSRC];
  logic [QPS_CLASSES-1:0] was_removed[NSRC];
  qps_token_t was_token[NSRC][QPS_CLASSES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      was_valid <= '{default: '0};
      was_popped <= '{default: '0};
      was_removed <= '{default: '0};
    end else begin
      was_valid <= head_valid;
      was_popped <= pop;
      was_removed <= head_removed;
    end
  end

  always_ff @(posedge clk) was_token <= head_token;

  for (genvar s = 0; s < NSRC; s++) begin : g_paths
    for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_class
      if (qps_path_depth(CFG, s, PORT, c) == 0) begin : g_absent
        always_comb assume (!head_valid[s][c] && !head_removed[s][c] && !head_order_ok[s][c]);
      end
      always_comb begin
        assume (head_token[s][c].data_credits <= QPS_DCRED_W'(QPS_MAX_PAYLOAD_BYTES / 16));
        if (s < NPORTS) assume (32'(head_token[s][c].data_credits) >= MIN_DATA_CREDITS);
        if (rst_n) begin
          if (was_valid[s][c] && !was_popped[s][c] && !was_removed[s][c])
            assume (head_valid[s][c] && head_token[s][c] == was_token[s][c]);
          if (head_removed[s][c]) assume (!pop[s][c]);
        end
      end
    end
  end

  // Limit the arbitration weights, and keep the heads' lines in the store. A TLP still arriving
  // only delays its head's eligibility, which the bound takes as given.
  for (genvar s = 0; s < NPORTS; s++) begin : g_sources
    always_comb assume (32'(weights[s]) <= MAX_WEIGHT && !live_in[s].active);
  end

  qps_egress_sched #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid(head_valid),
      .head_token(head_token),
      .head_order_ok(head_order_ok),
      .head_removed(head_removed),
      .pop(pop),
      .pick_valid(pick_valid),
      .pick_drain(pick_drain),
      .pick_src(pick_src),
      .pick_cls(pick_cls),
      .pick_token(pick_token),
      .open(open),
      .closing(!open),
      .room(room),
      .live_in(live_in),
      .link_speed(link_speed),
      .link_width(link_width),
      .weights(weights),
      .fc_limit(fc_limit),
      .fc_inf(INFINITE),
      .fc_limit_valid(fc_limit_valid),
      .restore_valid(1'b0),
      .restore_cls(QPS_CLS_P),
      .restore_data('0)
  );

  // Keep every deficit within one quantum, which holds the induction together
  for (genvar s = 0; s < NPORTS; s++) begin : g_deficit
    always @(posedge clk) begin
      if (rst_n) deficit_ceiling: assert ($signed(u_dut.deficit[s]) <= $signed(17'(MAX_WEIGHT << 5)));
    end
  end

  qps_egress_sched_rr_props #(
      .CFG      (CFG),
      .PORT     (PORT),
      .DECISIONS(DECISIONS)
  ) u_rr_props (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid(head_valid),
      .head_token(head_token),
      .head_order_ok(head_order_ok),
      .head_removed(head_removed),
      .pop(pop),
      .pick_valid(pick_valid),
      .pick_drain(pick_drain),
      .pick_src(pick_src),
      .pick_cls(pick_cls),
      .pick_token(pick_token),
      .open(open),
      .room(room),
      .live_in(live_in),
      .weights(weights),
      .fc_limit(fc_limit),
      .fc_inf(INFINITE),
      .fc_limit_valid(fc_limit_valid),
      .restore_valid(1'b0),
      .restore_cls(QPS_CLS_P),
      .restore_data('0)
  );

endmodule
