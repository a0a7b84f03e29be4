// INTx aggregation and MSI of the virtual bridges

module qps_config_interrupt
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter type msg_req_t = qps_msg_req_t,
    parameter type intx_evt_t = qps_intx_evt_t,
    localparam int unsigned NPORTS = qps_num_ports(CFG)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // INTx messages at the head of the upstream posted path
    input intx_evt_t         intx_evt,
    input logic [NPORTS-1:0] port_open,

    // Interrupts of the bridges
    input logic [NPORTS-1:0] own_interrupt,
    input logic [NPORTS-1:0] msi_event,
    input logic [      63:0] msi_address  [NPORTS],
    input logic [      15:0] msi_data     [NPORTS],
    input logic [NPORTS-1:0] bus_master,

    output msg_req_t msg_req,
    input  logic     msg_req_ready
);

  localparam int unsigned WIRES = 4;

  logic [WIRES-1:0] port_wires[NPORTS];
  logic [WIRES-1:0] upstream_wires;
  logic [WIRES-1:0] sent_wires;
  logic [WIRES-1:0] wire_change;
  logic [NPORTS-1:0] msi_pending;
  logic [NPORTS-1:0] msi_choice;
  logic [NPORTS-1:0] msi_taken;
  logic [WIRES-1:0] wire_choice;
  logic take;
  logic msg_valid;
  msg_req_t msg_fields;
  logic msi_send;
  logic [QPS_PORT_W-1:0] msi_port;
  logic [63:0] msi_address_sel;
  logic [15:0] msi_data_sel;

  // Hold the wires of each downstream port, clear while the port is closed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < NPORTS; k++) port_wires[k] <= '0;
    end else begin
      for (int unsigned k = 0; k < NPORTS; k++) begin
        if (clear || k == 0 || !port_open[k]) port_wires[k] <= '0;
        else if (intx_evt.valid && 32'(intx_evt.port) == k)
          port_wires[k][intx_evt.intx] <= intx_evt.level;
      end
    end
  end

  // Swizzle by device number and add each bridge's own INTA
  always_comb begin
    upstream_wires = '0;
    for (int unsigned k = 1; k < NPORTS; k++) begin
      for (int unsigned i = 0; i < WIRES; i++) begin
        if (port_wires[k][i]) upstream_wires[(i+k-1)%WIRES] = 1'b1;
      end
      if (own_interrupt[k]) upstream_wires[(k-1)%WIRES] = 1'b1;
    end
  end

  // Pick the next message, wire changes first
  assign wire_change = upstream_wires ^ sent_wires;
  assign wire_choice = wire_change & (~wire_change + 1'b1);
  assign msi_choice = msi_pending & (~msi_pending + 1'b1);
  assign take = !msg_valid || msg_req_ready;
  assign msi_taken = (take && wire_change == '0) ? msi_choice : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_wires <= '0;
      msi_pending <= '0;
      msg_valid <= 1'b0;
    end else if (clear) begin
      sent_wires <= '0;
      msi_pending <= '0;
      msg_valid <= 1'b0;
    end else begin
      if (take) begin
        msg_valid <= wire_change != '0 || msi_send;
        sent_wires <= sent_wires ^ wire_choice;
      end
      msi_pending <= (msi_pending & ~msi_taken) | msi_event;
    end
  end

  // An MSI is dropped without a trace unless both bridges may master
  always_comb begin
    msi_send = 1'b0;
    msi_port = '0;
    msi_address_sel = '0;
    msi_data_sel = '0;
    for (int unsigned k = 1; k < NPORTS; k++) begin
      if (msi_choice[k] && bus_master[k] && bus_master[0]) begin
        msi_send = 1'b1;
        msi_port = QPS_PORT_W'(k);
        msi_address_sel = msi_address[k];
        msi_data_sel = msi_data[k];
      end
    end
  end

  // Build the message fields, read only while the message is valid
  always_ff @(posedge clk) begin
    if (take) begin
      msg_fields <= '0;
      if (wire_change != '0) begin
        for (int unsigned w = 0; w < WIRES; w++) begin
          if (wire_choice[w]) begin
            msg_fields.intx <= 2'(w);
            msg_fields.kind <= upstream_wires[w] ? QPS_MSG_ASSERT_INTX : QPS_MSG_DEASSERT_INTX;
          end
        end
      end else begin
        msg_fields.kind <= QPS_MSG_MSI;
        msg_fields.port <= msi_port;
        msg_fields.address <= msi_address_sel;
        msg_fields.data <= {16'h0000, msi_data_sel};
      end
    end
  end

  always_comb begin
    msg_req = msg_fields;
    msg_req.valid = msg_valid;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    msg_req.valid && !msg_req_ready |=> msg_req.valid && $stable(
      msg_req
  ))
  else $error("qps_config_interrupt: message changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) !msi_event[0] && !own_interrupt[0])
  else $error("qps_config_interrupt: interrupt from the upstream bridge");
`endif

endmodule
