// Ingress credit formal harness

module qps_fv_ingress_credit
  import qps_pkg::*;
#(
    parameter int unsigned PORT = 0,
    localparam int unsigned HDR_W = 3,
    localparam int unsigned DATA_W = 5,
    // Narrow counters need credits that keep every window within half their range
    localparam qps_fc_t FC_NARROW = '{ph: 8'd2, nph: 8'd2, cplh: 8'd2, pd: 12'd4, npd: 12'd4, cpld: 12'd4},
    localparam qps_cfg_t CFG = '{
        num_down: 1,
        down_width: 256,
        down_lanes: 4,
        p2p_enable: 1'b0,
        up_credits: FC_NARROW,
        down_credits: FC_NARROW,
        data_credit_growth: 4,
        bank_reserve: 0,
        nullify_reserve_x8: 0,
        nullify_reserve_x4: 0,
        gen_msg_entries: 2,
        rx_gap_limit: 64,
        stall_timeout: 64,
        log_depth: 1
    }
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

  logic                                     fc_valid;
  qps_fc_t                                  fc_adv;
  logic          [QPS_CLASSES-1:0][ HDR_W-1:0] hdr_alloc;
  logic          [QPS_CLASSES-1:0][DATA_W-1:0] data_alloc;
  qps_pool_req_t                            pool_req;
  logic          [QPS_CLASSES-1:0][ HDR_W-1:0] hdr_in_use;

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  qps_ingress_credit #(
      .CFG   (CFG),
      .PORT  (PORT),
      .HDR_W (HDR_W),
      .DATA_W(DATA_W)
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

  // Show that the proof reaches a wrap of every counter and a shrink after a grow
  logic valid_before;
  logic [QPS_CLASSES-1:0][HDR_W-1:0] hdr_before;
  logic [QPS_CLASSES-1:0][DATA_W-1:0] data_before;
  logic [QPS_CLASSES-1:0] grown;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_before <= 1'b0;
      hdr_before <= '0;
      data_before <= '0;
      grown <= '0;
    end else begin
      valid_before <= fc_valid;
      hdr_before <= hdr_alloc;
      data_before <= data_alloc;
      if (pool_req.grow) grown[pool_req.cls] <= 1'b1;
    end
  end

  for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_cover
    always @(posedge clk) begin
      if (rst_n) begin
        hdr_wrap: cover (fc_valid && valid_before && hdr_alloc[c] < hdr_before[c]);
        data_wrap: cover (fc_valid && valid_before && data_alloc[c] < data_before[c]);
        shrink_after_grow: cover (fc_valid && grown[c] && pool_req.shrink && pool_req.cls == qps_class_e'(c));
      end
    end
  end

endmodule
