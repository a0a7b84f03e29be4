// One-port RAM wrapper

module qps_ram_1p #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  // Map the data store shape to the platform macro
`ifdef QPS_ASAP7_MACROS
  localparam bit UseMacro = (DEPTH == 64) && (WIDTH == 256);

  // Stop on an array that the flow would refuse as flops
  if (!UseMacro && (DEPTH * WIDTH > 4096)) begin : g_no_macro
    $error("qps_ram_1p: no macro for %0d x %0d", DEPTH, WIDTH);
  end

  if (UseMacro) begin : g_macro
    fakeram7_64x256 u_macro (
        .clk(clk),
        .ce_in(enable),
        .we_in(write),
        .addr_in(addr),
        .wd_in(write_data),
        .rd_out(read_data)
    );
  end
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    // Write, or read with a registered output
    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) mem[addr] <= write_data;
        else read_data <= mem[addr];
      end
    end
  end

endmodule
