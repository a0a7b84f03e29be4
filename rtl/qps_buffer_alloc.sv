// Line buffer bank allocator

module qps_buffer_alloc #(
    parameter int unsigned WRITERS = 5,
    parameter int unsigned BANKS = 16,
    localparam int unsigned WRITER_W = (WRITERS > 1) ? $clog2(WRITERS) : 1,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned RANK_W = $clog2(BANKS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Registered state of writers and banks
    input logic [WRITERS-1:0] pending,
    input logic [WRITERS-1:0] urgent,
    input logic [  BANKS-1:0] eligible,

    // Decision of this cycle
    output logic [ WRITERS-1:0] place,
    output logic [  BANK_W-1:0] place_bank   [WRITERS],
    output logic [   BANKS-1:0] alloc,
    output logic [WRITER_W-1:0] alloc_writer [  BANKS]
);
  // Move the bank order three banks a cycle. With a step of one, the writer order, which moves a
  // waiting writer one rank forward each cycle, cancelled it, so a writer kept one bank for up to
  // WRITERS lines in a row and two x8 egresses reading such TLPs met on that bank line after line.
  // The step is odd to visit every bank, and a writer placed in two cycles in a row while every
  // bank is eligible moves by 2 or by WRITERS + 2 banks.
  localparam int unsigned BANK_STEP = 3;

  logic [WRITER_W-1:0] writer_ptr_q;
  logic [  BANK_W-1:0] bank_ptr_q;
  logic [ WRITERS-1:0] writer_late;
  logic [   BANKS-1:0] bank_late;
  logic [  RANK_W-1:0] writer_rank    [WRITERS];
  logic [  RANK_W-1:0] bank_rank      [  BANKS];
  logic [  RANK_W-1:0] pending_count;
  logic [  RANK_W-1:0] eligible_count;
  logic [   BANKS-1:0] match          [WRITERS];
  logic [ WRITERS-1:0] writer_before  [WRITERS];
  logic [   BANKS-1:0] bank_before    [  BANKS];

  // Rotate both priorities every cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_ptr_q <= '0;
      bank_ptr_q   <= '0;
    end else begin
      writer_ptr_q <= (writer_ptr_q == WRITER_W'(WRITERS - 1)) ? '0 : writer_ptr_q + 1'b1;
      bank_ptr_q   <= bank_ptr_q + BANK_W'(BANK_STEP);
    end
  end

  // Order positions from each pointer
  always_comb begin
    for (int w = 0; w < WRITERS; w++) writer_late[w] = (WRITER_W'(w) >= writer_ptr_q);
    for (int b = 0; b < BANKS; b++) bank_late[b] = (BANK_W'(b) >= bank_ptr_q);
    for (int w = 0; w < WRITERS; w++) begin
      for (int v = 0; v < WRITERS; v++) begin
        writer_before[w][v] = (writer_late[v] && !writer_late[w])
            || ((v < w) && (writer_late[v] == writer_late[w]));
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      for (int c = 0; c < BANKS; c++) begin
        bank_before[b][c] = (bank_late[c] && !bank_late[b])
            || ((c < b) && (bank_late[c] == bank_late[b]));
      end
    end
  end

  // Rank writers: urgent first, then rotating order
  always_comb begin
    pending_count = '0;
    for (int w = 0; w < WRITERS; w++) begin
      pending_count  = pending_count + RANK_W'(pending[w]);
      writer_rank[w] = '0;
      for (int v = 0; v < WRITERS; v++) begin
        if (v != w) begin
          writer_rank[w] = writer_rank[w] + RANK_W'(pending[v] && ((urgent[v] && !urgent[w])
              || ((urgent[v] == urgent[w]) && writer_before[w][v])));
        end
      end
    end
  end

  // Rank banks in rotating order
  always_comb begin
    eligible_count = '0;
    for (int b = 0; b < BANKS; b++) begin
      eligible_count = eligible_count + RANK_W'(eligible[b]);
      bank_rank[b]   = '0;
      for (int c = 0; c < BANKS; c++) begin
        if (c != b) bank_rank[b] = bank_rank[b] + RANK_W'(eligible[c] && bank_before[b][c]);
      end
    end
  end

  // Pair the k-th writer with the k-th bank
  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      for (int b = 0; b < BANKS; b++) begin
        match[w][b] = pending[w] && eligible[b] && (bank_rank[b] == writer_rank[w]);
      end
    end
  end

  always_comb begin
    for (int w = 0; w < WRITERS; w++) begin
      place[w] = pending[w] && (writer_rank[w] < eligible_count);
      place_bank[w] = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (match[w][b]) place_bank[w] = place_bank[w] | BANK_W'(b);
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      alloc[b] = eligible[b] && (bank_rank[b] < pending_count);
      alloc_writer[b] = '0;
      for (int w = 0; w < WRITERS; w++) begin
        if (match[w][b]) alloc_writer[b] = alloc_writer[b] | WRITER_W'(w);
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar w = 0; w < WRITERS; w++) begin : g_writer_checks
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match[w]))
    else $error("qps_buffer_alloc: writer %0d matched to several banks", w);
    assert property (@(posedge clk) disable iff (!rst_n) place[w] == (match[w] != '0))
    else $error("qps_buffer_alloc: writer %0d placement and bank disagree", w);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_checks
    logic [WRITERS-1:0] takers;
    always_comb for (int w = 0; w < WRITERS; w++) takers[w] = match[w][b];
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(takers))
    else $error("qps_buffer_alloc: bank %0d given to several writers", b);
    assert property (@(posedge clk) disable iff (!rst_n) alloc[b] == (takers != '0))
    else $error("qps_buffer_alloc: bank %0d allocation and writer disagree", b);
  end

  // Place as many lines as there are pending writers and eligible banks
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      place
  ) == ((pending_count < eligible_count) ? pending_count : eligible_count))
  else $error("qps_buffer_alloc: allocation not work-conserving");
`endif

endmodule
