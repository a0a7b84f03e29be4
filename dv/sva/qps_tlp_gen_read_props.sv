// Generator header-read properties

`include "qps_fv_defs.svh"

module qps_tlp_gen_read_props
  import qps_pkg::*;
#(
    parameter int unsigned NSRC = 6
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 read_present,
    input logic [QPS_SRC_W-1:0] read_src
);

  // A header read names a source, so the default of the grant mux is never used
  `QPS_ASSERT(read_names_source, read_present, 32'(read_src) < NSRC)

endmodule
