// Flop FIFO

module qps_fifo #(
    parameter type data_t = logic [31:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                push,
    input  data_t               push_data,
    input  logic                pop,
    output data_t               head,
    output logic                empty,
    output logic                full,
    output logic  [COUNT_W-1:0] count
);

  data_t slots[DEPTH];
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;

  assign empty = (count == '0);
  assign full  = (count == COUNT_W'(DEPTH));
  assign head  = slots[read_ptr];

  // Advance pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      if (push) write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      if (pop) read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Store data
  always_ff @(posedge clk) begin
    if (push) slots[write_ptr] <= push_data;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop)
  else $error("qps_fifo: push into a full FIFO");
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("qps_fifo: pop from an empty FIFO");
`endif

endmodule
