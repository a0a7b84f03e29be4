// Ingress credit manager

module qps_ingress_credit
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter type pool_req_t = qps_pool_req_t,
    // Counter widths, narrowed only by the formal harness so that its proof reaches a wrap
    parameter int unsigned HDR_W = 8,
    parameter int unsigned DATA_W = 12,
    localparam int unsigned TLP_DATA_W = 9,
    localparam int unsigned RET_HDR_W = 2,
    localparam int unsigned RET_DATA_W = 11,
    localparam int unsigned USE_W = DATA_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Advertisement
    input  logic                                  fc_enable,
    input  logic                                  store_ready,
    output logic                                  fc_valid,
    output qps_fc_t                               fc_adv,
    output logic    [QPS_CLASSES-1:0][ HDR_W-1:0] hdr_alloc,
    output logic    [QPS_CLASSES-1:0][DATA_W-1:0] data_alloc,

    // TLPs counted at the receiver
    input logic                        count_valid,
    input qps_class_e                  count_cls,
    input logic       [TLP_DATA_W-1:0] count_data,

    // Credits freed by drops and releases
    input logic [QPS_CLASSES-1:0][ RET_HDR_W-1:0] return_hdr,
    input logic [QPS_CLASSES-1:0][RET_DATA_W-1:0] return_data,

    // Shared pool
    output pool_req_t pool_req,
    input  logic      pool_gnt,
    input  logic      pool_low,

    // Header credits in use, for the store invariant
    output logic [QPS_CLASSES-1:0][HDR_W-1:0] hdr_in_use
);

  localparam qps_fc_t CREDITS = qps_port_credits(CFG, PORT);
  localparam int unsigned STEP = 4;
  localparam int unsigned GROW_SLACK = 64;

  // Class limits
  function automatic logic [DATA_W-1:0] min_data(int unsigned cls);
    return DATA_W'(qps_data_credits(CREDITS, cls));
  endfunction

  function automatic logic [DATA_W-1:0] max_data(int unsigned cls);
    return DATA_W'(CFG.data_credit_growth * qps_hdr_credits(CREDITS, cls));
  endfunction

  function automatic logic [HDR_W-1:0] hdr_init(int unsigned cls);
    return HDR_W'(qps_hdr_credits(CREDITS, cls));
  endfunction

  logic [QPS_CLASSES-1:0][DATA_W-1:0] size;
  logic [QPS_CLASSES-1:0][USE_W-1:0] data_in_use;
  logic grow_asked;
  logic grow_answer;
  qps_class_e grow_cls;

  logic [QPS_CLASSES-1:0][DATA_W-1:0] grow_slack;
  logic [QPS_CLASSES-1:0] want_grow;
  logic [QPS_CLASSES-1:0] want_shrink;
  logic shrink_now;
  logic grow_now;
  qps_class_e pick_cls;
  logic [QPS_CLASSES-1:0] withhold;
  logic [QPS_CLASSES-1:0] granted;
  logic [QPS_CLASSES-1:0] counted;
  logic [QPS_CLASSES-1:0][DATA_W-1:0] size_next;
  logic at_minimum;

  // Register the returns
  // Returns are taken one cycle late, because the store's return sums come from
  // its disposal cursors through an entry mux and do not fit in one cycle with
  // the shrink decision and the allocation adders.
  logic [QPS_CLASSES-1:0][ RET_HDR_W-1:0] returned_hdr;
  logic [QPS_CLASSES-1:0][RET_DATA_W-1:0] returned_data;
  logic return_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      returned_hdr  <= '0;
      returned_data <= '0;
    end else begin
      returned_hdr  <= return_hdr;
      returned_data <= return_data;
    end
  end

  assign return_pending = returned_hdr != '0 || returned_data != '0;

  // Choose a pool request
  always_comb begin
    at_minimum = 1'b1;
    for (int unsigned c = 0; c < QPS_CLASSES; c++) if (size[c] != min_data(c)) at_minimum = 1'b0;

    // Grow when the partner has less than half its credits, or two maximum TLPs, left
    for (int unsigned c = 0; c < QPS_CLASSES; c++) begin
      grow_slack[c] = 32'(size[c] >> 1) < GROW_SLACK ? size[c] >> 1 : DATA_W'(GROW_SLACK);
    end

    for (int unsigned c = 0; c < QPS_CLASSES; c++) begin
      if (fc_valid) begin
        want_shrink[c] = pool_low && size[c] >= min_data(c) + DATA_W'(STEP) &&
            returned_data[c] >= RET_DATA_W'(STEP);
        want_grow[c] = !pool_low && size[c] + DATA_W'(STEP) <= max_data(c) &&
            (USE_W + 1)'(data_in_use[c]) + (USE_W + 1)'(grow_slack[c]) > (USE_W + 1)'(size[c]);
      end else begin
        want_shrink[c] = size[c] >= min_data(c) + DATA_W'(STEP) && data_in_use[c] == '0;
        want_grow[c]   = 1'b0;
      end
    end

    shrink_now = want_shrink != '0;
    grow_now   = !shrink_now && want_grow != '0 && !grow_asked && !grow_answer;
    pick_cls   = QPS_CLS_P;
    if (shrink_now) begin
      for (int c = QPS_CLASSES - 1; c >= 0; c--) if (want_shrink[c]) pick_cls = qps_class_e'(c);
    end else begin
      for (int c = QPS_CLASSES - 1; c >= 0; c--) if (want_grow[c]) pick_cls = qps_class_e'(c);
    end

    for (int unsigned c = 0; c < QPS_CLASSES; c++) begin
      withhold[c] = shrink_now && pick_cls == qps_class_e'(c);
      granted[c] = grow_answer && pool_gnt && grow_cls == qps_class_e'(c);
      counted[c] = count_valid && count_cls == qps_class_e'(c);
      size_next[c] = size[c] - (withhold[c] ? DATA_W'(STEP) : '0)
          + (granted[c] ? DATA_W'(STEP) : '0);
    end
  end

  // Update counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_valid <= 1'b0;
      for (int unsigned c = 0; c < QPS_CLASSES; c++) begin
        size[c] <= min_data(c);
        hdr_alloc[c] <= hdr_init(c);
        data_alloc[c] <= min_data(c);
        data_in_use[c] <= '0;
        hdr_in_use[c] <= '0;
      end
      grow_asked <= 1'b0;
      grow_answer <= 1'b0;
      grow_cls <= QPS_CLS_P;
      pool_req <= '0;
    end else begin
      // Hold off the start while a return is registered, so that it is not added to the initial credits
      fc_valid <= fc_enable && store_ready && (fc_valid || at_minimum && !return_pending);

      for (int unsigned c = 0; c < QPS_CLASSES; c++) begin
        size[c] <= size_next[c];
        data_in_use[c] <= data_in_use[c] + (counted[c] ? USE_W'(count_data) : '0)
            - USE_W'(returned_data[c]);
        hdr_in_use[c] <= hdr_in_use[c] + HDR_W'(counted[c]) - HDR_W'(returned_hdr[c]);
        if (!fc_valid) begin
          hdr_alloc[c]  <= hdr_init(c);
          data_alloc[c] <= size_next[c];
        end else begin
          hdr_alloc[c] <= hdr_alloc[c] + HDR_W'(returned_hdr[c]);
          data_alloc[c] <= data_alloc[c] + DATA_W'(returned_data[c])
              - (withhold[c] ? DATA_W'(STEP) : '0) + (granted[c] ? DATA_W'(STEP) : '0);
        end
      end

      grow_answer <= grow_asked;
      grow_asked  <= grow_now;
      if (grow_now) grow_cls <= pick_cls;
      pool_req.grow <= grow_now;
      pool_req.shrink <= shrink_now;
      pool_req.cls <= pick_cls;
    end
  end

  assign fc_adv = '{
          ph: hdr_alloc[QPS_CLS_P],
          nph: hdr_alloc[QPS_CLS_NP],
          cplh: hdr_alloc[QPS_CLS_CPL],
          pd: data_alloc[QPS_CLS_P],
          npd: data_alloc[QPS_CLS_NP],
          cpld: data_alloc[QPS_CLS_CPL]
      };

`ifndef SYNTHESIS
  for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n) size[c] >= min_data(
        c
    ) && size[c] <= max_data(
        c
    ))
    else $error("qps_ingress_credit: data credit size out of range");
    assert property (@(posedge clk) disable iff (!rst_n) data_in_use[c] < USE_W'(1 << (USE_W - 1)))
    else $error("qps_ingress_credit: data credits in use underflow");
    assert property (@(posedge clk) disable iff (!rst_n) fc_valid |-> (hdr_alloc[c] - $past(
        hdr_alloc[c]
    )) <= HDR_W'(1 << (HDR_W - 1)))
    else $error("qps_ingress_credit: header advertisement step too large");
  end
  assert property (@(posedge clk) disable iff (!rst_n) !(pool_req.grow && pool_req.shrink))
  else $error("qps_ingress_credit: grow and shrink together");
  assert property (@(posedge clk) disable iff (!rst_n) pool_req.grow |=> !pool_req.grow)
  else $error("qps_ingress_credit: second grow before the answer");
`endif

endmodule
