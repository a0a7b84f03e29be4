// Generator header-read formal harness

module qps_fv_tlp_gen_read
  import qps_pkg::*;
#(
    parameter bit STORAGE = 1'b0,
    localparam qps_fc_t FC_SMALL = '{ph: 8'd1, nph: 8'd1, cplh: 8'd1, pd: 12'd4, npd: 12'd4, cpld: 12'd4},
    localparam qps_cfg_t CFG_SMALL = '{
        num_down: 1,
        down_width: 256,
        down_lanes: 4,
        p2p_enable: 1'b0,
        up_credits: FC_SMALL,
        down_credits: FC_SMALL,
        data_credit_growth: 1,
        bank_reserve: 0,
        nullify_reserve_x8: 0,
        nullify_reserve_x4: 0,
        gen_msg_entries: 2,
        rx_gap_limit: 64,
        stall_timeout: 64,
        log_depth: 1
    },
    localparam qps_cfg_t CFG = STORAGE ? QPS_CFG_STORAGE : CFG_SMALL,
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned NSRC = NPORTS + 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input qps_gen_req_t                 ingress_req [NPORTS],
    input qps_gen_req_t                 egress_req  [NPORTS],
    input qps_gen_req_t                 config_req,
    input qps_msg_req_t                 config_msg,
    input qps_msg_req_t                 contain_msg,
    input logic                         hdr_rd_gnt  [NSRC],
    input qps_hdr_rd_rsp_t              hdr_rd_rsp  [NSRC],
    input qps_hdr_rd_req_t              store_rd_req[NSRC],
    input qps_release_t                 store_release[NSRC],
    input logic         [NPORTS-1:0][7:0] bridge_bus
);

  logic             egress_ready[NPORTS];
  logic             config_ready;
  logic             config_msg_ready;
  logic             contain_msg_ready;
  qps_hdr_rd_req_t  hdr_rd_req;
  qps_release_t     release_out;
  qps_enq_t         enq;
  logic             store_rd_gnt[NSRC];
  qps_hdr_rd_rsp_t  store_rd_rsp;

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Requests name a source of the switch
  always_comb begin
    if (rst_n) begin
      for (int p = 0; p < NPORTS; p++) begin
        assume (!ingress_req[p].valid || 32'(ingress_req[p].src) < NSRC);
        assume (!egress_req[p].valid || 32'(egress_req[p].src) < NSRC);
      end
      assume (!config_req.valid || 32'(config_req.src) < NSRC);
    end
  end

  qps_tlp_gen #(
      .CFG(CFG)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ingress_req(ingress_req),
      .egress_req(egress_req),
      .egress_ready(egress_ready),
      .config_req(config_req),
      .config_ready(config_ready),
      .config_msg(config_msg),
      .config_msg_ready(config_msg_ready),
      .contain_msg(contain_msg),
      .contain_msg_ready(contain_msg_ready),
      .hdr_rd_req(hdr_rd_req),
      .hdr_rd_gnt(hdr_rd_gnt),
      .hdr_rd_rsp(hdr_rd_rsp),
      .release_out(release_out),
      .enq(enq),
      .store_rd_req(store_rd_req),
      .store_rd_gnt(store_rd_gnt),
      .store_rd_rsp(store_rd_rsp),
      .store_release(store_release),
      .bridge_bus(bridge_bus)
  );

endmodule
