// Qinling-PSW switch top

module qps_switch
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    localparam int unsigned N = CFG.num_down,
    localparam int unsigned DW = CFG.down_width
) (
    input logic clk,
    input logic rst_n,

    // Upstream port
    input  logic                           up_rx_valid,
    input  logic                           up_rx_sop,
    input  logic                           up_rx_eop,
    input  logic                           up_rx_nullify,
    input  logic        [           511:0] up_rx_data,
    input  logic        [QPS_DWORDS_W-1:0] up_rx_dwords,
    output logic                           up_tx_valid,
    input  logic                           up_tx_ready,
    output logic                           up_tx_sop,
    output logic                           up_tx_eop,
    output logic                           up_tx_nullify,
    output logic        [           511:0] up_tx_data,
    output logic        [QPS_DWORDS_W-1:0] up_tx_dwords,
    input  logic                           up_link_up,
    input  logic        [             3:0] up_link_speed,
    input  logic        [             5:0] up_link_width,
    output logic                           up_fc_valid,
    output qps_fc_t                        up_fc_adv,
    input  qps_fc_t                        up_fc_limit,
    input  qps_fc_inf_t                    up_fc_inf,
    input  logic                           up_fc_limit_valid,

    // Downstream ports
    input  logic        [N-1:0]                   dn_rx_valid,
    input  logic        [N-1:0]                   dn_rx_sop,
    input  logic        [N-1:0]                   dn_rx_eop,
    input  logic        [N-1:0]                   dn_rx_nullify,
    input  logic        [N-1:0][          DW-1:0] dn_rx_data,
    input  logic        [N-1:0][QPS_DWORDS_W-1:0] dn_rx_dwords,
    output logic        [N-1:0]                   dn_tx_valid,
    input  logic        [N-1:0]                   dn_tx_ready,
    output logic        [N-1:0]                   dn_tx_sop,
    output logic        [N-1:0]                   dn_tx_eop,
    output logic        [N-1:0]                   dn_tx_nullify,
    output logic        [N-1:0][          DW-1:0] dn_tx_data,
    output logic        [N-1:0][QPS_DWORDS_W-1:0] dn_tx_dwords,
    input  logic        [N-1:0]                   dn_link_up,
    input  logic        [N-1:0][             3:0] dn_link_speed,
    input  logic        [N-1:0][             5:0] dn_link_width,
    output logic        [N-1:0]                   dn_link_disable,
    output logic        [N-1:0]                   dn_hot_reset,
    output logic        [N-1:0]                   dn_fc_valid,
    output qps_fc_t     [N-1:0]                   dn_fc_adv,
    input  qps_fc_t     [N-1:0]                   dn_fc_limit,
    input  qps_fc_inf_t [N-1:0]                   dn_fc_inf,
    input  logic        [N-1:0]                   dn_fc_limit_valid
);

  localparam int unsigned NPORTS = N + 1;
  localparam int unsigned NSRC = NPORTS + 1;
  localparam int unsigned GEN = NPORTS;

  logic                                      rst_n_core;

  // Per-port view of the DLL signals
  logic                                      rx_valid          [NPORTS];
  logic                                      rx_sop            [NPORTS];
  logic                                      rx_eop            [NPORTS];
  logic                                      rx_nullify        [NPORTS];
  logic              [           511:0]      rx_data           [NPORTS];
  logic              [QPS_DWORDS_W-1:0]      rx_dwords         [NPORTS];
  logic                                      tx_valid          [NPORTS];
  logic                                      tx_ready          [NPORTS];
  logic                                      tx_sop            [NPORTS];
  logic                                      tx_eop            [NPORTS];
  logic                                      tx_nullify        [NPORTS];
  logic              [           511:0]      tx_data           [NPORTS];
  logic              [QPS_DWORDS_W-1:0]      tx_dwords         [NPORTS];
  logic              [      NPORTS-1:0]      link_up;
  logic              [             3:0]      link_speed        [NPORTS];
  logic              [             5:0]      link_width        [NPORTS];
  logic                                      fc_valid          [NPORTS];
  qps_fc_t                                   fc_adv            [NPORTS];
  qps_fc_t                                   fc_limit          [NPORTS];
  qps_fc_inf_t                               fc_inf            [NPORTS];
  logic                                      fc_limit_valid    [NPORTS];

  // Unit interconnect
  qps_snap_t                                 snap;
  qps_route_req_t                            route_req         [NPORTS];
  qps_route_rsp_t                            route_rsp         [NPORTS];
  qps_enq_t                                  enq               [  NSRC];
  qps_takeback_req_t                         takeback_req      [NPORTS];
  qps_takeback_rsp_t                         takeback_rsp      [NPORTS] [NPORTS];
  qps_takeback_rsp_t                         takeback_back     [NPORTS] [NPORTS];
  qps_live_t                                 live              [NPORTS];
  qps_hdr_rd_req_t                           reader_req        [  NSRC];
  qps_hdr_rd_req_t                           store_req         [  NSRC] [  NSRC];
  logic                                      store_gnt         [  NSRC] [  NSRC];
  logic                                      reader_gnt        [  NSRC] [  NSRC];
  qps_hdr_rd_rsp_t                           store_rsp         [  NSRC];
  qps_release_t                              reader_rel        [  NSRC];
  qps_release_t                              store_rel         [  NSRC] [  NSRC];
  qps_line_wr_t                              line_wr           [NPORTS];
  qps_line_ref_t                             line_wr_done      [NPORTS];
  qps_line_ref_t                             line_rd_req       [NPORTS];
  logic                                      line_rd_gnt       [NPORTS];
  qps_line_rd_rsp_t                          line_rd_rsp       [NPORTS];
  qps_line_ref_t                             egress_free       [NPORTS];
  qps_line_ref_t                             ingress_free      [NPORTS];
  qps_pool_req_t                             pool_req          [NPORTS];
  logic                                      pool_gnt          [NPORTS];
  logic                                      pool_low;
  logic              [    QPS_LINE_W:0]      allocated;
  qps_gen_req_t                              ingress_gen       [NPORTS];
  qps_gen_req_t                              egress_gen        [NPORTS];
  logic                                      egress_gen_ready  [NPORTS];
  qps_gen_req_t                              config_gen;
  logic                                      config_gen_ready;
  qps_cfg_req_t                              cfg_req           [NPORTS];
  qps_msg_req_t                              config_msg;
  logic                                      config_msg_ready;
  qps_msg_req_t                              contain_msg;
  logic                                      contain_msg_ready;
  qps_reg_req_t                              reg_req;
  logic              [            31:0]      reg_rdata;
  qps_log_rec_t                              ingress_log       [NPORTS];
  qps_rx_event_t                             ingress_event     [NPORTS];
  qps_log_rec_t                              egress_log        [NPORTS];
  logic              [      NPORTS-1:0]      port_open;
  logic              [      NPORTS-1:0]      contain_drop;
  logic              [      NPORTS-1:0]      fc_enable;
  logic              [      NPORTS-1:0]      link_disable;
  logic              [      NPORTS-1:0]      hot_reset;
  logic              [      NPORTS-1:0]      secondary_reset;
  logic              [      NPORTS-1:0]      link_disable_req;
  logic              [      NPORTS-1:0]      ingress_quiescent;
  logic              [      NPORTS-1:0]      egress_drained;
  logic              [      NPORTS-1:0]      egress_stalled;
  logic              [      NPORTS-1:0][7:0] bridge_bus;
  logic              [      NPORTS-1:0][QPS_STATUS_EVENTS-1:0] status_event;
  logic              [      NPORTS-1:0][4:0] report_enable;
  logic              [      NPORTS-1:0]      system_error_rx;
  logic              [      NPORTS-1:0]      poison_drop;
  logic              [      NPORTS-1:0]      overflow_close;
  logic              [      NPORTS-1:0]      malformed_close;
  logic                                      switch_reset;
  logic                                      bridge_reset;
  logic              [      NPORTS-1:0]      fc_limit_valid_vec;
  logic                                      rst_n_datapath;
  qps_intx_evt_t                             intx_evt          [NPORTS];

  // Reset synchronizer
  qps_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .rst_n_sync(rst_n_core)
  );
  // Reset the datapath on a hot reset of the switch, sticky registers keep their state

  qps_reset_sync u_datapath_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .clear(switch_reset),
      .rst_n_sync(rst_n_datapath)
  );

  // Map the upstream port to index 0, holding the control outputs low while rst_n is asserted
  assign rx_valid[0] = up_rx_valid;
  assign rx_sop[0] = up_rx_sop;
  assign rx_eop[0] = up_rx_eop;
  assign rx_nullify[0] = up_rx_nullify;
  assign rx_data[0] = up_rx_data;
  assign rx_dwords[0] = up_rx_dwords;
  assign tx_ready[0] = up_tx_ready;
  assign up_tx_valid = rst_n_core && tx_valid[0];
  assign up_tx_sop = rst_n_core && tx_sop[0];
  assign up_tx_eop = rst_n_core && tx_eop[0];
  assign up_tx_nullify = rst_n_core && tx_nullify[0];
  assign up_tx_data = tx_data[0];
  assign up_tx_dwords = tx_dwords[0];
  assign link_up[0] = up_link_up;
  assign link_speed[0] = up_link_speed;
  assign link_width[0] = up_link_width;
  assign up_fc_valid = rst_n_core && fc_valid[0];
  assign up_fc_adv = fc_adv[0];
  assign fc_limit[0] = up_fc_limit;
  assign fc_inf[0] = up_fc_inf;
  assign fc_limit_valid[0] = up_fc_limit_valid;

  // Map downstream port k to index k+1
  for (genvar k = 0; k < N; k++) begin : g_down_map
    assign rx_valid[k+1] = dn_rx_valid[k];
    assign rx_sop[k+1] = dn_rx_sop[k];
    assign rx_eop[k+1] = dn_rx_eop[k];
    assign rx_nullify[k+1] = dn_rx_nullify[k];
    assign rx_data[k+1] = 512'(dn_rx_data[k]);
    assign rx_dwords[k+1] = dn_rx_dwords[k];
    assign tx_ready[k+1] = dn_tx_ready[k];
    assign dn_tx_valid[k] = rst_n_core && tx_valid[k+1];
    assign dn_tx_sop[k] = rst_n_core && tx_sop[k+1];
    assign dn_tx_eop[k] = rst_n_core && tx_eop[k+1];
    assign dn_tx_nullify[k] = rst_n_core && tx_nullify[k+1];
    assign dn_tx_data[k] = tx_data[k+1][DW-1:0];
    assign dn_tx_dwords[k] = tx_dwords[k+1];
    assign link_up[k+1] = dn_link_up[k];
    assign link_speed[k+1] = dn_link_speed[k];
    assign link_width[k+1] = dn_link_width[k];
    assign dn_fc_valid[k] = rst_n_core && fc_valid[k+1];
    assign dn_fc_adv[k] = fc_adv[k+1];
    assign fc_limit[k+1] = dn_fc_limit[k];
    assign fc_inf[k+1] = dn_fc_inf[k];
    assign fc_limit_valid[k+1] = dn_fc_limit_valid[k];
    assign dn_link_disable[k] = rst_n_core && link_disable[k+1];
    assign dn_hot_reset[k] = rst_n_core && hot_reset[k+1];
  end

  for (genvar p = 0; p < NPORTS; p++) begin : g_fc_limit_valid
    assign fc_limit_valid_vec[p] = fc_limit_valid[p];
  end

  // Steer header reads and releases from each reader to each store
  for (genvar s = 0; s < NSRC; s++) begin : g_store_xbar
    for (genvar r = 0; r < NSRC; r++) begin : g_reader
      always_comb begin
        store_req[s][r] = reader_req[r];
        store_req[s][r].valid = reader_req[r].valid && reader_req[r].store == QPS_SRC_W'(s);
        store_rel[s][r] = reader_rel[r];
        store_rel[s][r].valid = reader_rel[r].valid && reader_rel[r].store == QPS_SRC_W'(s);
      end
      assign reader_gnt[r][s] = store_gnt[s][r];
    end
  end

  // Ports
  for (genvar p = 0; p < NPORTS; p++) begin : g_port
    localparam int unsigned WIDTH = qps_port_width(CFG, p);

    qps_route #(
        .CFG (CFG),
        .PORT(p)
    ) u_route (
        .clk(clk),
        .rst_n(rst_n_datapath),
        .snap(snap),
        .upstream_bus(bridge_bus[0]),
        .port_open(port_open),
        .route_req(route_req[p]),
        .route_rsp(route_rsp[p]),
        .system_error(system_error_rx[p])
    );

    qps_ingress #(
        .CFG (CFG),
        .PORT(p)
    ) u_ingress (
        .clk(clk),
        .rst_n(rst_n_datapath),
        .rx_valid(rx_valid[p]),
        .rx_sop(rx_sop[p]),
        .rx_eop(rx_eop[p]),
        .rx_nullify(rx_nullify[p]),
        .rx_data(rx_data[p][WIDTH-1:0]),
        .rx_dwords(rx_dwords[p]),
        .link_up(link_up[p]),
        .fc_valid(fc_valid[p]),
        .fc_adv(fc_adv[p]),
        .fc_enable(fc_enable[p]),
        .contain_drop(contain_drop[p]),
        .quiescent(ingress_quiescent[p]),
        .snap(snap),
        .route_req(route_req[p]),
        .route_rsp(route_rsp[p]),
        .enq(enq[p]),
        .takeback_req(takeback_req[p]),
        .takeback_rsp(takeback_back[p]),
        .live(live[p]),
        .hdr_rd_req(store_req[p]),
        .hdr_rd_gnt(store_gnt[p]),
        .hdr_rd_rsp(store_rsp[p]),
        .release_in(store_rel[p]),
        .line_wr(line_wr[p]),
        .line_wr_done(line_wr_done[p]),
        .line_free(ingress_free[p]),
        .pool_req(pool_req[p]),
        .pool_gnt(pool_gnt[p]),
        .pool_low(pool_low),
        .gen_req(ingress_gen[p]),
        .cfg_req(cfg_req[p]),
        .log_rec(ingress_log[p]),
        .rx_event(ingress_event[p]),
        .poison_drop(poison_drop[p]),
        .overflow_close(overflow_close[p]),
        .malformed_close(malformed_close[p])
    );

    logic [WIDTH-1:0] egress_data;

    qps_egress #(
        .CFG (CFG),
        .PORT(p)
    ) u_egress (
        .clk(clk),
        .rst_n(rst_n_datapath),
        .tx_valid(tx_valid[p]),
        .tx_ready(tx_ready[p]),
        .tx_sop(tx_sop[p]),
        .tx_eop(tx_eop[p]),
        .tx_nullify(tx_nullify[p]),
        .tx_data(egress_data),
        .tx_dwords(tx_dwords[p]),
        .link_up(link_up[p]),
        .fc_limit(fc_limit[p]),
        .fc_inf(fc_inf[p]),
        .fc_limit_valid(fc_limit_valid[p]),
        .port_open(port_open[p]),
        .drained(egress_drained[p]),
        .stalled(egress_stalled[p]),
        .snap(snap),
        .link_speed(link_speed),
        .link_width(link_width),
        .enq_in(enq),
        .takeback_req(takeback_req),
        .takeback_rsp(takeback_rsp[p]),
        .live_in(live),
        .hdr_rd_req(reader_req[p]),
        .hdr_rd_gnt(reader_gnt[p]),
        .hdr_rd_rsp(store_rsp),
        .release_out(reader_rel[p]),
        .line_rd_req(line_rd_req[p]),
        .line_rd_gnt(line_rd_gnt[p]),
        .line_rd_rsp(line_rd_rsp[p]),
        .line_free(egress_free[p]),
        .gen_req(egress_gen[p]),
        .gen_req_ready(egress_gen_ready[p]),
        .log_rec(egress_log[p]),
        .intx_evt(intx_evt[p]),
        .port_contained(contain_drop[p])
    );

    assign tx_data[p] = 512'(egress_data);

    // Turn each egress's take-back answers around to the sources
    for (genvar s = 0; s < NPORTS; s++) begin : g_takeback
      assign takeback_back[s][p] = takeback_rsp[p][s];
    end
  end

  // Line buffer
  qps_buffer #(
      .CFG(CFG)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n_datapath),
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

  // Generator
  qps_tlp_gen #(
      .CFG(CFG)
  ) u_tlp_gen (
      .clk(clk),
      .rst_n(rst_n_datapath),
      .ingress_req(ingress_gen),
      .egress_req(egress_gen),
      .egress_ready(egress_gen_ready),
      .config_req(config_gen),
      .config_ready(config_gen_ready),
      .config_msg(config_msg),
      .config_msg_ready(config_msg_ready),
      .contain_msg(contain_msg),
      .contain_msg_ready(contain_msg_ready),
      .hdr_rd_req(reader_req[GEN]),
      .hdr_rd_gnt(reader_gnt[GEN]),
      .hdr_rd_rsp(store_rsp),
      .release_out(reader_rel[GEN]),
      .enq(enq[GEN]),
      .store_rd_req(store_req[GEN]),
      .store_rd_gnt(store_gnt[GEN]),
      .store_rd_rsp(store_rsp[GEN]),
      .store_release(store_rel[GEN]),
      .bridge_bus(bridge_bus)
  );

  // Configuration space
  qps_config #(
      .CFG(CFG)
  ) u_config (
      .clk(clk),
      .rst_n(rst_n_core),
      .bridge_reset(bridge_reset),
      .cfg_req(cfg_req[0]),
      .gen_req(config_gen),
      .gen_req_ready(config_gen_ready),
      .snap(snap),
      .reg_req(reg_req),
      .reg_rdata(reg_rdata),
      .link_up(link_up),
      .link_speed(link_speed),
      .link_width(link_width),
      .port_open(port_open),
      .secondary_reset(secondary_reset),
      .link_disable(link_disable_req),
      .msg_req(config_msg),
      .msg_req_ready(config_msg_ready),
      .bridge_bus(bridge_bus),
      .status_event(status_event),
      .intx_evt(intx_evt[0]),
      .contained(contain_drop),
      .report_enable(report_enable),
      .buffer_allocated(allocated)
  );

  // Containment and logging
  qps_contain #(
      .CFG(CFG)
  ) u_contain (
      .clk(clk),
      .rst_n(rst_n_core),
      .ingress_log(ingress_log),
      .ingress_event(ingress_event),
      .egress_log(egress_log),
      .reg_req(reg_req),
      .reg_rdata(reg_rdata),
      .link_up(link_up),
      .fc_limit_valid(fc_limit_valid_vec),
      .secondary_reset(secondary_reset),
      .link_disable_req(link_disable_req),
      .ingress_quiescent(ingress_quiescent),
      .egress_drained(egress_drained),
      .egress_stalled(egress_stalled),
      .port_open(port_open),
      .contain_drop(contain_drop),
      .fc_enable(fc_enable),
      .link_disable(link_disable),
      .hot_reset(hot_reset),
      .msg_req(contain_msg),
      .msg_req_ready(contain_msg_ready),
      .answer_req(ingress_gen),
      .system_error_rx(system_error_rx),
      .egress_answer(egress_gen),
      .egress_answer_ready(egress_gen_ready),
      .report_enable(report_enable),
      .status_event(status_event),
      .poison_drop(poison_drop),
      .overflow_close(overflow_close),
      .malformed_close(malformed_close),
      .switch_reset(switch_reset),
      .bridge_reset(bridge_reset)
  );

`ifndef SYNTHESIS
  // Only the upstream ingress produces local configuration requests
  for (genvar p = 1; p < NPORTS; p++) begin : g_cfg_req_check
    assert property (@(posedge clk) disable iff (!rst_n_datapath) !cfg_req[p].valid)
    else $error("qps_switch: configuration request from downstream ingress %0d", p);
  end

  // Every line is free or allocated
  assert property (@(posedge clk) disable iff (!rst_n_core) allocated <= (QPS_LINE_W + 1)'(QPS_LINES))
  else $error("qps_switch: allocated lines exceed the buffer");
`endif

endmodule
