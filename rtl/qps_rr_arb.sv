// Round-robin arbiter

module qps_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] request,
    input  logic         advance,
    output logic [N-1:0] grant
);

  logic [N-1:0] mask;
  logic [N-1:0] masked;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked = request & mask;
  assign masked_grant = masked & (~masked + 1'b1);
  assign plain_grant = request & (~request + 1'b1);
  assign grant = (masked != '0) ? masked_grant : plain_grant;

  // Rotate priority past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mask <= '1;
    else if (advance && grant != '0) mask <= ~((grant << 1) - 1'b1) & ~grant;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("qps_rr_arb: grant not one-hot");
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("qps_rr_arb: grant without request");
`endif

endmodule
