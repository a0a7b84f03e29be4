// Egress stale-token properties

`include "qps_fv_defs.svh"

module qps_egress_stale_props
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter type enq_t = qps_enq_t,
    parameter type takeback_req_t = qps_takeback_req_t,
    parameter type token_t = qps_token_t,
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned NSRC = NPORTS + 1,
    localparam int unsigned HELD_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Port state as the egress sees it
    input logic port_open,
    input logic room,

    // Tokens as stamped at their enqueue, and take-backs granted by the queue
    input enq_t            enq_in      [  NSRC],
    input takeback_req_t   takeback_req[NPORTS],
    input logic [NSRC-1:0] taken,

    // Heads offered to the scheduler and departures from the queue
    input logic   [QPS_CLASSES-1:0] head_valid[NSRC],
    input token_t                   head_token[NSRC][QPS_CLASSES],
    input logic   [QPS_CLASSES-1:0] pop       [NSRC],

    // Pick, partner credits consumed by it, and stale token on an accepted beat
    input logic                 pick_valid,
    input logic                 pick_drain,
    input logic [QPS_SRC_W-1:0] pick_src,
    input qps_class_e           pick_cls,
    input token_t               pick_token,
    input logic                 pick_charged,
    input logic                 tx_stale,

    // Qualifier of the stall timer
    input logic fresh_queued
);

  // Stale and fresh tokens of every FIFO, and the stale ones queued behind its fresh group
  logic [HELD_W-1:0] stale_held  [NSRC][QPS_CLASSES];
  logic [HELD_W-1:0] fresh_held  [NSRC][QPS_CLASSES];
  logic [HELD_W-1:0] stale_behind[NSRC][QPS_CLASSES];
  logic [QPS_CLASSES-1:0] push      [NSRC];
  logic [QPS_CLASSES-1:0] take      [NSRC];
  logic [QPS_CLASSES-1:0] head_stale[NSRC];
  logic                   any_fresh;
  logic                   any_stale_head;
  logic                   pick_sent;

  assign pick_sent = pick_valid && !pick_drain;

  // Decode enqueues and take-backs per class
  always_comb begin
    for (int s = 0; s < NSRC; s++) begin
      for (int c = 0; c < QPS_CLASSES; c++) begin
        push[s][c] = enq_in[s].valid && enq_in[s].mask[PORT] && enq_in[s].cls == qps_class_e'(c);
        take[s][c] = 1'b0;
        if (s < NPORTS) take[s][c] = taken[s] && takeback_req[s].cls == qps_class_e'(c);

        // The head is stale while stale tokens wait ahead of the fresh group
        head_stale[s][c] = fresh_held[s][c] == '0 || stale_held[s][c] > stale_behind[s][c];
      end
    end
  end

  // Track the contents, oldest leaving first and the newest taken back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_held   <= '{default: '0};
      fresh_held   <= '{default: '0};
      stale_behind <= '{default: '0};
    end else begin
      for (int s = 0; s < NSRC; s++) begin
        for (int c = 0; c < QPS_CLASSES; c++) begin
          automatic logic [HELD_W-1:0] stale = stale_held[s][c];
          automatic logic [HELD_W-1:0] fresh = fresh_held[s][c];
          automatic logic [HELD_W-1:0] behind = stale_behind[s][c];

          if (pop[s][c]) begin
            if (head_stale[s][c]) stale--;
            else fresh--;
            if (fresh == '0) behind = '0;
          end

          if (take[s][c]) begin
            if (behind != '0) begin
              behind--;
              stale--;
            end else if (fresh != '0) fresh--;
            else stale--;
          end

          if (push[s][c]) begin
            if (enq_in[s].token.stale) begin
              stale++;
              if (fresh != '0) behind++;
            end else begin
              fresh++;
            end
          end

          stale_held[s][c]   <= stale;
          fresh_held[s][c]   <= fresh;
          stale_behind[s][c] <= behind;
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

  for (genvar s = 0; s < NSRC; s++) begin : g_path
    for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_class
      // Stamp stale exactly the tokens queued while the port is closed
      `QPS_ASSERT(stale_stamp, push[s][c], enq_in[s].token.stale == !port_open)

      // Keep one fresh group per FIFO, its stale tokens ahead of it while the port is open
      `QPS_ASSERT(fresh_one_group, push[s][c] && !enq_in[s].token.stale, stale_behind[s][c] == '0)
      `QPS_ASSERT(stale_pop_order, pop[s][c], head_token[s][c].stale == head_stale[s][c])
      `QPS_ASSERT(stale_first, pick_sent && 32'(pick_src) == s && pick_cls == qps_class_e'(c),
                  stale_held[s][c] == '0)
    end
  end

  // A stale token never consumes partner credits and never reaches the link
  `QPS_ASSERT(stale_not_charged, pick_valid && pick_charged, !pick_token.stale)
  `QPS_ASSERT(stale_not_sent, pick_sent, !pick_token.stale)
  `QPS_ASSERT(stale_not_transmitted, 1'b1, !tx_stale)

  // Drain a stale head in every cycle with room
  `QPS_ASSERT(stale_drains, any_stale_head && room, pick_valid)

  // Let the stall timer see fresh tokens only
  `QPS_ASSERT(stall_fresh_only, 1'b1, fresh_queued == any_fresh)

endmodule
