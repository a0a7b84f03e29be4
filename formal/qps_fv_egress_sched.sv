// Egress scheduler formal harness

module qps_fv_egress_sched
  import qps_pkg::*;
#(
    localparam qps_fc_t FC_UP = '{ph: 8'd4, nph: 8'd2, cplh: 8'd4, pd: 12'd8, npd: 12'd4, cpld: 12'd8},
    localparam qps_fc_t FC_DOWN = '{ph: 8'd2, nph: 8'd2, cplh: 8'd2, pd: 12'd4, npd: 12'd4, cpld: 12'd4},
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
    input qps_fc_t                             partner_init,
    input logic        [QPS_CLASSES-1:0][ 1:0] partner_return_hdr,
    input logic        [QPS_CLASSES-1:0][ 5:0] partner_return_data,
    input qps_fc_inf_t                         fc_inf,
    input logic                                fc_limit_valid,
    input logic                                restore_valid,
    input qps_class_e                          restore_cls,
    input logic        [QPS_DCRED_W-1:0]       restore_data
);

  logic       [QPS_CLASSES-1:0] pop[NSRC];
  logic                         pick_valid;
  logic                         pick_drain;
  logic       [  QPS_SRC_W-1:0] pick_src;
  qps_class_e                   pick_cls;
  qps_token_t                   pick_token;

  // Partner that returns only credits of TLPs it has received
  logic [7:0] limit_hdr[QPS_CLASSES];
  logic [11:0] limit_data[QPS_CLASSES];
  logic [7:0] init_hdr[QPS_CLASSES];
  logic [11:0] init_data[QPS_CLASSES];
  qps_fc_t fc_limit;

  assign fc_limit = '{
          ph: limit_hdr[0],
          nph: limit_hdr[1],
          cplh: limit_hdr[2],
          pd: limit_data[0],
          npd: limit_data[1],
          cpld: limit_data[2]
      };

  for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_partner
    logic [7:0] hdr_out;
    logic [11:0] data_out;
    logic restored;
    assign restored = restore_valid && restore_cls == qps_class_e'(c);
    assign hdr_out = u_props.hdr_consumed[c] - (limit_hdr[c] - init_hdr[c]);
    assign data_out = u_props.data_consumed[c] - (limit_data[c] - init_data[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        limit_hdr[c] <= '0;
        limit_data[c] <= '0;
        init_hdr[c] <= '0;
        init_data[c] <= '0;
      end else if (!fc_limit_valid) begin
        limit_hdr[c] <= qps_hdr_credits(partner_init, c);
        limit_data[c] <= qps_data_credits(partner_init, c);
        init_hdr[c] <= qps_hdr_credits(partner_init, c);
        init_data[c] <= qps_data_credits(partner_init, c);
      end else begin
        limit_hdr[c] <= limit_hdr[c] + 8'(partner_return_hdr[c]);
        limit_data[c] <= limit_data[c] + 12'(partner_return_data[c]);
      end
    end

    always_comb begin
      if (rst_n) begin
        assume (qps_hdr_credits(partner_init, c) <= 127);
        assume (qps_data_credits(partner_init, c) <= 2047);
        assume (!fc_limit_valid || 9'(partner_return_hdr[c]) + 9'(restored) <= 9'(hdr_out));
        assume (!fc_limit_valid
                || 13'(partner_return_data[c]) + (restored ? 13'(restore_data) : '0) <= 13'(data_out));
      end
    end
  end

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Keep the heads to the paths that exist toward the upstream port
  for (genvar s = 0; s < NSRC; s++) begin : g_paths
    for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_class
      if (qps_path_depth(CFG, s, PORT, c) == 0) begin : g_absent
        always_comb assume (!head_valid[s][c] && !head_removed[s][c] && !head_order_ok[s][c]);
      end
      always_comb assume (head_token[s][c].data_credits <= QPS_DCRED_W'(QPS_MAX_PAYLOAD_BYTES / 16));
    end
  end
  always_comb assume (restore_cls != 2'd3);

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
      .fc_inf(fc_inf),
      .fc_limit_valid(fc_limit_valid),
      .restore_valid(restore_valid),
      .restore_cls(restore_cls),
      .restore_data(restore_data)
  );

  qps_egress_sched_props #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_props (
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
      .fc_limit(fc_limit),
      .fc_inf(fc_inf),
      .fc_limit_valid(fc_limit_valid),
      .restore_valid(restore_valid),
      .restore_cls(restore_cls),
      .restore_data(restore_data)
  );

endmodule
