// Order queue properties

`include "qps_fv_defs.svh"

module qps_order_queue_props
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter int unsigned DEPTH_LIMIT = 0,
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned NSRC = NPORTS + 1
) (
    input logic clk,
    input logic rst_n,

    input qps_enq_t          enq_in      [  NSRC],
    input qps_takeback_req_t takeback_req[NPORTS],
    input qps_takeback_rsp_t takeback_rsp[NPORTS],

    input logic       [QPS_CLASSES-1:0] pop          [NSRC],
    input logic       [QPS_CLASSES-1:0] head_valid   [NSRC],
    input qps_token_t                   head_token   [NSRC][QPS_CLASSES],
    input logic       [QPS_CLASSES-1:0] head_order_ok[NSRC],
    input logic                         fresh,

    // FIFOs of the reference that hold a stale token
    output logic [QPS_CLASSES-1:0] stale_queued[NSRC]
);

  function automatic int unsigned limit_depth(int unsigned depth);
    return (DEPTH_LIMIT != 0 && depth > DEPTH_LIMIT) ? DEPTH_LIMIT : depth;
  endfunction

  logic [NSRC-1:0] expect_taken;
  logic [NSRC-1:0] model_fresh;

  for (genvar s = 0; s < NSRC; s++) begin : g_path
    localparam int unsigned DEPTH_P = limit_depth(qps_path_depth(CFG, s, PORT, 32'(QPS_CLS_P)));
    localparam int unsigned DEPTH_NP = limit_depth(qps_path_depth(CFG, s, PORT, 32'(QPS_CLS_NP)));
    localparam int unsigned DEPTH_CPL = limit_depth(qps_path_depth(CFG, s, PORT, 32'(QPS_CLS_CPL)));

    if (DEPTH_P + DEPTH_NP + DEPTH_CPL == 0) begin : g_absent
      assign expect_taken[s] = 1'b0;
      assign model_fresh[s]  = 1'b0;
      assign stale_queued[s] = '0;

      // Check that an absent path shows nothing
      `QPS_ASSUME(absent_no_enq, enq_in[s].valid, !enq_in[s].mask[PORT])
      `QPS_ASSERT(absent_no_head, 1'b1, head_valid[s] == '0)

    end else begin : g_present
      logic                         takeback_valid;
      qps_class_e                   takeback_cls;
      logic       [QPS_ENTRY_W-1:0] takeback_entry;

      if (s < NPORTS) begin : g_ingress
        assign takeback_valid = takeback_req[s].valid && takeback_req[s].mask[PORT];
        assign takeback_cls   = takeback_req[s].cls;
        assign takeback_entry = takeback_req[s].entry;
      end else begin : g_generator
        assign takeback_valid = 1'b0;
        assign takeback_cls   = QPS_CLS_P;
        assign takeback_entry = '0;
      end

      qps_path_props #(
          .DEPTH_P  (DEPTH_P),
          .DEPTH_NP (DEPTH_NP),
          .DEPTH_CPL(DEPTH_CPL),
          .TAKEBACK (s < NPORTS)
      ) u_path (
          .clk(clk),
          .rst_n(rst_n),
          .enq_valid(enq_in[s].valid && enq_in[s].mask[PORT]),
          .enq_cls(enq_in[s].cls),
          .enq_token(enq_in[s].token),
          .takeback_valid(takeback_valid),
          .takeback_cls(takeback_cls),
          .takeback_entry(takeback_entry),
          .pop(pop[s]),
          .head_valid(head_valid[s]),
          .head_token(head_token[s]),
          .head_order_ok(head_order_ok[s]),
          .expect_taken(expect_taken[s]),
          .model_fresh(model_fresh[s]),
          .stale_queued(stale_queued[s])
      );
    end
  end

  // Answer every take-back in the next cycle
  for (genvar s = 0; s < NPORTS; s++) begin : g_answer
    logic asked;
    logic granted;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        asked   <= 1'b0;
        granted <= 1'b0;
      end else begin
        asked   <= takeback_req[s].valid && takeback_req[s].mask[PORT];
        granted <= expect_taken[s];
      end
    end

    `QPS_ASSERT(answer_once, 1'b1, takeback_rsp[s].valid == asked)
    `QPS_ASSERT(answer_taken, takeback_rsp[s].valid, takeback_rsp[s].taken == granted)
    `QPS_ASSERT(answer_quiet, !takeback_rsp[s].valid, !takeback_rsp[s].taken)
  end

  // Show a fresh token exactly while the reference holds one
  `QPS_ASSERT(fresh_matches, 1'b1, fresh == (model_fresh != '0))

endmodule
