// Buffer bank free-list properties

`include "qps_fv_defs.svh"

module qps_buffer_bank_props #(
    parameter  int unsigned ROWS  = 64,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned COUNT_W = $clog2(ROWS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic             eligible,
    input logic             alloc,
    input logic             write_next,
    input logic [ROW_W-1:0] write_next_row,
    input logic [ ROWS-1:0] free_set,
    input logic [ ROWS-1:0] free_map
);

  // Reference free list, without the row handed out last cycle
  logic [   ROWS-1:0] model_free;
  logic [   ROWS-1:0] handed;
  logic [   ROWS-1:0] expect_free;
  logic [COUNT_W-1:0] model_allocated;
  logic [COUNT_W-1:0] free_rows;
  logic [COUNT_W-1:0] set_rows;
  logic               two_free_before;
  logic               alloc_before;

  assign handed = write_next ? (ROWS'(1) << write_next_row) : '0;
  assign expect_free = model_free & ~handed;

  always_comb begin
    free_rows = '0;
    set_rows  = '0;
    for (int i = 0; i < ROWS; i++) begin
      free_rows = free_rows + COUNT_W'(free_map[i]);
      set_rows  = set_rows + COUNT_W'(free_set[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_free <= '1;
      model_allocated <= '0;
      two_free_before <= 1'b0;
      alloc_before <= 1'b0;
    end else begin
      model_free <= expect_free | free_set;
      model_allocated <= model_allocated + COUNT_W'(write_next) - set_rows;
      two_free_before <= free_rows >= COUNT_W'(2);
      alloc_before <= alloc;
    end
  end

  // Contract of the allocator and the readers
  `QPS_ASSUME(alloc_only_eligible, alloc, eligible)
  `QPS_ASSUME(free_only_allocated, 1'b1, (free_set & expect_free) == '0)

  // A row is handed out only while free, and the bitmap follows every free
  `QPS_ASSERT(alloc_row_was_free, write_next, model_free[write_next_row])
  `QPS_ASSERT(free_map_matches, 1'b1, free_map == expect_free)
  `QPS_ASSERT(free_plus_allocated, 1'b1, free_rows + model_allocated + COUNT_W'(write_next) == COUNT_W'(ROWS))

  // An allocation is written next cycle, and a bank with two free rows stays eligible
  `QPS_ASSERT(alloc_writes_next, 1'b1, write_next == alloc_before)
  `QPS_ASSERT(eligible_has_row, eligible, free_map != '0)
  `QPS_ASSERT(eligible_progress, two_free_before, eligible)

endmodule
