// One-read one-write RAM wrapper

module qps_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data
);

  // Write in one cycle, read registered in the next; a read of the address
  // written in the same cycle returns the old contents.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (write_enable) mem[write_addr] <= write_data;
  end

  always_ff @(posedge clk) begin
    if (read_enable) read_data <= mem[read_addr];
  end

endmodule
