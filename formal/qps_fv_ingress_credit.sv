// Ingress credit formal harness

module qps_fv_ingress_credit
  import qps_pkg::*;
#(
    parameter int unsigned PORT = 0,
    localparam qps_cfg_t CFG = QPS_CFG_STORAGE
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 fc_enable,
    input logic                                 store_ready,
    input logic                                 count_valid,
    input qps_class_e                           count_cls,
    input logic       [                    8:0] count_data,
    input logic       [QPS_CLASSES-1:0][   1:0] return_hdr,
    input logic       [QPS_CLASSES-1:0][  10:0] return_data,
    input logic                                 pool_gnt,
    input logic                                 pool_low
);

  logic                                 fc_valid;
  qps_fc_t                              fc_adv;
  logic          [QPS_CLASSES-1:0][ 7:0] hdr_alloc;
  logic          [QPS_CLASSES-1:0][11:0] data_alloc;
  qps_pool_req_t                        pool_req;
  logic          [QPS_CLASSES-1:0][ 7:0] hdr_in_use;

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  qps_ingress_credit #(
      .CFG (CFG),
      .PORT(PORT)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .fc_enable(fc_enable),
      .store_ready(store_ready),
      .fc_valid(fc_valid),
      .fc_adv(fc_adv),
      .hdr_alloc(hdr_alloc),
      .data_alloc(data_alloc),
      .count_valid(count_valid),
      .count_cls(count_cls),
      .count_data(count_data),
      .return_hdr(return_hdr),
      .return_data(return_data),
      .pool_req(pool_req),
      .pool_gnt(pool_gnt),
      .pool_low(pool_low),
      .hdr_in_use(hdr_in_use)
  );

endmodule
