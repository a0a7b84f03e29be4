// Egress order queue

module qps_order_queue
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter type enq_t = qps_enq_t,
    parameter type takeback_req_t = qps_takeback_req_t,
    parameter type takeback_rsp_t = qps_takeback_rsp_t,
    parameter type token_t = qps_token_t,
    parameter int unsigned DEPTH_LIMIT = 0,
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned NSRC = NPORTS + 1
) (
    input logic clk,
    input logic rst_n,

    // Tokens from every source, take-back from every ingress
    input  enq_t          enq_in      [  NSRC],
    input  takeback_req_t takeback_req[NPORTS],
    output takeback_rsp_t takeback_rsp[NPORTS],

    // Heads of every FIFO
    input  logic   [QPS_CLASSES-1:0] pop          [NSRC],
    output logic   [QPS_CLASSES-1:0] head_valid   [NSRC],
    output token_t                   head_token   [NSRC][QPS_CLASSES],
    output logic   [QPS_CLASSES-1:0] head_order_ok[NSRC],
    output logic   [QPS_CLASSES-1:0] head_removed [NSRC],
    output logic                     empty,

    // Some token was enqueued while the port was open
    output logic fresh
);

  // Cap a FIFO depth when a limit is set
  function automatic int unsigned limit_depth(int unsigned depth);
    return (DEPTH_LIMIT != 0 && depth > DEPTH_LIMIT) ? DEPTH_LIMIT : depth;
  endfunction

  logic [NSRC-1:0] taken;
  logic [NSRC-1:0] busy;
  logic [NSRC-1:0] path_fresh;

  for (genvar s = 0; s < NSRC; s++) begin : g_path
    localparam int unsigned DEPTH_P = limit_depth(qps_path_depth(CFG, s, PORT, 32'(QPS_CLS_P)));
    localparam int unsigned DEPTH_NP = limit_depth(qps_path_depth(CFG, s, PORT, 32'(QPS_CLS_NP)));
    localparam int unsigned DEPTH_CPL = limit_depth(qps_path_depth(CFG, s, PORT, 32'(QPS_CLS_CPL)));

    if (DEPTH_P + DEPTH_NP + DEPTH_CPL == 0) begin : g_absent
      assign head_valid[s] = '0;
      assign head_token[s] = '{default: '0};
      assign head_order_ok[s] = '0;
      assign head_removed[s] = '0;
      assign taken[s] = 1'b0;
      assign path_fresh[s] = 1'b0;

`ifndef SYNTHESIS
      assert property (@(posedge clk) disable iff (!rst_n)
          !(enq_in[s].valid && enq_in[s].mask[PORT]) && pop[s] == '0)
      else $error("qps_order_queue: token on an absent path");
`endif

    end else begin : g_queue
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

      qps_egress_path_queue #(
          .token_t  (token_t),
          .DEPTH_P  (DEPTH_P),
          .DEPTH_NP (DEPTH_NP),
          .DEPTH_CPL(DEPTH_CPL)
      ) u_path (
          .clk(clk),
          .rst_n(rst_n),
          .enq_valid(enq_in[s].valid && enq_in[s].mask[PORT]),
          .enq_cls(enq_in[s].cls),
          .enq_token(enq_in[s].token),
          .takeback_valid(takeback_valid),
          .takeback_cls(takeback_cls),
          .takeback_entry(takeback_entry),
          .takeback_taken(taken[s]),
          .pop(pop[s]),
          .head_valid(head_valid[s]),
          .head_token(head_token[s]),
          .head_order_ok(head_order_ok[s]),
          .head_removed(head_removed[s]),
          .fresh(path_fresh[s])
      );
    end

    assign busy[s] = |head_valid[s];
  end

  assign empty = (busy == '0);
  assign fresh = (path_fresh != '0);

  // Answer every take-back addressed to this egress in the next cycle
  for (genvar s = 0; s < NPORTS; s++) begin : g_answer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        takeback_rsp[s] <= '0;
      end else begin
        takeback_rsp[s] <= '0;
        takeback_rsp[s].valid <= takeback_req[s].valid && takeback_req[s].mask[PORT];
        takeback_rsp[s].taken <= taken[s];
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar s = 0; s < NSRC; s++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pop[s]))
    else $error("qps_order_queue: two pops of one source in one cycle");
  end
  assert property (@(posedge clk) disable iff (!rst_n) !taken[NSRC-1])
  else $error("qps_order_queue: take-back on the generator path");
`endif

endmodule
