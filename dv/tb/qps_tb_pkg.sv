// Switch testbench package

package qps_tb_pkg;

  // Build shape
`ifdef QPS_BUILD_ACCEL
  localparam string BUILD_NAME = "accel";
  localparam int NUM_DOWN = 2;
  localparam int DOWN_BYTES = 64;
  localparam int DOWN_LANES = 8;
  localparam bit PEER_TO_PEER = 1'b1;
`else
  localparam string BUILD_NAME = "storage";
  localparam int NUM_DOWN = 4;
  localparam int DOWN_BYTES = 32;
  localparam int DOWN_LANES = 4;
  localparam bit PEER_TO_PEER = 1'b0;
`endif
  localparam int NUM_PORTS = NUM_DOWN + 1;

  `include "qps_tb_report.svh"
  typedef class qps_cover;
  `include "qps_tb_tlp.svh"
  `include "qps_tb_dll.svh"
  `include "qps_tb_scoreboard.svh"
  `include "qps_tb_regs.svh"
  `include "qps_tb_model.svh"
  `include "qps_tb_env.svh"
  `include "qps_tb_cover.svh"
  `include "qps_tb_test.svh"
  `include "qps_tb_tests.svh"
  `include "qps_tb_directed.svh"
  `include "qps_tb_contain_tests.svh"
  `include "qps_tb_config_tests.svh"
  `include "qps_tb_error_tests.svh"
  `include "qps_tb_null_tests.svh"
  `include "qps_tb_reopen_tests.svh"
  `include "qps_tb_release_tests.svh"
  `include "qps_tb_framing_tests.svh"
  `include "qps_tb_eop_tests.svh"
  `include "qps_tb_pool_tests.svh"
  `include "qps_tb_route_tests.svh"
  `include "qps_tb_regs_tests.svh"
  `include "qps_tb_kinds_tests.svh"
  `include "qps_tb_poison_tests.svh"
  `include "qps_tb_trigger_tests.svh"

endpackage
