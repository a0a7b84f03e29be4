// One-port RAM wrapper

module qps_ram_1p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

`ifdef QPS_ASAP7_MACROS
  if (DEPTH == 64 && WIDTH == 256) begin : g_macro
    fakeram7_64x256 u_macro (
        .clk(clk),
        .ce_in(enable),
        .we_in(write),
        .addr_in(addr),
        .wd_in(write_data),
        .rd_out(read_data)
    );
  end else begin : g_array
`else
  begin : g_array
`endif
    logic [WIDTH-1:0] mem[DEPTH];

    // Read before write, registered output
    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) mem[addr] <= write_data;
        else read_data <= mem[addr];
      end
    end
  end

endmodule
