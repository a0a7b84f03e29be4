// Buffer bank formal harness

module qps_fv_buffer_bank #(
    parameter  int unsigned ROWS  = 8,
    parameter  int unsigned WIDTH = 2,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             alloc,
    input logic [WIDTH-1:0] write_data,
    input logic             read_grant,
    input logic [ROW_W-1:0] read_row,
    input logic [ ROWS-1:0] free_set
);

  logic             eligible;
  logic             write_next;
  logic [ROW_W-1:0] write_next_row;
  logic [WIDTH-1:0] read_data;
  logic [ ROWS-1:0] free_map;

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Keep reads off write cycles, as the buffer does
  always_comb if (rst_n) assume (!(read_grant && write_next));

  qps_buffer_bank #(
      .ROWS (ROWS),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .eligible(eligible),
      .alloc(alloc),
      .write_next(write_next),
      .write_next_row(write_next_row),
      .write_data(write_data),
      .read_grant(read_grant),
      .read_row(read_row),
      .read_data(read_data),
      .free_set(free_set),
      .free_map(free_map)
  );

  qps_buffer_bank_props #(
      .ROWS(ROWS)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .eligible(eligible),
      .alloc(alloc),
      .write_next(write_next),
      .write_next_row(write_next_row),
      .free_set(free_set),
      .free_map(free_map)
  );

endmodule
