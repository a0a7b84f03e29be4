// Property macros

`ifndef QPS_FV_DEFS_SVH
`define QPS_FV_DEFS_SVH

// Yosys takes only immediate assertions, so the formal build writes each
// implication as one clocked expression. Simulation keeps the concurrent form.
`ifdef FORMAL
`define QPS_ASSERT(label, lhs, rhs) \
  always @(posedge clk) if (rst_n) label: assert (!(lhs) || (rhs));
`define QPS_ASSUME(label, lhs, rhs) \
  always @(posedge clk) if (rst_n) label: assume (!(lhs) || (rhs));
`define QPS_ASSUME_FORMAL(label, lhs, rhs) \
  always @(posedge clk) if (rst_n) label: assume (!(lhs) || (rhs));
`else
`define QPS_ASSERT(label, lhs, rhs) \
  label: assert property (@(posedge clk) disable iff (!rst_n) (lhs) |-> (rhs)) \
  else $error("%m: %s failed", `"label`");
`define QPS_ASSUME(label, lhs, rhs) \
  label: assert property (@(posedge clk) disable iff (!rst_n) (lhs) |-> (rhs)) \
  else $error("%m: %s failed", `"label`");
`define QPS_ASSUME_FORMAL(label, lhs, rhs)
`endif

`endif
