// Ingress start formal harness

module qps_fv_ingress_start
  import qps_pkg::*;
#(
    localparam qps_cfg_t CFG = QPS_CFG_STORAGE,
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned RECORDS = 2,
    localparam int unsigned KINDS = 8
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  switch_reset,
    input logic        [      1:0][RECORDS-1:0]  rec_valid,
    input qps_reason_e                           rec_reason   [2][RECORDS],
    input logic        [QPS_PORT_W-1:0]          rec_source   [2][RECORDS],
    input logic        [      31:0]              rec_dw       [2][RECORDS][4],
    input logic        [      1:0][KINDS-1:0]    error_set,
    input logic        [      1:0]               event_poison,
    input logic        [      1:0]               event_overflow,
    input logic        [      1:0]               event_malformed,
    input logic        [      1:0]               link_up,
    input logic        [      1:0]               fc_limit_valid,
    input logic        [      1:0]               secondary_reset,
    input logic        [      1:0]               link_disable_req,
    input logic        [      1:0]               hot_reset_req,
    input logic        [      1:0]               ingress_quiescent,
    input logic        [      1:0]               egress_drained,
    input logic        [      1:0]               egress_stalled,
    input logic        [      1:0][       4:0]   report_enable,
    input logic        [      1:0]               reg_write,
    input logic        [      1:0][       9:0]   reg_dw,
    input logic        [      1:0][       3:0]   reg_byte_enable,
    input logic        [      1:0][      31:0]   reg_data,
    input logic                                  bridge_reset,
    input qps_cfg_req_t                          cfg_req,
    input logic                                  gen_req_ready,
    input logic        [      31:0]              reg_rdata,
    input logic        [NPORTS-1:0]              config_link_up,
    input logic        [       3:0]              link_speed   [NPORTS],
    input logic        [       5:0]              link_width   [NPORTS],
    input logic        [NPORTS-1:0]              port_open,
    input logic                                  msg_req_ready,
    input logic        [NPORTS-1:0][QPS_STATUS_EVENTS-1:0] status_event,
    input qps_intx_evt_t                         intx_evt,
    input logic        [NPORTS-1:0]              contained,
    input logic        [QPS_LINE_W:0]            buffer_allocated
);

  // Start in reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // Containment state of the upstream port and of a downstream port, checked by the bound
  // properties of the first cycles after reset
  logic [1:0] fc_enable;

  for (genvar i = 0; i < 2; i++) begin : g_port
    // Outputs other than fc_enable are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] reg_value;
    logic port_open_out;
    logic contain_drop;
    logic link_disable;
    logic hot_reset;
    logic link_fall;
    logic [KINDS-1:0] msg_new;
    logic [2*KINDS-1:0] severity;
    logic [3:0] error_detected;
    logic poison_drop;
    logic overflow_close;
    logic malformed_close;
    /* verilator lint_on UNUSEDSIGNAL */

    qps_contain_port #(
        .CFG (CFG),
        .PORT(i)
    ) u_port (
        .clk(clk),
        .rst_n(rst_n),
        .switch_reset(switch_reset),
        .rec_valid(rec_valid[i]),
        .rec_reason(rec_reason[i]),
        .rec_source(rec_source[i]),
        .rec_dw(rec_dw[i]),
        .error_set(error_set[i]),
        .event_poison(event_poison[i]),
        .event_overflow(event_overflow[i]),
        .event_malformed(event_malformed[i]),
        .link_up(link_up[i]),
        .fc_limit_valid(fc_limit_valid[i]),
        .secondary_reset(secondary_reset[i]),
        .link_disable_req(link_disable_req[i]),
        .hot_reset_req(hot_reset_req[i]),
        .ingress_quiescent(ingress_quiescent[i]),
        .egress_drained(egress_drained[i]),
        .egress_stalled(egress_stalled[i]),
        .report_enable(report_enable[i]),
        .reg_write(reg_write[i]),
        .reg_dw(reg_dw[i]),
        .reg_byte_enable(reg_byte_enable[i]),
        .reg_data(reg_data[i]),
        .reg_value(reg_value),
        .port_open(port_open_out),
        .contain_drop(contain_drop),
        .fc_enable(fc_enable[i]),
        .link_disable(link_disable),
        .hot_reset(hot_reset),
        .link_fall(link_fall),
        .msg_new(msg_new),
        .severity(severity),
        .error_detected(error_detected),
        .poison_drop(poison_drop),
        .overflow_close(overflow_close),
        .malformed_close(malformed_close)
    );
  end

  // Configuration unit, whose register reads sample reg_value
  qps_gen_req_t gen_req;
  qps_snap_t snap;
  qps_reg_req_t reg_req;
  logic [NPORTS-1:0] config_secondary_reset;
  logic [NPORTS-1:0] config_link_disable;
  qps_msg_req_t msg_req;
  logic [NPORTS-1:0][7:0] bridge_bus;
  logic [NPORTS-1:0][4:0] config_report_enable;

  qps_config #(
      .CFG(CFG)
  ) u_config (
      .clk(clk),
      .rst_n(rst_n),
      .bridge_reset(bridge_reset),
      .cfg_req(cfg_req),
      .gen_req(gen_req),
      .gen_req_ready(gen_req_ready),
      .snap(snap),
      .reg_req(reg_req),
      .reg_rdata(reg_rdata),
      .link_up(config_link_up),
      .link_speed(link_speed),
      .link_width(link_width),
      .port_open(port_open),
      .secondary_reset(config_secondary_reset),
      .link_disable(config_link_disable),
      .msg_req(msg_req),
      .msg_req_ready(msg_req_ready),
      .bridge_bus(bridge_bus),
      .status_event(status_event),
      .intx_evt(intx_evt),
      .contained(contained),
      .report_enable(config_report_enable),
      .buffer_allocated(buffer_allocated)
  );

endmodule
