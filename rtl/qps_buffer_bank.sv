// Line buffer bank

module qps_buffer_bank #(
    parameter  int unsigned ROWS  = 64,
    parameter  int unsigned WIDTH = 512,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned HALF  = WIDTH / 2
) (
    input logic clk,
    input logic rst_n,

    // Allocation, decided from the registered eligible flag
    output logic eligible,
    input  logic alloc,

    // Write decided last cycle, issued next cycle
    output logic             write_next,
    output logic [ROW_W-1:0] write_next_row,
    input  logic [WIDTH-1:0] write_data,

    // Read granted this cycle, issued next cycle
    input  logic             read_grant,
    input  logic [ROW_W-1:0] read_row,
    output logic [WIDTH-1:0] read_data,

    // Free bitmap
    input  logic [ROWS-1:0] free_set,
    output logic [ROWS-1:0] free_map
);

  logic [ ROWS-1:0] free_q;
  logic [ROW_W-1:0] keep_row_q;
  logic             keep_any_q;
  logic [ROW_W-1:0] skip_row_q;
  logic             skip_any_q;
  logic             used_q;
  logic [ROW_W-1:0] row1_q;
  logic             write_q;
  logic [ROW_W-1:0] row2_q;
  logic             read_q;
  logic [ROW_W-1:0] read_row_q;
  logic [ROW_W-1:0] alloc_row;
  logic [ ROWS-1:0] alloc_onehot;
  logic [ROW_W-1:0] keep_row_d;
  logic             keep_any_d;
  logic [ROW_W-1:0] skip_row_d;
  logic             skip_any_d;
  logic [ROW_W-1:0] lowest_first;
  logic [ROW_W-1:0] lowest_second;
  logic             lowest_any;
  logic             lowest_two_any;
  logic             candidate_lowest;
  logic             macro_enable;
  logic [ROW_W-1:0] macro_addr;

  // Two lowest set bits by a log-depth prefix count saturating at two
  function automatic logic [2*ROW_W+1:0] lowest_two(logic [ROWS-1:0] bits);
    logic [ ROWS-1:0] one;
    logic [ ROWS-1:0] two;
    logic [ ROWS-1:0] first_onehot;
    logic [ ROWS-1:0] second_onehot;
    logic [ROW_W-1:0] first;
    logic [ROW_W-1:0] second;
    one = bits;
    two = '0;
    for (int shift = 1; shift < ROWS; shift = shift * 2) begin
      two = two | (two << shift) | (one & (one << shift));
      one = one | (one << shift);
    end
    first_onehot = bits & ~(one << 1);
    second_onehot = bits & (one << 1) & ~(two << 1);
    first = '0;
    second = '0;
    for (int i = 0; i < ROWS; i++) begin
      if (first_onehot[i]) first = first | ROW_W'(i);
      if (second_onehot[i]) second = second | ROW_W'(i);
    end
    return {two[ROWS-1], one[ROWS-1], second, first};
  endfunction

  // Candidate row from registered state
  // The previous allocation is not yet in keep_*, so a bank used last cycle
  // offers the lowest row other than the one it gave then.
  assign alloc_row = used_q ? skip_row_q : keep_row_q;
  assign eligible = used_q ? skip_any_q : keep_any_q;
  assign alloc_onehot = ROWS'(1) << alloc_row;

  // Skip the candidate by taking the second row when it is the lowest
  assign {lowest_two_any, lowest_any, lowest_second, lowest_first} = lowest_two(free_q);
  assign candidate_lowest = (alloc_row == lowest_first);
  assign keep_row_d = lowest_first;
  assign keep_any_d = lowest_any;
  assign skip_row_d = candidate_lowest ? lowest_second : lowest_first;
  assign skip_any_d = candidate_lowest ? lowest_two_any : lowest_any;

  // Update bitmap and candidates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
      keep_row_q <= ROW_W'(0);
      keep_any_q <= 1'b1;
      skip_row_q <= ROW_W'(1);
      skip_any_q <= 1'b1;
    end else begin
      free_q <= (free_q & ~(alloc ? alloc_onehot : '0)) | free_set;
      keep_row_q <= keep_row_d;
      keep_any_q <= keep_any_d;
      skip_row_q <= skip_row_d;
      skip_any_q <= skip_any_d;
    end
  end

  // Pipeline the write and the read to the macro cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q <= 1'b0;
      row1_q <= '0;
      write_q <= 1'b0;
      row2_q <= '0;
      read_q <= 1'b0;
      read_row_q <= '0;
    end else begin
      used_q <= alloc;
      row1_q <= alloc_row;
      write_q <= used_q;
      row2_q <= row1_q;
      read_q <= read_grant;
      read_row_q <= read_row;
    end
  end

  assign write_next = used_q;
  assign write_next_row = row1_q;
  assign free_map = free_q;

  // Macro pair, one access per cycle
  assign macro_enable = write_q || read_q;
  assign macro_addr = write_q ? row2_q : read_row_q;

  for (genvar half = 0; half < 2; half++) begin : g_macro
    qps_ram_1p #(
        .DEPTH(ROWS),
        .WIDTH(HALF)
    ) u_ram (
        .clk(clk),
        .enable(macro_enable),
        .write(write_q),
        .addr(macro_addr),
        .write_data(write_data[half*HALF+:HALF]),
        .read_data(read_data[half*HALF+:HALF])
    );
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> eligible)
  else $error("qps_buffer_bank: allocation of a bank without a free row");
  assert property (@(posedge clk) disable iff (!rst_n) (free_set & free_q) == '0)
  else $error("qps_buffer_bank: free of a free row");
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !free_set[alloc_row])
  else $error("qps_buffer_bank: row freed while it is allocated");
  assert property (@(posedge clk) disable iff (!rst_n) read_grant |-> !used_q)
  else $error("qps_buffer_bank: read granted against a write");
  assert property (@(posedge clk) disable iff (!rst_n) !(write_q && read_q))
  else $error("qps_buffer_bank: read and write in one macro cycle");
  assert property (@(posedge clk) disable iff (!rst_n) eligible |-> free_q[alloc_row])
  else $error("qps_buffer_bank: eligible bank offers row %0d, which is not free", alloc_row);
`endif

endmodule
