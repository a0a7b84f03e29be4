// Egress stale-token properties

`include "qps_fv_defs.svh"

module qps_egress_stale_props
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter type token_t = qps_token_t,
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned NSRC = NPORTS + 1,
    localparam int unsigned HELD_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Port state as the egress sees it
    input logic open,
    input logic room,

    // Tokens queued in this cycle, with the stamp each got at its enqueue
    input logic [QPS_CLASSES-1:0] enq_valid[NSRC],
    input logic [QPS_CLASSES-1:0] enq_stale[NSRC],

    // Heads and departures
    input logic   [QPS_CLASSES-1:0] head_valid[NSRC],
    input token_t                   head_token[NSRC][QPS_CLASSES],
    input logic   [QPS_CLASSES-1:0] pop       [NSRC],

    // The pick, whether it consumed partner credits and whether it goes to the link
    input logic                 pick_valid,
    input logic [QPS_SRC_W-1:0] pick_src,
    input qps_class_e           pick_cls,
    input token_t               pick_token,
    input logic                 pick_charged,
    input logic                 pick_sent,

    // Qualifier of the stall timer
    input logic fresh_queued
);

  // Count the stale and fresh tokens held on every path
  logic [HELD_W-1:0] stale_held[NSRC][QPS_CLASSES];
  logic [HELD_W-1:0] fresh_held[NSRC][QPS_CLASSES];
  logic any_fresh;
  logic any_stale_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_held <= '{default: '0};
      fresh_held <= '{default: '0};
    end else begin
      for (int s = 0; s < NSRC; s++) begin
        for (int c = 0; c < QPS_CLASSES; c++) begin
          logic gone_stale;
          logic gone_fresh;
          gone_stale = pop[s][c] && head_token[s][c].stale;
          gone_fresh = pop[s][c] && !head_token[s][c].stale;
          stale_held[s][c] <= stale_held[s][c] + HELD_W'(enq_valid[s][c] && enq_stale[s][c])
              - HELD_W'(gone_stale);
          fresh_held[s][c] <= fresh_held[s][c] + HELD_W'(enq_valid[s][c] && !enq_stale[s][c])
              - HELD_W'(gone_fresh);
        end
      end
    end
  end

  always_comb begin
    any_fresh = 1'b0;
    any_stale_head = 1'b0;
    for (int s = 0; s < NSRC; s++) begin
      for (int c = 0; c < QPS_CLASSES; c++) begin
        if (fresh_held[s][c] != '0) any_fresh = 1'b1;
        if (head_valid[s][c] && head_token[s][c].stale) any_stale_head = 1'b1;
      end
    end
  end

  // A token is stale exactly when its port was closed at its enqueue
  for (genvar s = 0; s < NSRC; s++) begin : g_path
    for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_class
      `QPS_ASSERT(stale_stamp, enq_valid[s][c], enq_stale[s][c] == !open)
      `QPS_ASSERT(stale_first, pick_sent && 32'(pick_src) == s && pick_cls == qps_class_e'(c),
                  stale_held[s][c] == '0)
    end
  end

  // A stale token never consumes partner credits and never reaches the link
  `QPS_ASSERT(stale_not_charged, pick_valid && pick_charged, !pick_token.stale)
  `QPS_ASSERT(stale_not_sent, pick_valid && pick_sent, !pick_token.stale)

  // Stale heads drain one per cycle with room
  `QPS_ASSERT(stale_drains, any_stale_head && room, pick_valid)

  // The stall timer sees only fresh tokens
  `QPS_ASSERT(stall_fresh_only, 1'b1, fresh_queued == any_fresh)

endmodule
