// ASAP7 memory macro models

`timescale 1ns / 1ps

// One-port RAM core
module qps_gls_ram_1p #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 256,
    parameter ADDR_W = 6
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input      [ADDR_W-1:0] addr_in,
    input      [ WIDTH-1:0] wd_in,
    output reg [ WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer word;

  // Write, or read into the output register. The output holds during a
  // write. An unknown enable, write or address spoils the whole array, so
  // that a gate-level run cannot hide a bad access.
  always @(posedge clk) begin
    if (^ce_in === 1'bx) begin
      for (word = 0; word < DEPTH; word = word + 1) mem[word] <= {WIDTH{1'bx}};
      rd_out <= {WIDTH{1'bx}};
    end else if (ce_in) begin
      if (^{we_in, addr_in} === 1'bx) begin
        for (word = 0; word < DEPTH; word = word + 1) mem[word] <= {WIDTH{1'bx}};
        rd_out <= {WIDTH{1'bx}};
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

// One-read one-write register file core
module qps_gls_regfile #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6
) (
    input                   rclk,
    input                   ren_in,
    input      [ADDR_W-1:0] raddr_in,
    output reg [ WIDTH-1:0] rdata_out,
    input                   wclk,
    input                   wen_in,
    input      [ADDR_W-1:0] waddr_in,
    input      [ WIDTH-1:0] wdata_in,
    input      [ WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer word;

  // Read the old contents, also of a word written at the same edge
  always @(posedge rclk) begin
    if (^ren_in === 1'bx || (ren_in && ^raddr_in === 1'bx))
      rdata_out <= {WIDTH{1'bx}};
    else if (ren_in) rdata_out <= mem[raddr_in];
  end

  // Write the masked bits
  always @(posedge wclk) begin
    if (^wen_in === 1'bx || (wen_in && ^waddr_in === 1'bx)) begin
      for (word = 0; word < DEPTH; word = word + 1) mem[word] <= {WIDTH{1'bx}};
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule

// Data store macro, 64 words of 256 bits
module fakeram7_64x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  5:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);

  qps_gls_ram_1p #(
      .DEPTH (64),
      .WIDTH (256),
      .ADDR_W(6)
  ) u_core (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

// Register file, 128 words of 64 bits
module fakeregfile_128x64 (
    input         rclk,
    input         ren_in,
    input  [ 6:0] raddr_in,
    output [63:0] rdata_out,
    input         wclk,
    input         wen_in,
    input  [ 6:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);

  qps_gls_regfile #(
      .DEPTH (128),
      .WIDTH (64),
      .ADDR_W(7)
  ) u_core (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );

endmodule

// Register file, 64 words of 64 bits
module fakeregfile_64x64 (
    input         rclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out,
    input         wclk,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);

  qps_gls_regfile #(
      .DEPTH (64),
      .WIDTH (64),
      .ADDR_W(6)
  ) u_core (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );

endmodule

// Register file, 32 words of 46 bits
module fakeregfile_32x46 (
    input         rclk,
    input         ren_in,
    input  [ 4:0] raddr_in,
    output [45:0] rdata_out,
    input         wclk,
    input         wen_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in
);

  qps_gls_regfile #(
      .DEPTH (32),
      .WIDTH (46),
      .ADDR_W(5)
  ) u_core (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );

endmodule
