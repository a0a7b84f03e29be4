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
`ifdef QPS_ASAP7_MACROS
  localparam bit UseMacro = (DEPTH * WIDTH) > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    // Pick the smallest register file that covers the depth, and stack
    // 128-row files for deeper arrays
    localparam int unsigned TileDepth = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned TileWidth = (TileDepth == 32) ? 46 : 64;
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned Columns = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullAddrW = TileAddrW + RowW;
    localparam int unsigned FullWidth = Columns * TileWidth;

    logic [FullAddrW-1:0] read_full;
    logic [FullAddrW-1:0] write_full;
    logic [TileAddrW-1:0] read_word;
    logic [TileAddrW-1:0] write_word;
    logic [     RowW-1:0] read_row;
    logic [     RowW-1:0] write_row;
    logic [     RowW-1:0] read_row_q;
    logic [FullWidth-1:0] write_wide;
    logic [FullWidth-1:0] tile_data  [Rows];

    // Split the address into row and word
    assign read_full  = FullAddrW'(read_addr);
    assign write_full = FullAddrW'(write_addr);
    assign read_word  = read_full[TileAddrW-1:0];
    assign write_word = write_full[TileAddrW-1:0];
    assign read_row   = read_full[TileAddrW+:RowW];
    assign write_row  = write_full[TileAddrW+:RowW];
    assign write_wide = FullWidth'(write_data);

    // Select the row read in the previous cycle. The select has no reset,
    // because the read data is undefined before the first read anyway.
    if (Rows > 1) begin : g_row_select
      always_ff @(posedge clk) begin
        if (read_enable) read_row_q <= read_row;
      end
    end else begin : g_one_row
      assign read_row_q = '0;
    end

    assign read_data = tile_data[read_row_q][WIDTH-1:0];

    // Tile the register files in depth and width
    for (genvar row = 0; row < Rows; row++) begin : g_row
      localparam logic [RowW-1:0] ThisRow = RowW'(unsigned'(row));

      logic read_here;
      logic write_here;

      assign read_here  = read_enable && (read_row == ThisRow);
      assign write_here = write_enable && (write_row == ThisRow);

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (TileDepth == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk(clk),
              .ren_in(read_here),
              .raddr_in(read_word),
              .rdata_out(tile_data[row][column*TileWidth+:TileWidth]),
              .wclk(clk),
              .wen_in(write_here),
              .waddr_in(write_word),
              .wdata_in(write_wide[column*TileWidth+:TileWidth]),
              .wmask_in({TileWidth{1'b1}})
          );
        end else if (TileDepth == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .ren_in(read_here),
              .raddr_in(read_word),
              .rdata_out(tile_data[row][column*TileWidth+:TileWidth]),
              .wclk(clk),
              .wen_in(write_here),
              .waddr_in(write_word),
              .wdata_in(write_wide[column*TileWidth+:TileWidth]),
              .wmask_in({TileWidth{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .ren_in(read_here),
              .raddr_in(read_word),
              .rdata_out(tile_data[row][column*TileWidth+:TileWidth]),
              .wclk(clk),
              .wen_in(write_here),
              .waddr_in(write_word),
              .wdata_in(write_wide[column*TileWidth+:TileWidth]),
              .wmask_in({TileWidth{1'b1}})
          );
        end
      end
    end
  end else begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) mem[write_addr] <= write_data;
    end

    always_ff @(posedge clk) begin
      if (read_enable) read_data <= mem[read_addr];
    end
  end

endmodule
