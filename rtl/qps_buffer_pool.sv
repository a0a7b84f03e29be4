// Shared line pool

module qps_buffer_pool #(
    parameter int unsigned PORTS = 5,
    parameter int unsigned CLASSES = 3,
    parameter int unsigned POOL_LINES = 86,
    parameter int unsigned LOW_LINES = 8,
    parameter int unsigned HIGH_LINES = 24,
    localparam int unsigned COUNT_W = $clog2(POOL_LINES + 1),
    localparam int unsigned RANK_W = $clog2(PORTS + 1),
    localparam int unsigned PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1,
    localparam int unsigned CLASS_W = $clog2(CLASSES)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [  PORTS-1:0] grow,
    input  logic [  PORTS-1:0] shrink,
    input  logic [CLASS_W-1:0] cls   [PORTS],
    output logic [  PORTS-1:0] grant,
    output logic               low
);

  logic [COUNT_W-1:0] avail_q;
  logic [COUNT_W-1:0] avail_d;
  logic               low_q;
  logic [COUNT_W-1:0] room_q;
  logic [  PORTS-1:0] grant_q;
  logic [ PORT_W-1:0] ptr_q;
  logic [  PORTS-1:0] late;
  logic [ RANK_W-1:0] rank       [PORTS];
  logic [  PORTS-1:0] take;
  logic [ RANK_W-1:0] take_count;
  logic [ RANK_W-1:0] give_count;
  logic [COUNT_W-1:0] grown_q    [PORTS] [CLASSES];

  // Rank requests in rotating order
  always_comb begin
    for (int p = 0; p < PORTS; p++) late[p] = (PORT_W'(p) >= ptr_q);
    take_count = '0;
    give_count = '0;
    for (int p = 0; p < PORTS; p++) begin
      rank[p] = '0;
      for (int v = 0; v < PORTS; v++) begin
        if (v != p) begin
          rank[p] = rank[p] + RANK_W'(grow[v]
              && ((late[v] && !late[p]) || ((v < p) && (late[v] == late[p]))));
        end
      end
      take[p] = grow[p] && (COUNT_W'(rank[p]) < avail_q);
      take_count = take_count + RANK_W'(take[p]);
      give_count = give_count + RANK_W'(shrink[p]);
    end
    avail_d = avail_q - COUNT_W'(take_count) + COUNT_W'(give_count);
  end

  // Count pool lines and answer next cycle
  // The low flag holds from below LOW_LINES until HIGH_LINES are back, so a
  // class that took the pool gives back several lines before anyone grows.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q <= COUNT_W'(POOL_LINES);
      low_q   <= 1'b0;
      room_q  <= '0;
      grant_q <= '0;
      ptr_q   <= '0;
    end else begin
      avail_q <= avail_d;
      low_q   <= (avail_d < COUNT_W'(LOW_LINES)) || (low_q && avail_d < COUNT_W'(HIGH_LINES));
      room_q  <= (avail_d < COUNT_W'(HIGH_LINES)) ? COUNT_W'(HIGH_LINES) - avail_d : '0;
      grant_q <= take;
      ptr_q   <= (ptr_q == PORT_W'(PORTS - 1)) ? '0 : ptr_q + 1'b1;
    end
  end

  // Count grown lines per port and class
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int c = 0; c < CLASSES; c++) grown_q[p][c] <= '0;
      end
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        for (int c = 0; c < CLASSES; c++) begin
          if (CLASS_W'(c) == cls[p]) begin
            grown_q[p][c] <= grown_q[p][c] + COUNT_W'(take[p]) - COUNT_W'(shrink[p]);
          end
        end
      end
    end
  end

  assign grant = grant_q;

  // Count shrinks in flight as given back
  // A credit manager decides a shrink with the flag of its cycle, and the line
  // reaches avail_q two edges later. The flag drops as soon as the shrinks on
  // this cycle's requests fill the room below HIGH_LINES, to keep a port from
  // giving one line past the mark.
  assign low = low_q && COUNT_W'(give_count) < room_q;

`ifndef SYNTHESIS
  initial
    assert (LOW_LINES + PORTS <= HIGH_LINES && HIGH_LINES <= POOL_LINES)
    else
      $error(
          "qps_buffer_pool: low and high marks %0d and %0d do not fit %0d ports and a pool of %0d",
          LOW_LINES,
          HIGH_LINES,
          PORTS,
          POOL_LINES
      );

  assert property (@(posedge clk) disable iff (!rst_n) avail_q < COUNT_W'(LOW_LINES) |-> low)
  else $error("qps_buffer_pool: %0d lines left and the pool is not low", avail_q);
  assert property (@(posedge clk) disable iff (!rst_n) avail_q >= COUNT_W'(HIGH_LINES) |-> !low)
  else $error("qps_buffer_pool: %0d lines left and the pool is still low", avail_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      low |-> 32'(avail_q) + 32'(give_count) < HIGH_LINES)
  else $error("qps_buffer_pool: %0d lines left, %0d coming back and the pool is still low",
              avail_q, give_count);

  logic [31:0] grown_total;
  always_comb begin
    grown_total = '0;
    for (int p = 0; p < PORTS; p++) begin
      for (int c = 0; c < CLASSES; c++) grown_total = grown_total + 32'(grown_q[p][c]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) 32'(avail_q) + grown_total == POOL_LINES)
  else
    $error(
        "qps_buffer_pool: pool lines %0d plus grown lines %0d differ from %0d",
        avail_q,
        grown_total,
        POOL_LINES
    );

  for (genvar p = 0; p < PORTS; p++) begin : g_port_checks
    assert property (@(posedge clk) disable iff (!rst_n)
        (grow[p] || shrink[p]) |-> (32'(cls[p]) < CLASSES))
    else $error("qps_buffer_pool: port %0d names class %0d", p, cls[p]);
    assert property (@(posedge clk) disable iff (!rst_n)
        shrink[p] |-> (32'(cls[p]) < CLASSES) && grown_q[p][cls[p]] != '0)
    else $error("qps_buffer_pool: port %0d shrinks class %0d without a grown line", p, cls[p]);
  end
`endif

endmodule
