// Testbench port interface

interface qps_port_if (
    input logic clk
);

  // Receive beats toward the switch
  logic                         rx_valid;
  logic                         rx_sop;
  logic                         rx_eop;
  logic                         rx_nullify;
  logic                 [511:0] rx_data;
  logic                 [  4:0] rx_dwords;

  // Transmit beats from the switch
  logic                         tx_valid;
  logic                         tx_sop;
  logic                         tx_eop;
  logic                         tx_nullify;
  logic                         tx_ready;
  logic                 [511:0] tx_data;
  logic                 [  4:0] tx_dwords;

  // Link status and control
  logic                         link_up;
  logic                 [  3:0] link_speed;
  logic                 [  5:0] link_width;
  logic                         link_disable;
  logic                         hot_reset;

  // Flow-control credits
  logic                         fc_valid;
  qps_pkg::qps_fc_t             fc_adv;
  qps_pkg::qps_fc_t             fc_limit;
  qps_pkg::qps_fc_inf_t         fc_inf;
  logic                         fc_limit_valid;

  // Sample switch outputs as they were before the edge
  clocking cb @(posedge clk);
    default input #1step;
    input tx_valid, tx_sop, tx_eop, tx_nullify, tx_data, tx_dwords;
    input link_disable, hot_reset, fc_valid, fc_adv;
  endclocking

endinterface

// Reset and clock observation for the test
interface qps_ctrl_if (
    input logic clk
);
  logic rst_n;

  clocking cb @(posedge clk);
  endclocking

  // Give the asynchronous reset a falling edge whatever the random initial state
  initial begin
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
  end
endinterface
