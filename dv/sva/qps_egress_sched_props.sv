// Egress scheduler properties

`include "qps_fv_defs.svh"

module qps_egress_sched_props
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter type token_t = qps_token_t,
    parameter type live_t = qps_live_t,
    parameter int unsigned BOUND = 3,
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

    input logic                   pick_valid,
    input logic                   pick_drain,
    input logic   [QPS_SRC_W-1:0] pick_src,
    input qps_class_e             pick_cls,
    input token_t                 pick_token,

    input logic open,
    input logic room,

    input live_t live_in[NPORTS],

    input qps_fc_t                       fc_limit,
    input qps_fc_inf_t                   fc_inf,
    input logic                          fc_limit_valid,
    input logic                          restore_valid,
    input qps_class_e                    restore_cls,
    input logic        [QPS_DCRED_W-1:0] restore_data
);

  localparam int unsigned GEN = NSRC - 1;
  localparam int unsigned WAIT_W = $clog2(BOUND + 2);

  // Credit formula of the specification
  function automatic logic hdr_fits(logic [7:0] limit, logic [7:0] consumed, logic [7:0] need);
    logic [7:0] left = limit - consumed - need;
    return left <= 8'd128;
  endfunction

  function automatic logic data_fits(logic [11:0] limit, logic [11:0] consumed, logic [11:0] need);
    logic [11:0] left = limit - consumed - need;
    return left <= 12'd2048;
  endfunction

  logic [7:0] hdr_limit [QPS_CLASSES];
  logic [11:0] data_limit [QPS_CLASSES];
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

  // Credits consumed on the partner's link, counted from the picks
  logic [7:0] hdr_consumed [QPS_CLASSES];
  logic [11:0] data_consumed [QPS_CLASSES];
  // Held credits are never returned while the link stays up, so they are
  // counted wide enough for any simulation rather than modulo the field.
  logic [31:0] hdr_held [QPS_CLASSES];
  logic [31:0] data_held [QPS_CLASSES];
  logic open_pick;

  assign open_pick = pick_valid && !pick_drain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_consumed <= '{default: '0};
      data_consumed <= '{default: '0};
      hdr_held <= '{default: '0};
      data_held <= '{default: '0};
    end else begin
      for (int c = 0; c < QPS_CLASSES; c++) begin
        logic picked;
        logic restored;
        picked = open_pick && pick_cls == qps_class_e'(c);
        restored = restore_valid && restore_cls == qps_class_e'(c);
        if (!fc_limit_valid) begin
          hdr_consumed[c] <= '0;
          data_consumed[c] <= '0;
          hdr_held[c] <= '0;
          data_held[c] <= '0;
        end else begin
          hdr_consumed[c] <= hdr_consumed[c] + 8'(picked) - 8'(restored);
          data_consumed[c] <= data_consumed[c] + (picked ? 12'(pick_token.data_credits) : '0)
              - (restored ? 12'(restore_data) : '0);
          hdr_held[c] <= hdr_held[c] + 32'(picked) - 32'(restored);
          data_held[c] <= data_held[c] + (picked ? 32'(pick_token.data_credits) : '0)
              - (restored ? 32'(restore_data) : '0);
        end
      end
    end
  end

  // Previous-cycle view of every head
  logic [QPS_CLASSES-1:0] was_valid [NSRC];
  logic [QPS_CLASSES-1:0] was_ok [NSRC];
  logic [QPS_CLASSES-1:0] was_popped [NSRC];
  logic [QPS_CLASSES-1:0] was_removed [NSRC];
  token_t was_token [NSRC][QPS_CLASSES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      was_valid <= '{default: '0};
      was_ok <= '{default: '0};
      was_popped <= '{default: '0};
      was_removed <= '{default: '0};
    end else begin
      was_valid <= head_valid;
      was_ok <= head_order_ok;
      was_popped <= pop;
      was_removed <= head_removed;
    end
  end

  always_ff @(posedge clk) was_token <= head_token;

  // Contract of the partner and the fetch stage
  for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_contract
    `QPS_ASSUME(restore_hdr_held, restore_valid && restore_cls == qps_class_e'(c) && fc_limit_valid,
                hdr_held[c] != '0)
    `QPS_ASSUME(restore_data_held, restore_valid && restore_cls == qps_class_e'(c) && fc_limit_valid,
                32'(restore_data) <= data_held[c])
  end

  logic valid_before;
  logic valid_earlier;
  qps_fc_t limit_before;
  qps_fc_inf_t inf_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_before <= 1'b0;
      valid_earlier <= 1'b0;
      limit_before <= '0;
      inf_before <= '0;
    end else begin
      valid_before <= fc_limit_valid;
      valid_earlier <= valid_before;
      limit_before <= fc_limit;
      inf_before <= fc_inf;
    end
  end

  `QPS_ASSUME(limit_ph_forward, fc_limit_valid && valid_before, 8'(fc_limit.ph - limit_before.ph) <= 8'd128)
  `QPS_ASSUME(limit_nph_forward, fc_limit_valid && valid_before, 8'(fc_limit.nph - limit_before.nph) <= 8'd128)
  `QPS_ASSUME(limit_cplh_forward, fc_limit_valid && valid_before, 8'(fc_limit.cplh - limit_before.cplh) <= 8'd128)
  `QPS_ASSUME(limit_pd_forward, fc_limit_valid && valid_before, 12'(fc_limit.pd - limit_before.pd) <= 12'd2048)
  `QPS_ASSUME(limit_npd_forward, fc_limit_valid && valid_before, 12'(fc_limit.npd - limit_before.npd) <= 12'd2048)
  `QPS_ASSUME(limit_cpld_forward, fc_limit_valid && valid_before, 12'(fc_limit.cpld - limit_before.cpld) <= 12'd2048)
  `QPS_ASSUME(limit_valid_low_twice, valid_earlier && !valid_before, !fc_limit_valid)
  `QPS_ASSUME(infinite_steady, fc_limit_valid && valid_before, fc_inf == inf_before)

  // Heads change only by a pop or a take-back
  for (genvar s = 0; s < NSRC; s++) begin : g_head
    for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_class
      `QPS_ASSUME(head_stays, was_valid[s][c] && !was_popped[s][c] && !was_removed[s][c],
                  head_valid[s][c] && head_token[s][c] == was_token[s][c])
      `QPS_ASSUME(removed_not_popped, head_removed[s][c], !pop[s][c])
    end
  end

  // One pick at a time, of a valid head, and drains of fresh tokens only while the port is not open
  logic [$clog2(NSRC * QPS_CLASSES + 1)-1:0] pops;
  logic picked_head_valid;
  token_t picked_head;

  always_comb begin
    pops = '0;
    picked_head_valid = 1'b0;
    picked_head = '0;
    for (int s = 0; s < NSRC; s++) begin
      for (int c = 0; c < QPS_CLASSES; c++) begin
        pops = pops + pop[s][c];
        if (pick_src == QPS_SRC_W'(s) && pick_cls == qps_class_e'(c)) begin
          picked_head_valid = head_valid[s][c] && pop[s][c];
          picked_head = head_token[s][c];
        end
      end
    end
  end

  `QPS_ASSERT(pick_once, 1'b1, pick_valid ? pops == 1 : pops == 0)
  `QPS_ASSERT(pick_head_valid, pick_valid, picked_head_valid)
  `QPS_ASSERT(pick_token_head, pick_valid, pick_token == picked_head)
  `QPS_ASSERT(drain_only_closed, pick_valid && pick_drain, !open || pick_token.stale)
  `QPS_ASSERT(open_only_open, open_pick, open && room)
  `QPS_ASSERT(stale_never_sent, pick_valid && pick_token.stale, pick_drain)

  // An open pick takes a head that passed the ordering check in the previous
  // cycle and has stayed at the head since
  logic picked_was_ok;

  always_comb begin
    picked_was_ok = 1'b0;
    for (int s = 0; s < NSRC; s++) begin
      for (int c = 0; c < QPS_CLASSES; c++) begin
        if (pop[s][c])
          picked_was_ok = was_valid[s][c] && was_ok[s][c] && !was_popped[s][c] && !was_removed[s][c]
              && !head_removed[s][c] && was_token[s][c] == head_token[s][c];
      end
    end
  end

  `QPS_ASSERT(pick_ordered, open_pick, picked_was_ok)

  // An open pick fits the partner's credits by the credit formula. A pick while
  // the partner's credits are not valid consumes none, and its sop waits for link_up.
  for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_credit
    `QPS_ASSERT(pick_hdr_fits, open_pick && pick_cls == qps_class_e'(c) && fc_limit_valid,
                hdr_inf[c] || hdr_fits(hdr_limit[c], hdr_consumed[c], 8'd1))
    `QPS_ASSERT(pick_data_fits, open_pick && pick_cls == qps_class_e'(c) && fc_limit_valid,
                data_inf[c] || data_fits(data_limit[c], data_consumed[c], 12'(pick_token.data_credits)))
  end

  // A closed port drains a token in every cycle with room
  logic any_head;

  always_comb begin
    any_head = 1'b0;
    for (int s = 0; s < NSRC; s++) if (head_valid[s] != '0) any_head = 1'b1;
  end

  `QPS_ASSERT(drain_progress, !open && room && any_head, pick_valid && pick_drain)

  // An open port with room and a stale head picks in every cycle, and it picks a stale head at
  // least in every second cycle
  logic any_stale;
  logic stale_waited;

  always_comb begin
    any_stale = 1'b0;
    for (int s = 0; s < NSRC; s++)
    for (int c = 0; c < QPS_CLASSES; c++) if (head_valid[s][c] && head_token[s][c].stale) any_stale = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stale_waited <= 1'b0;
    else stale_waited <= open && room && any_stale && !(pick_valid && pick_drain);
  end

  `QPS_ASSERT(stale_progress, open && room && any_stale, pick_valid)
  `QPS_ASSERT(stale_alternate, open && room && any_stale && stale_waited, pick_valid && pick_drain)

  // A head that stays eligible is picked within BOUND cycles. Eligible means
  // open with room, a stable partner limit that covers it, its order check
  // passed and its data ready. A port source is bounded only while the
  // generator, which is served first, and every other port have nothing
  // queued, because the deficit-weighted round robin between ports has no
  // fixed bound. Stale heads, which take turns with fresh ones, are left out.
  logic gen_idle;
  logic [NPORTS-1:0] port_busy;

  assign gen_idle = head_valid[GEN] == '0;

  always_comb for (int s = 0; s < NPORTS; s++) port_busy[s] = head_valid[s] != '0;

  for (genvar s = 0; s < NSRC; s++) begin : g_wait
    for (genvar c = 0; c < QPS_CLASSES; c++) begin : g_class
      logic ready;
      logic fits;
      logic eligible;
      logic others_idle;
      logic [WAIT_W-1:0] waited;

      if (s < NPORTS) begin : g_port
        assign others_idle = gen_idle && (port_busy & ~(NPORTS'(1) << s)) == '0;
        assign ready = head_token[s][c].lines == '0 || !live_in[s].active
            || live_in[s].entry != head_token[s][c].entry || live_in[s].state == QPS_TAIL_GOOD;
      end else begin : g_generator
        assign others_idle = 1'b1;
        assign ready = 1'b1;
      end

      assign fits = (hdr_inf[c] || hdr_fits(hdr_limit[c], hdr_consumed[c], 8'd2))
          && (data_inf[c] || data_fits(data_limit[c], data_consumed[c],
                                        12'(2 * QPS_MAX_PAYLOAD_BYTES / 16)));
      assign eligible = open && room && fc_limit_valid && valid_before && fc_limit == limit_before
          && fc_inf == inf_before && head_valid[s][c] && head_order_ok[s][c] && !head_removed[s][c]
          && fits && ready && !restore_valid && others_idle && !any_stale;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) waited <= '0;
        else if (eligible && !pop[s][c] && waited <= WAIT_W'(BOUND)) waited <= waited + 1'b1;
        else if (!eligible || pop[s][c]) waited <= '0;
      end

      `QPS_ASSERT(pick_bound, 1'b1, waited <= WAIT_W'(BOUND))
    end
  end

endmodule
