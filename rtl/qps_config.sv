// Configuration space of the virtual bridges

module qps_config
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter type cfg_req_t = qps_cfg_req_t,
    parameter type gen_req_t = qps_gen_req_t,
    parameter type reg_req_t = qps_reg_req_t,
    parameter type msg_req_t = qps_msg_req_t,
    parameter type intx_evt_t = qps_intx_evt_t,
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned STATUS_EVENTS = QPS_STATUS_EVENTS
) (
    input logic clk,
    input logic rst_n,

    // Hot reset of the bridges, from the upstream link-down until the link is up again
    input logic bridge_reset,

    // Local accesses from the upstream ingress, answered through the generator
    input  cfg_req_t cfg_req,
    output gen_req_t gen_req,
    input  logic     gen_req_ready,

    // Routing snapshot
    output qps_snap_t snap,

    // Registers held by the containment unit
    output reg_req_t        reg_req,
    input  logic     [31:0] reg_rdata,

    // Link state and control
    input  logic [NPORTS-1:0] link_up,
    input  logic [       3:0] link_speed     [NPORTS],
    input  logic [       5:0] link_width     [NPORTS],
    input  logic [NPORTS-1:0] port_open,
    output logic [NPORTS-1:0] secondary_reset,
    output logic [NPORTS-1:0] link_disable,

    // Interrupt messages
    output msg_req_t                   msg_req,
    input  logic                       msg_req_ready,
    // Bus each bridge captured from its last Type 0 configuration write
    output logic     [NPORTS-1:0][7:0] bridge_bus,

    // Status bits set by other units, one pulse per event
    input logic [NPORTS-1:0][STATUS_EVENTS-1:0] status_event,

    // Assert_INTx or Deassert_INTx of a downstream port at the head of the upstream posted path
    input intx_evt_t intx_evt,

    // CONTAINED of each downstream port
    input logic [NPORTS-1:0] contained,

    // Error reporting enables of each bridge for the containment unit
    output logic [NPORTS-1:0][4:0] report_enable,

    // Allocated lines of the shared buffer
    input logic [QPS_LINE_W:0] buffer_allocated
);

  localparam int unsigned QUEUE_DEPTH = QPS_NP_SLOTS_MAX;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {cfg_req_t req;} queued_t;

  typedef enum logic [1:0] {
    S_IDLE,
    S_ACCESS,
    S_REMOTE,
    S_REPLY
  } state_e;

  // Registers kept by the containment unit
  localparam logic [9:0] REG_BUF_STATUS = 10'h055;

  function automatic logic remote_register(logic [9:0] reg_dw);
    return (reg_dw >= 10'h042 && reg_dw <= 10'h04d) || (reg_dw >= 10'h058 && reg_dw <= 10'h061);
  endfunction

  state_e state;
  queued_t push_data;
  queued_t head;
  cfg_req_t current;
  logic queue_empty;
  logic queue_full;
  logic [COUNT_W-1:0] queue_count;
  logic pop;
  logic [COUNT_W-1:0] discard;
  logic [31:0] reply_data;
  logic hot_reset;
  logic reg_valid;
  reg_req_t reg_fields;
  logic gen_valid;
  gen_req_t gen_fields;

  logic [31:0] bridge_rdata[NPORTS];
  logic [NPORTS-1:0] bridge_write;
  qps_bridge_snap_t bridge_fields[NPORTS];
  logic [NPORTS-1:0] bridge_secondary_reset;
  logic [NPORTS-1:0] bridge_link_disable;
  logic [NPORTS-1:0] own_interrupt;
  logic [NPORTS-1:0] msi_event;
  logic [63:0] msi_address[NPORTS];
  logic [15:0] msi_data[NPORTS];
  logic [NPORTS-1:0] bus_master;

  // A link that is still down after rst_n is no hot reset, so hardware events of that time
  // (a downstream link-up, a UR answer) set their status bits
  assign hot_reset = bridge_reset;

  // Queue requests waiting for service
  assign push_data = '{req: cfg_req};

  qps_fifo #(
      .data_t(queued_t),
      .DEPTH (QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(cfg_req.valid),
      .push_data(push_data),
      .pop(pop),
      .head(head),
      .empty(queue_empty),
      .full(queue_full),
      .count(queue_count)
  );

  // A hot reset discards every queued request without a completion, including those still
  // queued when the link is back up
  assign pop = !queue_empty && (hot_reset || discard != '0 || state == S_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) discard <= '0;
    else if (hot_reset) discard <= queue_count + COUNT_W'(cfg_req.valid) - COUNT_W'(pop);
    else if (pop && discard != '0) discard <= discard - 1'b1;
  end

  // Bridges
  for (genvar b = 0; b < NPORTS; b++) begin : g_bridge
    assign bridge_write[b] = state == S_ACCESS && current.write && 32'(current.bridge) == b;
    assign bus_master[b]   = bridge_fields[b].bus_master;

    qps_config_bridge #(
        .CFG (CFG),
        .PORT(b)
    ) u_bridge (
        .clk(clk),
        .rst_n(rst_n),
        .clear(hot_reset),
        .write(bridge_write[b]),
        .reg_dw(current.reg_dw),
        .byte_enable(current.byte_enable),
        .wdata(current.data),
        .rdata(bridge_rdata[b]),
        .link_up(link_up[b]),
        .link_speed(link_speed[b]),
        .link_width(link_width[b]),
        .contained(contained[b]),
        .status_event(status_event[b]),
        .fields(bridge_fields[b]),
        .secondary_reset(bridge_secondary_reset[b]),
        .link_disable(bridge_link_disable[b]),
        .own_interrupt(own_interrupt[b]),
        .msi_event(msi_event[b]),
        .msi_address(msi_address[b]),
        .msi_data(msi_data[b]),
        .report_enable(report_enable[b])
    );
  end

  // Serve one access at a time
  logic start;
  logic reply_load;

  assign start = state == S_IDLE && !queue_empty && discard == '0;
  assign reply_load = state == S_REPLY && !gen_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      reg_valid <= 1'b0;
      gen_valid <= 1'b0;
    end else if (hot_reset) begin
      state <= S_IDLE;
      reg_valid <= 1'b0;
      gen_valid <= 1'b0;
    end else begin
      reg_valid <= start && remote_register(head.req.reg_dw);

      unique case (state)
        S_IDLE: if (start) state <= S_ACCESS;
        S_ACCESS: state <= remote_register(current.reg_dw) ? S_REMOTE : S_REPLY;
        S_REMOTE: state <= S_REPLY;
        default: begin
          if (!gen_valid) gen_valid <= 1'b1;
          else if (gen_req_ready) begin
            gen_valid <= 1'b0;
            state <= S_IDLE;
          end
        end
      endcase
    end
  end

  // Access and reply data, read only in the states that own them
  always_ff @(posedge clk) begin
    if (start) begin
      current <= head.req;
      reg_fields.valid <= 1'b0;
      reg_fields.write <= head.req.write;
      reg_fields.port <= head.req.bridge;
      reg_fields.reg_dw <= head.req.reg_dw;
      reg_fields.byte_enable <= head.req.byte_enable;
      reg_fields.data <= head.req.data;
    end

    if (state == S_ACCESS) begin
      reply_data <= '0;
      for (int unsigned b = 0; b < NPORTS; b++) begin
        if (32'(current.bridge) == b) reply_data <= bridge_rdata[b];
      end
      if (current.reg_dw == REG_BUF_STATUS && current.bridge == '0) begin
        reply_data <= {5'd0, buffer_allocated, 5'd0, 11'(QPS_LINES) - buffer_allocated};
      end
    end else if (state == S_REMOTE) begin
      reply_data <= reg_rdata;
    end

    if (reply_load) begin
      gen_fields.valid <= 1'b0;
      gen_fields.src <= current.src;
      gen_fields.entry <= current.entry;
      gen_fields.status <= QPS_CPL_SC;
      gen_fields.with_data <= !current.write;
      gen_fields.data <= current.write ? '0 : reply_data;
      gen_fields.passes_posted <= current.write;
      gen_fields.bridge <= current.bridge;
    end
  end

  always_comb begin
    reg_req = reg_fields;
    reg_req.valid = reg_valid;
    gen_req = gen_fields;
    gen_req.valid = gen_valid;
  end

  // Capture the bus number of every write a bridge completes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_bus <= '0;
    end else if (hot_reset) begin
      bridge_bus <= '0;
    end else begin
      for (int unsigned b = 0; b < NPORTS; b++) begin
        if (bridge_write[b]) bridge_bus[b] <= current.bus;
      end
    end
  end

  // Copy the routing fields one cycle behind the registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap <= '0;
      secondary_reset <= '0;
      link_disable <= '0;
    end else begin
      snap <= '0;
      for (int unsigned b = 0; b < NPORTS; b++) snap[b] <= bridge_fields[b];
      for (int unsigned b = 0; b < NPORTS; b++) begin
        secondary_reset[b] <= bridge_secondary_reset[b] || (b != 0 && bridge_secondary_reset[0]);
      end
      link_disable <= bridge_link_disable;
    end
  end

  // Interrupt messages
  qps_config_interrupt #(
      .CFG(CFG),
      .msg_req_t(msg_req_t),
      .intx_evt_t(intx_evt_t)
  ) u_interrupt (
      .clk(clk),
      .rst_n(rst_n),
      .clear(hot_reset),
      .intx_evt(intx_evt),
      .port_open(port_open),
      .own_interrupt(own_interrupt),
      .msi_event(msi_event),
      .msi_address(msi_address),
      .msi_data(msi_data),
      .bus_master(bus_master),
      .msg_req(msg_req),
      .msg_req_ready(msg_req_ready)
  );

  // The queue stands for the valid flag of a request
  logic unused_valid;
  assign unused_valid = current.valid;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) cfg_req.valid |-> !queue_full || pop)
  else $error("qps_config: request queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
    cfg_req.valid |-> 32'(cfg_req.bridge) < NPORTS)
  else $error("qps_config: request for a bridge that does not exist");
  assert property (@(posedge clk) disable iff (!rst_n || hot_reset)
    gen_req.valid && !gen_req_ready |=> hot_reset || (gen_req.valid && $stable(
      gen_req
  )))
  else $error("qps_config: completion request changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_n) gen_req.valid |-> state == S_REPLY)
  else $error("qps_config: completion request outside the reply state");
  assert property (@(posedge clk) disable iff (!rst_n)
    reg_req.valid |=> state == S_REMOTE || hot_reset)
  else $error("qps_config: register read data not collected");
  assert property (@(posedge clk) disable iff (!rst_n) discard <= queue_count)
  else $error("qps_config: more requests to discard than queued");
`endif

endmodule
