// Egress scheduler round-robin properties

`include "qps_fv_defs.svh"

module qps_egress_sched_rr_props
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter type token_t = qps_token_t,
    parameter type live_t = qps_live_t,
    // A bound of 0 takes the bound of the arbitration from the weights
    parameter int unsigned DECISIONS = 0,
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned NSRC = NPORTS + 1
) (
    input logic clk,
    input logic rst_n,

    input logic   [QPS_CLASSES-1:0] head_valid   [NSRC],
    input token_t                   head_token   [NSRC][QPS_CLASSES],
    input logic   [QPS_CLASSES-1:0] head_order_ok[NSRC],
    input logic   [QPS_CLASSES-1:0] head_removed [NSRC],
    input logic   [QPS_CLASSES-1:0] pop          [NSRC],

    input logic                 pick_valid,
    input logic                 pick_drain,
    input logic [QPS_SRC_W-1:0] pick_src,
    input qps_class_e           pick_cls,
    input token_t               pick_token,

    input logic open,
    input logic room,

    input live_t                        live_in[NPORTS],
    input logic  [QPS_MAX_SRC-1:0][7:0] weights,

    input qps_fc_t                       fc_limit,
    input qps_fc_inf_t                   fc_inf,
    input logic                          fc_limit_valid,
    input logic                          restore_valid,
    input qps_class_e                    restore_cls,
    input logic        [QPS_DCRED_W-1:0] restore_data
);

  localparam int unsigned GEN = NSRC - 1;
  localparam int unsigned WAIT_W = 24;
  localparam int unsigned DEFICIT_FLOOR = 1 << 14;
  localparam int unsigned MAX_TLP_CREDITS = QPS_MAX_PAYLOAD_BYTES / 16;

  // Credit formula of the specification
  function automatic logic hdr_fits(logic [7:0] limit, logic [7:0] consumed, logic [7:0] need);
    logic [7:0] left = limit - consumed - need;
    return left <= 8'd128;
  endfunction

  function automatic logic data_fits(logic [11:0] limit, logic [11:0] consumed, logic [11:0] need);
    logic [11:0] left = limit - consumed - need;
    return left <= 12'd2048;
  endfunction

  logic [7:0] hdr_limit[QPS_CLASSES];
  logic [11:0] data_limit[QPS_CLASSES];
  logic [QPS_CLASSES-1:0] hdr_inf;
  logic [QPS_CLASSES-1:0] data_inf;

  always_comb begin
    hdr_limit[QPS_CLS_P] = fc_limit.ph;
    hdr_limit[QPS_CLS_NP] = fc_limit.nph;
    hdr_limit[QPS_CLS_CPL] = fc_limit.cplh;
    data_limit[QPS_CLS_P] = fc_limit.pd;
    data_limit[QPS_CLS_NP] = fc_limit.npd;
    data_limit[QPS_CLS_CPL] = fc_limit.cpld;
    hdr_inf = {fc_inf.cplh, fc_inf.nph, fc_inf.ph};
    data_inf = {fc_inf.cpld, fc_inf.npd, fc_inf.pd};
  end

  // Count the credits consumed on the partner's link
  logic [7:0] hdr_consumed[QPS_CLASSES];
  logic [11:0] data_consumed[QPS_CLASSES];
  logic open_pick;

  assign open_pick = pick_valid && !pick_drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_consumed <= '{default: '0};
      data_consumed <= '{default: '0};
    end else begin
      for (int c = 0; c < QPS_CLASSES; c++) begin
        logic picked;
        logic restored;
        picked = open_pick && pick_cls == qps_class_e'(c);
        restored = restore_valid && restore_cls == qps_class_e'(c);
        if (!fc_limit_valid) begin
          hdr_consumed[c] <= '0;
          data_consumed[c] <= '0;
        end else begin
          hdr_consumed[c] <= hdr_consumed[c] + 8'(picked) - 8'(restored);
          data_consumed[c] <= data_consumed[c] + (picked ? 12'(pick_token.data_credits) : '0)
              - (restored ? 12'(restore_data) : '0);
        end
      end
    end
  end

  // Keep the last cycle of the partner's limits
  logic valid_before;
  qps_fc_t limit_before;
  qps_fc_inf_t inf_before;
  logic [QPS_MAX_SRC-1:0][7:0] weights_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_before <= 1'b0;
      limit_before <= '0;
      inf_before <= '0;
      weights_before <= '0;
    end else begin
      valid_before <= fc_limit_valid;
      limit_before <= fc_limit;
      inf_before <= fc_inf;
      weights_before <= weights;
    end
  end

  // A decision is a pick of a port source. Generator picks come first and are not counted.
  logic decision;

  assign decision = open_pick && 32'(pick_src) < NPORTS;

  `QPS_ASSERT(generator_not_decision, open_pick && 32'(pick_src) >= NPORTS, 32'(pick_src) == GEN)

  // Bound the decisions that pass over a port head that stays eligible. The generator is served
  // first, so the bound holds while it has nothing queued.
  logic gen_idle;

  assign gen_idle = head_valid[GEN] == '0;

  for (genvar s = 0; s < NPORTS; s++) begin : g_port
    logic [WAIT_W-1:0] bound;

    // Between two grants of this port, each other port gets at most its quantum of grants and
    // two more. With two or more other ports, a port whose deficit fell to the floor can miss
    // the refill decisions until refills bring it back above zero.
    if (DECISIONS != 0) begin : g_fixed
      assign bound = WAIT_W'(DECISIONS);
    end else begin : g_weights
      always_comb begin
        int unsigned others;
        int unsigned round;
        int unsigned rounds;
        int unsigned between;
        others = 0;
        round = 0;
        for (int t = 0; t < NPORTS; t++) begin
          if (t != s && qps_path_depth(CFG, t, PORT, 0) + qps_path_depth(CFG, t, PORT, 1)
              + qps_path_depth(CFG, t, PORT, 2) != 0) begin
            others++;
            round += 32 * ((weights[t] == '0) ? 1 : 32'(weights[t])) + 2;
          end
        end
        rounds = DEFICIT_FLOOR / (32 * ((weights[s] == '0) ? 1 : 32'(weights[s]))) + 2;
        between = (others <= 1) ? round + 1 : rounds * (round + others) + others;
        bound = WAIT_W'((QPS_CLASSES + 1) * (between + 1));
      end
    end

    for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_class
      logic ready;
      logic fits;
      logic eligible;
      logic [WAIT_W-1:0] passed;

      assign ready = head_token[s][c].lines == '0 || !live_in[s].active
          || live_in[s].entry != head_token[s][c].entry || live_in[s].state == QPS_TAIL_GOOD;
      assign fits = (hdr_inf[c] || hdr_fits(hdr_limit[c], hdr_consumed[c], 8'd2))
          && (data_inf[c] || data_fits(data_limit[c], data_consumed[c], 12'(2 * MAX_TLP_CREDITS)));
      assign eligible = open && room && fc_limit_valid && valid_before && fc_limit == limit_before
          && fc_inf == inf_before && head_valid[s][c] && head_order_ok[s][c] && !head_removed[s][c]
          && fits && ready && !restore_valid && gen_idle && weights == weights_before;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) passed <= '0;
        else if (!eligible || pop[s][c]) passed <= '0;
        else if (decision && passed <= bound) passed <= passed + 1'b1;
      end

      `QPS_ASSERT(decision_bound, 1'b1, passed <= bound)
    end
  end

endmodule
