// Reset synchronizer wrapper

module qps_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    input  logic clear,
    output logic rst_n_sync
);

  logic [STAGES-1:0] chain;

  // Assert asynchronously or on a synchronous clear, release on the clock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chain <= '0;
    else if (clear) chain <= '0;
    else chain <= {chain[STAGES-2:0], 1'b1};
  end

  assign rst_n_sync = chain[STAGES-1];

endmodule
