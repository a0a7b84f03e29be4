// Ingress credit properties

`include "qps_fv_defs.svh"

module qps_ingress_credit_props
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter type pool_req_t = qps_pool_req_t,
    parameter int unsigned HDR_W = 8,
    parameter int unsigned DATA_W = 12,
    localparam int unsigned TLP_DATA_W = 9,
    localparam int unsigned RET_HDR_W = 2,
    localparam int unsigned RET_DATA_W = 11
) (
    input logic clk,
    input logic rst_n,

    input logic                                  fc_enable,
    input logic                                  fc_valid,
    input logic    [QPS_CLASSES-1:0][ HDR_W-1:0] hdr_alloc,
    input logic    [QPS_CLASSES-1:0][DATA_W-1:0] data_alloc,

    input logic                        count_valid,
    input qps_class_e                  count_cls,
    input logic       [TLP_DATA_W-1:0] count_data,

    input logic [QPS_CLASSES-1:0][ RET_HDR_W-1:0] return_hdr,
    input logic [QPS_CLASSES-1:0][RET_DATA_W-1:0] return_data,

    input pool_req_t pool_req,
    input logic      pool_gnt,
    input logic      pool_low,

    input logic [QPS_CLASSES-1:0][HDR_W-1:0] hdr_in_use,

    // Internal state, tied to the reference so that induction closes
    input logic [QPS_CLASSES-1:0][DATA_W-1:0] size,
    input logic [QPS_CLASSES-1:0][DATA_W:0] data_in_use,
    input logic [QPS_CLASSES-1:0][RET_HDR_W-1:0] returned_hdr,
    input logic [QPS_CLASSES-1:0][RET_DATA_W-1:0] returned_data,
    input logic grow_asked,
    input logic grow_answer,
    input qps_class_e grow_cls
);

  localparam qps_fc_t CREDITS = qps_port_credits(CFG, PORT);
  localparam int unsigned STEP = 4;
  // A malformed TLP is counted by its Length field, which reaches 1,024 dwords
  localparam int unsigned MAX_TLP_CREDITS = 1024 / 4;

  // Held counts use the widths of the counters they are compared with
  localparam int unsigned HELD_HDR_W = HDR_W;
  localparam int unsigned HELD_DATA_W = DATA_W + 1;

  logic asked;
  qps_class_e asked_cls;

  // Classes due to give a line back, by the reference allowance and late returns
  logic [QPS_CLASSES-1:0] due_class;
  logic [QPS_CLASSES-1:0] due_class_q;
  logic decided_valid;
  logic decided_low;

  for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_class
    localparam logic [HDR_W-1:0] HDR_INIT = HDR_W'(qps_hdr_credits(CREDITS, c));
    localparam logic [DATA_W-1:0] DATA_MIN = DATA_W'(qps_data_credits(CREDITS, c));
    localparam logic [DATA_W-1:0] DATA_MAX = DATA_W'(CFG.data_credit_growth * qps_hdr_credits(CREDITS, c));

    // Partner's view: the last advertisement and the received counters, which
    // restart when the port enables a new FC initialization
    logic [HDR_W-1:0] recv_hdr;
    logic [DATA_W-1:0] recv_data;
    logic [HDR_W-1:0] last_hdr;
    logic [DATA_W-1:0] last_data;
    logic [HDR_W-1:0] partner_hdr;
    logic [DATA_W-1:0] partner_data;

    // Credits counted and not yet returned, and the returns on their way to fc_adv
    logic [HELD_HDR_W-1:0] held_hdr;
    logic [HELD_DATA_W-1:0] held_data;
    logic [RET_HDR_W-1:0] late_hdr;
    logic [RET_DATA_W-1:0] late_data;

    // Allowance as agreed with the pool
    logic [DATA_W-1:0] allowance_q;
    logic [DATA_W-1:0] allowance;

    logic counted;
    logic granted;
    logic valid_before;
    logic [HDR_W-1:0] hdr_alloc_before;
    logic [DATA_W-1:0] data_alloc_before;
    logic [HDR_W-1:0] hdr_window;
    logic [DATA_W-1:0] data_window;
    logic overrun;
    logic overrun_seen;

    assign counted = count_valid && count_cls == qps_class_e'(c);
    assign granted = asked && pool_gnt && asked_cls == qps_class_e'(c);
    assign allowance = allowance_q - ((pool_req.shrink && pool_req.cls == qps_class_e'(c)) ? DATA_W'(STEP) : '0);
    assign partner_hdr = fc_valid ? hdr_alloc[c] : last_hdr;
    assign partner_data = fc_valid ? data_alloc[c] : last_data;
    assign hdr_window = partner_hdr - recv_hdr;
    assign data_window = partner_data - recv_data;
    assign overrun = counted && (hdr_window == '0 || 32'(count_data) > 32'(data_window));
    assign due_class[c] = 32'(late_data) >= STEP && 32'(allowance) >= 32'(DATA_MIN) + STEP;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        recv_hdr <= '0;
        recv_data <= '0;
        last_hdr <= '0;
        last_data <= '0;
        held_hdr <= '0;
        held_data <= '0;
        late_hdr <= '0;
        late_data <= '0;
        allowance_q <= DATA_MIN;
        valid_before <= 1'b0;
        hdr_alloc_before <= '0;
        data_alloc_before <= '0;
        overrun_seen <= 1'b0;
      end else begin
        if (fc_enable && !fc_valid) begin
          recv_hdr  <= '0;
          recv_data <= '0;
          last_hdr  <= '0;
          last_data <= '0;
        end else if (counted) begin
          recv_hdr  <= recv_hdr + 1'b1;
          recv_data <= recv_data + DATA_W'(count_data);
        end
        if (fc_valid) begin
          last_hdr  <= hdr_alloc[c];
          last_data <= data_alloc[c];
        end
        held_hdr <= held_hdr + HELD_HDR_W'(counted) - HELD_HDR_W'(return_hdr[c]);
        held_data <= held_data + (counted ? HELD_DATA_W'(count_data) : '0) - HELD_DATA_W'(return_data[c]);
        late_hdr <= return_hdr[c];
        late_data <= return_data[c];
        allowance_q <= allowance + (granted ? DATA_W'(STEP) : '0);
        valid_before <= fc_valid;
        hdr_alloc_before <= hdr_alloc[c];
        data_alloc_before <= data_alloc[c];
        if (overrun) overrun_seen <= 1'b1;
        else if (held_hdr == '0 && held_data == '0) overrun_seen <= 1'b0;
      end
    end

    // The proof takes a partner that keeps within the advertisement. Simulation
    // also overruns it, so there the limits are checked only until an overrun.
    `QPS_ASSUME_FORMAL(count_within_credits, 1'b1, !overrun)
`ifdef FORMAL
    `QPS_ASSERT(no_overrun_seen, 1'b1, !overrun_seen)
`endif
    `QPS_ASSUME(count_max_length, counted, count_data <= TLP_DATA_W'(MAX_TLP_CREDITS))

    // Returns come only for credits that are held
    `QPS_ASSUME(return_hdr_held, 1'b1,
                32'(return_hdr[c]) <= 32'(held_hdr) + 32'(counted))
    `QPS_ASSUME(return_data_held, 1'b1,
                32'(return_data[c]) <= 32'(held_data) + (counted ? 32'(count_data) : '0))

    // The port enables FC initialization only once nothing of the last link is held
    `QPS_ASSUME(enable_when_empty, fc_enable && !fc_valid,
                held_hdr == '0 && held_data == '0 && !counted)

    // Window, held credits and late returns add up to the allowance
    `QPS_ASSERT(hdr_conserved, fc_valid,
                hdr_window + HDR_W'(held_hdr) + HDR_W'(late_hdr) == HDR_INIT)
    `QPS_ASSERT(data_conserved, fc_valid,
                data_window + DATA_W'(held_data) + DATA_W'(late_data) == allowance)

    // Advertised windows stay within the credits, and the allowance within its range
    `QPS_ASSERT(hdr_window_limit, fc_valid && !overrun_seen, hdr_window <= HDR_INIT)
    `QPS_ASSERT(data_window_limit, fc_valid && !overrun_seen, data_window <= allowance)
    `QPS_ASSERT(allowance_range, 1'b1, allowance >= DATA_MIN && allowance <= DATA_MAX)
    `QPS_ASSERT(held_hdr_limit, !overrun_seen && !overrun, held_hdr <= HELD_HDR_W'(HDR_INIT))

    // Header credits in use follow the counts and returns
    `QPS_ASSERT(hdr_in_use_matches, 1'b1, hdr_in_use[c] == HDR_W'(held_hdr) + HDR_W'(late_hdr))

    // FC initialization starts from the initial credits with nothing held
    `QPS_ASSERT(init_credits, fc_valid && !valid_before,
                hdr_alloc[c] == HDR_INIT && data_alloc[c] == allowance && held_hdr == '0)

    // Internal counters follow the reference
    `QPS_ASSERT(size_matches, 1'b1, size[c] == allowance)
    `QPS_ASSERT(in_use_matches, 1'b1, data_in_use[c] == held_data + HELD_DATA_W'(late_data))
    `QPS_ASSERT(returns_match, 1'b1, returned_hdr[c] == late_hdr && returned_data[c] == late_data)
    `QPS_ASSERT(allowance_steps, 1'b1, allowance[1:0] == DATA_MIN[1:0])
    `QPS_ASSERT(grow_has_room, (asked && asked_cls == qps_class_e'(c)) || (pool_req.grow && pool_req.cls == qps_class_e'(c)),
                allowance + DATA_W'(STEP) <= DATA_MAX)
    `QPS_ASSERT(held_within_hdr, !overrun_seen && !overrun, 10'(held_hdr) + 10'(late_hdr) <= 10'(HDR_INIT))
    `QPS_ASSERT(held_within_data, !overrun_seen && !overrun,
                15'(held_data) + 15'(late_data) <= 15'(DATA_MAX))
    `QPS_ASSERT(closed_hdr_window, !fc_valid && !overrun_seen && !overrun,
                10'(hdr_window) + 10'(held_hdr) + 10'(late_hdr) <= 10'(HDR_INIT))
    `QPS_ASSERT(closed_data_window, !fc_valid && !overrun_seen && !overrun,
                15'(data_window) + 15'(held_data) + 15'(late_data) <= 15'(DATA_MAX))

    // fc_adv never moves backward
    `QPS_ASSERT(hdr_adv_forward, fc_valid && valid_before,
                HDR_W'(hdr_alloc[c] - hdr_alloc_before) <= HDR_W'(1 << (HDR_W - 1)))
    `QPS_ASSERT(data_adv_forward, fc_valid && valid_before,
                DATA_W'(data_alloc[c] - data_alloc_before) <= DATA_W'(1 << (DATA_W - 1)))
  end

  // Track the grow request that the pool answers two cycles after the decision
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked <= 1'b0;
      asked_cls <= QPS_CLS_P;
    end else begin
      asked <= pool_req.grow;
      asked_cls <= pool_req.cls;
    end
  end

  // Keep the state behind the shrink on pool_req
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_class_q <= '0;
      decided_valid <= 1'b0;
      decided_low <= 1'b0;
    end else begin
      due_class_q <= due_class;
      decided_valid <= fc_valid;
      decided_low <= pool_low;
    end
  end

  // While fc_valid is high, a port shrinks exactly when the pool is low and a class is due
  `QPS_ASSERT(shrink_when_due, decided_valid,
              pool_req.shrink == (decided_low && due_class_q != '0))
  `QPS_ASSERT(shrink_due_class, decided_valid && pool_req.shrink,
              (due_class_q & (QPS_CLASSES'(1) << pool_req.cls)) != '0)

  `QPS_ASSUME(count_known_class, count_valid, count_cls != 2'd3)

  // Grow handshake state follows the pool requests
  `QPS_ASSERT(answer_matches, 1'b1, grow_answer == asked && grow_asked == pool_req.grow)
  `QPS_ASSERT(grow_cls_matches, grow_asked || asked,
              grow_cls == (grow_asked ? pool_req.cls : asked_cls) && !(grow_asked && grow_answer))

endmodule
