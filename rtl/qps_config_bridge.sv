// Registers of one virtual bridge

module qps_config_bridge
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Register access
    input  logic        write,
    input  logic [ 9:0] reg_dw,
    input  logic [ 3:0] byte_enable,
    input  logic [31:0] wdata,
    output logic [31:0] rdata,

    // Link state and hardware events
    input logic       link_up,
    input logic [3:0] link_speed,
    input logic [5:0] link_width,
    input logic       contained,
    input logic [9:0] status_event,

    // Fields used elsewhere
    output qps_bridge_snap_t        fields,
    output logic                    secondary_reset,
    output logic                    link_disable,
    output logic                    own_interrupt,
    output logic                    msi_event,
    output logic             [63:0] msi_address,
    output logic             [15:0] msi_data,
    output logic             [ 4:0] report_enable
);

  localparam bit DOWN = (PORT != 0);
  localparam int unsigned NPORTS = qps_num_ports(CFG);
  localparam logic [15:0] VENDOR_ID = 16'h0000;
  localparam logic [15:0] DEVICE_ID = DOWN ? 16'h5101 : 16'h5100;
  localparam logic [5:0] MAX_LANES = DOWN ? 6'(CFG.down_lanes) : 6'd8;

  // Dwords that hold writable state
  localparam int unsigned R_COMMAND = 0;
  localparam int unsigned R_CACHE_LINE = 1;
  localparam int unsigned R_BUS = 2;
  localparam int unsigned R_MEM = 3;
  localparam int unsigned R_PREF = 4;
  localparam int unsigned R_PREF_BASE_UPPER = 5;
  localparam int unsigned R_PREF_LIMIT_UPPER = 6;
  localparam int unsigned R_BRIDGE_CONTROL = 7;
  localparam int unsigned R_DEVICE_CONTROL = 8;
  localparam int unsigned R_LINK_CONTROL = 9;
  localparam int unsigned R_SLOT_CONTROL = 10;
  localparam int unsigned R_DEVICE_CONTROL_2 = 11;
  localparam int unsigned R_LINK_CONTROL_2 = 12;
  localparam int unsigned R_MSI_CONTROL = 13;
  localparam int unsigned R_MSI_ADDRESS = 14;
  localparam int unsigned R_MSI_UPPER = 15;
  localparam int unsigned R_MSI_DATA = 16;
  // QPS_CTN_CTL lives in the containment unit. CPL_CA and INT_EN are copied here from the
  // writes that pass through, because the snapshot and the interrupts need them.
  localparam int unsigned R_CTN_CTL = 17;
  localparam int unsigned R_ACC_CTL = 18;
  localparam int unsigned R_EGR_CTL = 19;
  localparam int unsigned R_ARB_WEIGHT0 = 20;
  localparam int unsigned R_ARB_WEIGHT1 = 21;
  localparam int unsigned R_STALL_TIMEOUT = 22;
  localparam int unsigned R_SECONDARY_STATUS = 23;
  localparam int unsigned NREGS = 24;

  // Status bits set by hardware events
  localparam int unsigned EV_CORRECTABLE = 0;
  localparam int unsigned EV_NONFATAL = 1;
  localparam int unsigned EV_FATAL = 2;
  localparam int unsigned EV_UNSUPPORTED = 3;
  localparam int unsigned EV_TARGET_ABORT = 4;
  localparam int unsigned EV_SYSTEM_ERROR = 5;
  localparam int unsigned EV_PARITY = 6;
  localparam int unsigned EV_SEC_TARGET_ABORT = 7;
  localparam int unsigned EV_SEC_SYSTEM_ERROR = 8;
  localparam int unsigned EV_SEC_PARITY = 9;

  function automatic logic [9:0] reg_dword(int unsigned index);
    case (index)
      R_COMMAND: return 10'h001;
      R_CACHE_LINE: return 10'h003;
      R_BUS: return 10'h006;
      R_MEM: return 10'h008;
      R_PREF: return 10'h009;
      R_PREF_BASE_UPPER: return 10'h00a;
      R_PREF_LIMIT_UPPER: return 10'h00b;
      R_BRIDGE_CONTROL: return 10'h00f;
      R_DEVICE_CONTROL: return 10'h012;
      R_LINK_CONTROL: return 10'h014;
      R_SLOT_CONTROL: return 10'h016;
      R_DEVICE_CONTROL_2: return 10'h01a;
      R_LINK_CONTROL_2: return 10'h01c;
      R_MSI_CONTROL: return 10'h020;
      R_MSI_ADDRESS: return 10'h021;
      R_MSI_UPPER: return 10'h022;
      R_MSI_DATA: return 10'h023;
      R_CTN_CTL: return 10'h042;
      R_ACC_CTL: return 10'h04e;
      R_EGR_CTL: return 10'h04f;
      R_ARB_WEIGHT0: return 10'h050;
      R_ARB_WEIGHT1: return 10'h051;
      R_STALL_TIMEOUT: return 10'h052;
      default: return 10'h007;
    endcase
  endfunction

  // Ports that send to this bridge's egress
  function automatic logic [QPS_MAX_PORTS-1:0] weight_sources();
    logic [QPS_MAX_PORTS-1:0] sources = '0;
    for (int unsigned p = 0; p < NPORTS; p++) sources[p] = qps_can_reach(CFG, p, PORT);
    return sources;
  endfunction

  // Egress control bits that software can write
  function automatic logic [QPS_MAX_PORTS-1:0] egress_writable();
    logic [QPS_MAX_PORTS-1:0] bits = '0;
    for (int unsigned p = 1; p < NPORTS; p++) bits[p] = DOWN && p != PORT && CFG.p2p_enable;
    return bits;
  endfunction

  // Egress control bits fixed at 1 because the build blocks peer-to-peer
  function automatic logic [QPS_MAX_PORTS-1:0] egress_fixed();
    logic [QPS_MAX_PORTS-1:0] bits = '0;
    for (int unsigned p = 1; p < NPORTS; p++) bits[p] = DOWN && p != PORT && !CFG.p2p_enable;
    return bits;
  endfunction

  function automatic logic [31:0] weight_mask(int unsigned first);
    logic [31:0] mask = '0;
    logic [QPS_MAX_PORTS-1:0] sources = weight_sources();
    for (int unsigned p = first; p < QPS_MAX_PORTS && p < first + 4; p++) begin
      if (sources[p]) mask[8*(p-first)+:8] = 8'hff;
    end
    return mask;
  endfunction

  function automatic logic [31:0] weight_reset(int unsigned first);
    logic [31:0] value = '0;
    logic [QPS_MAX_PORTS-1:0] sources = weight_sources();
    for (int unsigned p = first; p < QPS_MAX_PORTS && p < first + 4; p++) begin
      if (sources[p]) value[8*(p-first)+:8] = 8'd8;
    end
    return value;
  endfunction

  // Writable bits of each register
  function automatic logic [31:0] rw_mask(int unsigned index);
    case (index)
      R_COMMAND: return DOWN ? 32'h0000_0546 : 32'h0000_0146;
      R_CACHE_LINE: return 32'h0000_00ff;
      R_BUS: return 32'h00ff_ffff;
      R_MEM: return 32'hfff0_fff0;
      R_PREF: return 32'hfff0_fff0;
      R_PREF_BASE_UPPER: return 32'hffff_ffff;
      R_PREF_LIMIT_UPPER: return 32'hffff_ffff;
      R_BRIDGE_CONTROL: return 32'h0043_00ff;
      R_DEVICE_CONTROL: return 32'h0000_01ef;
      R_LINK_CONTROL: return DOWN ? 32'h0000_00d0 : 32'h0000_00c0;
      R_SLOT_CONTROL: return DOWN ? 32'h0000_1020 : 32'h0;
      R_DEVICE_CONTROL_2: return DOWN ? 32'h0000_0320 : 32'h0000_0300;
      R_LINK_CONTROL_2: return 32'h0000_000f;
      R_MSI_CONTROL: return DOWN ? 32'h0071_0000 : 32'h0;
      R_MSI_ADDRESS: return DOWN ? 32'hffff_fffc : 32'h0;
      R_MSI_UPPER: return DOWN ? 32'hffff_ffff : 32'h0;
      R_MSI_DATA: return DOWN ? 32'h0000_ffff : 32'h0;
      R_CTN_CTL: return DOWN ? 32'h0000_0600 : 32'h0;
      R_ACC_CTL: return DOWN ? 32'h0000_0003 : 32'h0;
      R_SECONDARY_STATUS: return 32'h0;
      R_EGR_CTL: return 32'(egress_writable());
      R_ARB_WEIGHT0: return weight_mask(0);
      R_ARB_WEIGHT1: return weight_mask(4);
      R_STALL_TIMEOUT: return DOWN ? 32'hffff_ffff : 32'h0;
      default: return 32'h0;
    endcase
  endfunction

  // Bits cleared by writing 1
  function automatic logic [31:0] w1c_mask(int unsigned index);
    case (index)
      R_COMMAND: return 32'hc800_0000;
      R_SECONDARY_STATUS: return 32'hc800_0000;
      R_DEVICE_CONTROL: return 32'h000f_0000;
      R_SLOT_CONTROL: return DOWN ? 32'h0100_0000 : 32'h0;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] reset_value(int unsigned index);
    case (index)
      R_MEM: return 32'h0000_fff0;
      R_PREF: return 32'h0000_fff0;
      R_PREF_BASE_UPPER: return 32'hffff_ffff;
      R_LINK_CONTROL_2: return 32'h0000_0005;
      R_CTN_CTL: return DOWN ? 32'h0000_0200 : 32'h0;
      R_ARB_WEIGHT0: return weight_reset(0);
      R_ARB_WEIGHT1: return weight_reset(4);
      R_STALL_TIMEOUT: return DOWN ? CFG.stall_timeout : 32'h0;
      default: return 32'h0;
    endcase
  endfunction

  // Read-only content of a dword
  function automatic logic [31:0] fixed_value(logic [9:0] dw);
    case (dw)
      10'h000: return {DEVICE_ID, VENDOR_ID};
      10'h001: return 32'h0010_0000;
      10'h002: return 32'h0604_0000;
      10'h003: return 32'h0001_0000;
      10'h009: return 32'h0001_0001;
      10'h00d: return 32'h0000_0040;
      10'h00f: return DOWN ? 32'h0000_0100 : 32'h0;
      10'h010: return {7'h00, DOWN, DOWN ? 8'h62 : 8'h52, DOWN ? 8'h80 : 8'h00, 8'h10};
      10'h011: return 32'h0000_8022;
      10'h013: return {8'(PORT), 1'b0, 1'b1, 1'b0, DOWN, DOWN, 9'h0, MAX_LANES, 4'h5};
      10'h015: return DOWN ? {13'(PORT), 1'b1, 11'h0, 1'b1, 1'b1, 5'h0} : 32'h0;
      10'h019: return {25'h0, 1'b1, DOWN, 5'h0};
      10'h01b: return 32'h0000_003e;
      10'h020: return DOWN ? 32'h0080_0005 : 32'h0;
      10'h040: return 32'h0001_000b;
      10'h041: return 32'h0881_0051;
      10'h04f: return 32'(egress_fixed());
      10'h053: return 32'(CFG.rx_gap_limit[15:0]);
      10'h054: return {23'h0, CFG.p2p_enable, 1'b0, 3'(CFG.num_down), 1'b0, 3'(PORT)};
      default: return 32'h0;
    endcase
  endfunction

  logic [31:0] regs[NREGS];
  logic [31:0] byte_mask;

  // Apply a write to one register
  function automatic logic [31:0] written(logic [31:0] value, int unsigned index,
                                          logic [31:0] enables, logic [31:0] data);
    logic [31:0] writable = rw_mask(index) & enables;
    logic [31:0] cleared = w1c_mask(index) & enables & data;
    return ((value & ~writable) | (data & writable)) & ~cleared;
  endfunction

  logic [NREGS-1:0] hit;
  logic [31:0] set_bits[NREGS];
  logic link_up_q;
  logic contained_q;
  logic link_changed;
  logic [31:0] stored;
  logic [31:0] status;
  logic event_level;
  logic dll_changed_enabled;
  logic dll_changed_new;
  logic contained_enabled;

  assign byte_mask = {
    {8{byte_enable[3]}}, {8{byte_enable[2]}}, {8{byte_enable[1]}}, {8{byte_enable[0]}}
  };

  assign link_changed = DOWN && link_up != link_up_q;

  // Collect the bits that hardware sets
  always_comb begin
    for (int unsigned i = 0; i < NREGS; i++) set_bits[i] = '0;
    set_bits[R_DEVICE_CONTROL][16] = status_event[EV_CORRECTABLE];
    set_bits[R_DEVICE_CONTROL][17] = status_event[EV_NONFATAL];
    set_bits[R_DEVICE_CONTROL][18] = status_event[EV_FATAL];
    set_bits[R_DEVICE_CONTROL][19] = status_event[EV_UNSUPPORTED];
    set_bits[R_COMMAND][27] = status_event[EV_TARGET_ABORT];
    set_bits[R_COMMAND][30] = status_event[EV_SYSTEM_ERROR];
    set_bits[R_COMMAND][31] = status_event[EV_PARITY];
    set_bits[R_SECONDARY_STATUS][27] = status_event[EV_SEC_TARGET_ABORT];
    set_bits[R_SECONDARY_STATUS][30] = status_event[EV_SEC_SYSTEM_ERROR];
    set_bits[R_SECONDARY_STATUS][31] = status_event[EV_SEC_PARITY];
    set_bits[R_SLOT_CONTROL][24] = link_changed;
  end

  // Update the registers; a hardware set wins over a clearing write in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < NREGS; i++) regs[i] <= reset_value(i);
      link_up_q   <= 1'b0;
      contained_q <= 1'b0;
    end else if (clear) begin
      for (int unsigned i = 0; i < NREGS; i++) regs[i] <= reset_value(i);
      link_up_q   <= link_up;
      contained_q <= contained;
    end else begin
      for (int unsigned i = 0; i < NREGS; i++) begin
        regs[i] <= (hit[i] ? written(regs[i], i, byte_mask, wdata) : regs[i]) |
            (set_bits[i] & w1c_mask(i));
      end
      link_up_q   <= link_up;
      contained_q <= contained;
    end
  end

  // Decode the write
  always_comb begin
    for (int unsigned i = 0; i < NREGS; i++) hit[i] = write && reg_dw == reg_dword(i);
  end

  // Read
  always_comb begin
    stored = '0;
    for (int unsigned i = 0; i < NREGS; i++) begin
      if (reg_dw == reg_dword(i)) stored = regs[i] & (rw_mask(i) | w1c_mask(i));
    end

    status = '0;
    if (reg_dw == 10'h001) status[19] = DOWN && !regs[R_MSI_CONTROL][16] && event_level;
    if (reg_dw == 10'h014) begin
      status[19:16] = link_speed;
      status[25:20] = link_width;
      status[29] = DOWN && link_up;
    end
    if (reg_dw == 10'h016) status[22] = DOWN && link_up;

    rdata = fixed_value(reg_dw) | stored | status;
  end

  // Fields for routing and the other units
  always_comb begin
    logic [QPS_MAX_PORTS-1:0] egress;
    logic [31:0] timeout;
    logic [2:0] payload;

    egress = regs[R_EGR_CTL][QPS_MAX_PORTS-1:0] & egress_writable() | egress_fixed();
    timeout = regs[R_STALL_TIMEOUT] & rw_mask(R_STALL_TIMEOUT);
    payload = regs[R_DEVICE_CONTROL][7:5];

    fields = '0;
    fields.pri_bus = regs[R_BUS][7:0];
    fields.sec_bus = regs[R_BUS][15:8];
    fields.sub_bus = regs[R_BUS][23:16];
    fields.mem_base = regs[R_MEM][15:4];
    fields.mem_limit = regs[R_MEM][31:20];
    fields.pref_base = {regs[R_PREF_BASE_UPPER], regs[R_PREF][15:4]};
    fields.pref_limit = {regs[R_PREF_LIMIT_UPPER], regs[R_PREF][31:20]};
    fields.mem_enable = regs[R_COMMAND][1];
    fields.bus_master = regs[R_COMMAND][2];
    fields.serr_enable = regs[R_BRIDGE_CONTROL][17];
    fields.ari_forward = DOWN && regs[R_DEVICE_CONTROL_2][5];
    fields.ido_req_enable = regs[R_DEVICE_CONTROL_2][8];
    fields.ido_cpl_enable = regs[R_DEVICE_CONTROL_2][9];
    fields.max_payload = (payload > 3'd2) ? 3'd2 : payload;
    fields.src_valid_enable = DOWN && regs[R_ACC_CTL][0];
    fields.p2p_redirect = DOWN && regs[R_ACC_CTL][1];
    fields.egress_block = egress;
    fields.contain_cpl_ca = DOWN && regs[R_CTN_CTL][9];
    fields.stall_timeout = (timeout[31:24] != '0) ? '1 : timeout[23:0];
    for (int unsigned p = 0; p < QPS_MAX_PORTS; p++) begin
      logic [7:0] weight;
      weight = (p < 4) ? regs[R_ARB_WEIGHT0][8*p+:8] : regs[R_ARB_WEIGHT1][8*(p-4)+:8];
      fields.arb_weight[p] = (weight_sources()[p] && weight == 8'd0) ? 8'd1
          : weight & {8{weight_sources()[p]}};
    end
  end

  // Interrupt events
  assign dll_changed_enabled = regs[R_SLOT_CONTROL][12] && regs[R_SLOT_CONTROL][5];
  assign contained_enabled = regs[R_CTN_CTL][10];
  assign event_level = (dll_changed_enabled && regs[R_SLOT_CONTROL][24])
      || (contained_enabled && contained);

  // A status bit counts as newly set when it was clear or is being cleared in this cycle
  assign dll_changed_new = link_changed
      && (!regs[R_SLOT_CONTROL][24] || (hit[R_SLOT_CONTROL] && byte_enable[3] && wdata[24]));

  // Error reporting enables: SERR#, UR, fatal, non-fatal, correctable
  assign report_enable = {regs[R_COMMAND][8], regs[R_DEVICE_CONTROL][3:0]};

  assign own_interrupt = DOWN && !regs[R_MSI_CONTROL][16] && !regs[R_COMMAND][10] && event_level;
  assign msi_event = DOWN && regs[R_MSI_CONTROL][16]
      && ((dll_changed_enabled && dll_changed_new)
          || (contained_enabled && contained && !contained_q));
  assign msi_address = {regs[R_MSI_UPPER], regs[R_MSI_ADDRESS][31:2], 2'b00};
  assign msi_data = regs[R_MSI_DATA][15:0];

  assign secondary_reset = regs[R_BRIDGE_CONTROL][22];
  assign link_disable = DOWN && regs[R_LINK_CONTROL][4];

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit))
  else $error("qps_config_bridge: one write hits several registers");
  assert property (@(posedge clk) disable iff (!rst_n)
    !fields.egress_block[0] && !fields.egress_block[PORT])
  else $error("qps_config_bridge: egress control blocks the upstream or the own port");
`endif

endmodule
