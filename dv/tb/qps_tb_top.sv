// Switch testbench top

`ifdef QPS_BUILD_ACCEL
`define qps_switch_build qps_switch_accel
`else
`define qps_switch_build qps_switch_storage
`endif

module qps_tb_top;

  import qps_tb_pkg::*;

  localparam int N = NUM_DOWN;
  localparam int DW = 8 * DOWN_BYTES;

  logic clk;
  logic rst_n;

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  qps_ctrl_if ctrl_if (.clk(clk));
  qps_port_if up_if (.clk(clk));
  qps_port_if dn_if[N] (.clk(clk));

  // Flat downstream buses
  logic                 [N-1:0]         dn_rx_valid;
  logic                 [N-1:0]         dn_rx_sop;
  logic                 [N-1:0]         dn_rx_eop;
  logic                 [N-1:0]         dn_rx_nullify;
  logic                 [N-1:0][DW-1:0] dn_rx_data;
  logic                 [N-1:0][   4:0] dn_rx_dwords;
  logic                 [N-1:0]         dn_tx_valid;
  logic                 [N-1:0]         dn_tx_sop;
  logic                 [N-1:0]         dn_tx_eop;
  logic                 [N-1:0]         dn_tx_nullify;
  logic                 [N-1:0]         dn_tx_ready;
  logic                 [N-1:0][DW-1:0] dn_tx_data;
  logic                 [N-1:0][   4:0] dn_tx_dwords;
  logic                 [N-1:0]         dn_link_up;
  logic                 [N-1:0][   3:0] dn_link_speed;
  logic                 [N-1:0][   5:0] dn_link_width;
  logic                 [N-1:0]         dn_link_disable;
  logic                 [N-1:0]         dn_hot_reset;
  logic                 [N-1:0]         dn_fc_valid;
  qps_pkg::qps_fc_t     [N-1:0]         dn_fc_adv;
  qps_pkg::qps_fc_t     [N-1:0]         dn_fc_limit;
  qps_pkg::qps_fc_inf_t [N-1:0]         dn_fc_inf;
  logic                 [N-1:0]         dn_fc_limit_valid;

  // Connect the downstream interfaces
  for (genvar k = 0; k < N; k++) begin : g_down
    assign dn_rx_valid[k] = dn_if[k].rx_valid;
    assign dn_rx_sop[k] = dn_if[k].rx_sop;
    assign dn_rx_eop[k] = dn_if[k].rx_eop;
    assign dn_rx_nullify[k] = dn_if[k].rx_nullify;
    assign dn_rx_data[k] = dn_if[k].rx_data[DW-1:0];
    assign dn_rx_dwords[k] = dn_if[k].rx_dwords;
    assign dn_if[k].tx_valid = dn_tx_valid[k];
    assign dn_if[k].tx_sop = dn_tx_sop[k];
    assign dn_if[k].tx_eop = dn_tx_eop[k];
    assign dn_if[k].tx_nullify = dn_tx_nullify[k];
    assign dn_if[k].tx_data = 512'(dn_tx_data[k]);
    assign dn_if[k].tx_dwords = dn_tx_dwords[k];
    assign dn_tx_ready[k] = dn_if[k].tx_ready;
    assign dn_link_up[k] = dn_if[k].link_up;
    assign dn_link_speed[k] = dn_if[k].link_speed;
    assign dn_link_width[k] = dn_if[k].link_width;
    assign dn_if[k].link_disable = dn_link_disable[k];
    assign dn_if[k].hot_reset = dn_hot_reset[k];
    assign dn_if[k].fc_valid = dn_fc_valid[k];
    assign dn_if[k].fc_adv = dn_fc_adv[k];
    assign dn_fc_limit[k] = dn_if[k].fc_limit;
    assign dn_fc_inf[k] = dn_if[k].fc_inf;
    assign dn_fc_limit_valid[k] = dn_if[k].fc_limit_valid;
  end

  assign up_if.link_disable = 1'b0;
  assign up_if.hot_reset = 1'b0;

  // Switch of the selected build
  `qps_switch_build u_switch (
      .clk              (clk),
      .rst_n            (rst_n),
      .up_rx_valid      (up_if.rx_valid),
      .up_rx_sop        (up_if.rx_sop),
      .up_rx_eop        (up_if.rx_eop),
      .up_rx_nullify    (up_if.rx_nullify),
      .up_rx_data       (up_if.rx_data),
      .up_rx_dwords     (up_if.rx_dwords),
      .up_tx_valid      (up_if.tx_valid),
      .up_tx_sop        (up_if.tx_sop),
      .up_tx_eop        (up_if.tx_eop),
      .up_tx_nullify    (up_if.tx_nullify),
      .up_tx_ready      (up_if.tx_ready),
      .up_tx_data       (up_if.tx_data),
      .up_tx_dwords     (up_if.tx_dwords),
      .up_link_up       (up_if.link_up),
      .up_link_speed    (up_if.link_speed),
      .up_link_width    (up_if.link_width),
      .up_fc_valid      (up_if.fc_valid),
      .up_fc_adv        (up_if.fc_adv),
      .up_fc_limit      (up_if.fc_limit),
      .up_fc_inf        (up_if.fc_inf),
      .up_fc_limit_valid(up_if.fc_limit_valid),
      .dn_rx_valid      (dn_rx_valid),
      .dn_rx_sop        (dn_rx_sop),
      .dn_rx_eop        (dn_rx_eop),
      .dn_rx_nullify    (dn_rx_nullify),
      .dn_rx_data       (dn_rx_data),
      .dn_rx_dwords     (dn_rx_dwords),
      .dn_tx_valid      (dn_tx_valid),
      .dn_tx_sop        (dn_tx_sop),
      .dn_tx_eop        (dn_tx_eop),
      .dn_tx_nullify    (dn_tx_nullify),
      .dn_tx_ready      (dn_tx_ready),
      .dn_tx_data       (dn_tx_data),
      .dn_tx_dwords     (dn_tx_dwords),
      .dn_link_up       (dn_link_up),
      .dn_link_speed    (dn_link_speed),
      .dn_link_width    (dn_link_width),
      .dn_link_disable  (dn_link_disable),
      .dn_hot_reset     (dn_hot_reset),
      .dn_fc_valid      (dn_fc_valid),
      .dn_fc_adv        (dn_fc_adv),
      .dn_fc_limit      (dn_fc_limit),
      .dn_fc_inf        (dn_fc_inf),
      .dn_fc_limit_valid(dn_fc_limit_valid)
  );

  // Cover points
  qps_tb_cover #(
      .N(N)
  ) u_cover (
      .clk            (clk),
      .rst_n          (rst_n),
      .up_tx_valid    (up_if.tx_valid),
      .up_tx_ready    (up_if.tx_ready),
      .up_tx_eop      (up_if.tx_eop),
      .up_tx_nullify  (up_if.tx_nullify),
      .up_link_up     (up_if.link_up),
      .dn_tx_valid    (dn_tx_valid),
      .dn_tx_ready    (dn_tx_ready),
      .dn_tx_eop      (dn_tx_eop),
      .dn_tx_nullify  (dn_tx_nullify),
      .dn_hot_reset   (dn_hot_reset),
      .dn_link_disable(dn_link_disable)
  );

  // Hand the interfaces to the classes
  virtual qps_port_if port_vif[NUM_PORTS];

  initial port_vif[0] = up_if;
  for (genvar k = 0; k < N; k++) begin : g_vif
    initial port_vif[k+1] = dn_if[k];
  end

  assign rst_n = ctrl_if.rst_n;

  // Run the selected test
  initial begin
    qps_test test;
    #0;
    test = qps_test_registry::create(ctrl_if, port_vif);
    test.execute();
    $finish;
  end

endmodule
