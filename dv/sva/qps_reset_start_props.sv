// Properties of the first cycles after reset

`include "qps_fv_defs.svh"

module qps_reset_start_props #(
    parameter bit CONTAIN = 1'b1,
    parameter int unsigned SETTLE_MAX = 3
) (
    input logic       clk,
    input logic       rst_n,
    input logic       fc_enable,
    input logic [1:0] settle,
    input logic       reg_valid
);

  // Count the first cycles after reset
  logic [1:0] cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= '0;
    else if (cycle != 2'd3) cycle <= cycle + 1'b1;
  end

  if (CONTAIN) begin : g_contain
    // No FC initialization starts in the first cycle, and the hold ignores quiescent in the second
    `QPS_ASSERT(fc_enable_starts_low, cycle == 2'd0, !fc_enable)
    `QPS_ASSERT(quiescent_ignored, cycle == 2'd1, settle != 2'(SETTLE_MAX))
  end else begin : g_config
    // No register read is presented in the second cycle
    `QPS_ASSERT(no_early_read, cycle == 2'd1, !reg_valid)
  end

endmodule
