// Bridge register image of the model

typedef enum int {
  ATTR_RO,
  ATTR_RW,
  ATTR_RW1C,
  ATTR_RW1S,
  ATTR_WO,
  ATTR_UNKNOWN
} reg_attr_e;

class qps_bridge_regs;
  int port;
  bit [31:0] value[int];
  bit [31:0] reset_value[int];
  bit [31:0] rw_mask[int];
  bit [31:0] w1c_mask[int];
  bit [31:0] w1s_mask[int];
  bit [31:0] wo_mask[int];
  bit [31:0] unknown_mask[int];
  bit [31:0] sticky_mask[int];

  function new(int port);
    this.port = port;
  endfunction

  function void ensure(int index);
    if (value.exists(index)) return;
    value[index] = 0;
    reset_value[index] = 0;
    rw_mask[index] = 0;
    w1c_mask[index] = 0;
    w1s_mask[index] = 0;
    wo_mask[index] = 0;
    unknown_mask[index] = 0;
    sticky_mask[index] = 0;
  endfunction

  // Declare a field by byte offset of its dword, bit position and width
  function void field(int offset, int lsb, int width, reg_attr_e attr, bit [31:0] reset,
                      bit sticky = 1'b0);
    int index = offset / 4;
    bit [31:0] bits = ((width >= 32) ? 32'hffff_ffff : ((32'h1 << width) - 1)) << lsb;
    ensure(index);
    reset_value[index] = (reset_value[index] & ~bits) | ((reset << lsb) & bits);
    value[index] = (value[index] & ~bits) | ((reset << lsb) & bits);
    rw_mask[index] &= ~bits;
    w1c_mask[index] &= ~bits;
    w1s_mask[index] &= ~bits;
    wo_mask[index] &= ~bits;
    unknown_mask[index] &= ~bits;
    case (attr)
      ATTR_RW: rw_mask[index] |= bits;
      ATTR_RW1C: w1c_mask[index] |= bits;
      ATTR_RW1S: w1s_mask[index] |= bits;
      ATTR_WO: wo_mask[index] |= bits;
      ATTR_UNKNOWN: unknown_mask[index] |= bits;
      default: ;
    endcase
    if (sticky) sticky_mask[index] |= bits;
    else sticky_mask[index] &= ~bits;
  endfunction

  function void reset(bit keep_sticky);
    foreach (value[i]) begin
      if (keep_sticky) value[i] = (value[i] & sticky_mask[i]) | (reset_value[i] & ~sticky_mask[i]);
      else value[i] = reset_value[i];
    end
  endfunction

  function bit [31:0] read(int offset);
    int index = offset / 4;
    if (!value.exists(index)) return 32'h0;
    return value[index] & ~wo_mask[index];
  endfunction

  // Bits of a read that the model can predict
  function bit [31:0] known(int offset);
    int index = offset / 4;
    if (!value.exists(index)) return 32'hffff_ffff;
    return ~unknown_mask[index];
  endfunction

  function void write(int offset, bit [31:0] data, bit [3:0] be);
    int index = offset / 4;
    bit [31:0] lanes = {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
    bit [31:0] old;
    if (!value.exists(index)) return;
    old = value[index];
    value[index] = (old & ~(rw_mask[index] & lanes)) | (data & rw_mask[index] & lanes);
    value[index] &= ~(data & w1c_mask[index] & lanes);
    value[index] |= data & w1s_mask[index] & lanes;
  endfunction

  function bit [31:0] get(int offset, int lsb, int width);
    bit [31:0] word = read(offset);
    return (word >> lsb) & ((width >= 32) ? 32'hffff_ffff : ((32'h1 << width) - 1));
  endfunction

  function qps_bridge_regs copy();
    qps_bridge_regs other = new(port);
    other.value = value;
    other.reset_value = reset_value;
    other.rw_mask = rw_mask;
    other.w1c_mask = w1c_mask;
    other.w1s_mask = w1s_mask;
    other.wo_mask = wo_mask;
    other.unknown_mask = unknown_mask;
    other.sticky_mask = sticky_mask;
    return other;
  endfunction

  // Hardware update of a field, whatever its attribute
  function void set(int offset, int lsb, int width, bit [31:0] bits);
    int index = offset / 4;
    bit [31:0] field_mask = ((width >= 32) ? 32'hffff_ffff : ((32'h1 << width) - 1)) << lsb;
    ensure(index);
    value[index] = (value[index] & ~field_mask) | ((bits << lsb) & field_mask);
  endfunction
endclass

// Values of the software register header, read through DPI-C
import "DPI-C" function int qps_header_count();
import "DPI-C" function string qps_header_name(input int index);
import "DPI-C" function int qps_header_value(input string name, output longint value);

// Register layout and reset values of one bridge as the interface specification gives them
class qps_reg_spec;
  int port;
  bit down;
  qps_bridge_regs image;

  function new(int port);
    this.port = port;
    down = (port != 0);
    image = new(port);
    build();
  endfunction

  // Declare a field by the byte offset of its register
  function void field(int offset, int lsb, int width, reg_attr_e attr, bit [31:0] reset);
    image.field(offset & ~3, 8 * (offset & 3) + lsb, width, attr, reset);
  endfunction

  // Declare every dword of a range, so unlisted bits read 0 and ignore writes
  function void reserve(int first, int last);
    for (int offset = first; offset <= last; offset += 4) image.ensure(offset / 4);
  endfunction

  function void build();
    reg_attr_e rw_down = down ? ATTR_RW : ATTR_RO;
    reg_attr_e w1c_down = down ? ATTR_RW1C : ATTR_RO;
    int lanes = down ? DOWN_LANES : 8;

    // Type 1 header
    reserve(12'h000, 12'h03c);
    field(12'h000, 0, 16, ATTR_RO, 16'h0000);
    field(12'h002, 0, 16, ATTR_RO, down ? 16'h5101 : 16'h5100);
    field(12'h004, 1, 1, ATTR_RW, 0);
    field(12'h004, 2, 1, ATTR_RW, 0);
    field(12'h004, 6, 1, ATTR_RW, 0);
    field(12'h004, 8, 1, ATTR_RW, 0);
    field(12'h004, 10, 1, rw_down, 0);
    field(12'h006, 4, 1, ATTR_RO, 1);
    field(12'h006, 11, 1, ATTR_RW1C, 0);
    field(12'h006, 14, 1, ATTR_RW1C, 0);
    field(12'h006, 15, 1, ATTR_RW1C, 0);
    field(12'h009, 0, 24, ATTR_RO, 24'h060400);
    field(12'h00c, 0, 8, ATTR_RW, 0);
    field(12'h00e, 0, 8, ATTR_RO, 8'h01);
    field(12'h018, 0, 8, ATTR_RW, 0);
    field(12'h019, 0, 8, ATTR_RW, 0);
    field(12'h01a, 0, 8, ATTR_RW, 0);
    field(12'h01e, 11, 1, ATTR_RW1C, 0);
    field(12'h01e, 14, 1, ATTR_RW1C, 0);
    field(12'h01e, 15, 1, ATTR_RW1C, 0);
    field(12'h020, 4, 12, ATTR_RW, 12'hfff);
    field(12'h022, 4, 12, ATTR_RW, 12'h000);
    field(12'h024, 0, 4, ATTR_RO, 4'h1);
    field(12'h024, 4, 12, ATTR_RW, 12'hfff);
    field(12'h026, 0, 4, ATTR_RO, 4'h1);
    field(12'h026, 4, 12, ATTR_RW, 12'h000);
    field(12'h028, 0, 32, ATTR_RW, 32'hffff_ffff);
    field(12'h02c, 0, 32, ATTR_RW, 32'h0000_0000);
    field(12'h034, 0, 8, ATTR_RO, 8'h40);
    field(12'h03c, 0, 8, ATTR_RW, 0);
    field(12'h03d, 0, 8, ATTR_RO, down ? 8'h01 : 8'h00);
    field(12'h03e, 0, 1, ATTR_RW, 0);
    field(12'h03e, 1, 1, ATTR_RW, 0);
    field(12'h03e, 6, 1, ATTR_RW, 0);

    // PCI Express capability
    reserve(12'h040, 12'h07c);
    field(12'h040, 0, 8, ATTR_RO, 8'h10);
    field(12'h041, 0, 8, ATTR_RO, down ? 8'h80 : 8'h00);
    field(12'h042, 0, 4, ATTR_RO, 4'h2);
    field(12'h042, 4, 4, ATTR_RO, down ? 4'h6 : 4'h5);
    field(12'h042, 8, 1, ATTR_RO, down);
    field(12'h044, 0, 3, ATTR_RO, 3'h2);
    field(12'h044, 5, 1, ATTR_RO, 1);
    field(12'h044, 15, 1, ATTR_RO, 1);
    field(12'h048, 0, 1, ATTR_RW, 0);
    field(12'h048, 1, 1, ATTR_RW, 0);
    field(12'h048, 2, 1, ATTR_RW, 0);
    field(12'h048, 3, 1, ATTR_RW, 0);
    field(12'h048, 5, 3, ATTR_RW, 0);
    field(12'h048, 8, 1, ATTR_RW, 0);
    field(12'h04a, 0, 1, ATTR_RW1C, 0);
    field(12'h04a, 1, 1, ATTR_RW1C, 0);
    field(12'h04a, 2, 1, ATTR_RW1C, 0);
    field(12'h04a, 3, 1, ATTR_RW1C, 0);
    field(12'h04c, 0, 4, ATTR_RO, 4'h5);
    field(12'h04c, 4, 6, ATTR_RO, 6'(lanes));
    field(12'h04c, 19, 1, ATTR_RO, down);
    field(12'h04c, 20, 1, ATTR_RO, down);
    field(12'h04c, 22, 1, ATTR_RO, 1);
    field(12'h04c, 24, 8, ATTR_RO, 8'(port));
    field(12'h050, 4, 1, rw_down, 0);
    field(12'h050, 6, 1, ATTR_RW, 0);
    field(12'h050, 7, 1, ATTR_RW, 0);
    field(12'h054, 5, 1, ATTR_RO, down);
    field(12'h054, 6, 1, ATTR_RO, down);
    field(12'h054, 18, 1, ATTR_RO, down);
    field(12'h054, 19, 13, ATTR_RO, down ? 13'(port) : 13'h0);
    field(12'h058, 5, 1, rw_down, 0);
    field(12'h058, 12, 1, rw_down, 0);
    field(12'h05a, 8, 1, w1c_down, 0);
    field(12'h064, 5, 1, ATTR_RO, down);
    field(12'h064, 6, 1, ATTR_RO, 1);
    field(12'h068, 5, 1, rw_down, 0);
    field(12'h068, 8, 1, ATTR_RW, 0);
    field(12'h068, 9, 1, ATTR_RW, 0);
    field(12'h06c, 1, 7, ATTR_RO, 7'h1f);
    field(12'h070, 0, 4, ATTR_RW, 4'h5);

    // MSI capability, downstream bridges only
    reserve(12'h080, 12'h08c);
    if (down) begin
      field(12'h080, 0, 8, ATTR_RO, 8'h05);
      field(12'h082, 0, 1, ATTR_RW, 0);
      field(12'h082, 4, 3, ATTR_RW, 0);
      field(12'h082, 7, 1, ATTR_RO, 1);
      field(12'h084, 2, 30, ATTR_RW, 0);
      field(12'h088, 0, 32, ATTR_RW, 0);
      field(12'h08c, 0, 16, ATTR_RW, 0);
    end

    // Vendor-specific extended capability
    reserve(12'h100, 12'h184);
    field(12'h100, 0, 32, ATTR_RO, 32'h0001_000b);
    field(12'h104, 0, 32, ATTR_RO, 32'h0881_0051);
    if (down) begin
      field(12'h108, 0, 5, ATTR_RW, 5'h1f);
      field(12'h108, 8, 1, ATTR_RW, 0);
      field(12'h108, 9, 1, ATTR_RW, 1);
      field(12'h108, 10, 1, ATTR_RW, 0);
      field(12'h10c, 0, 1, ATTR_RW1C, 0);
      field(12'h10c, 8, 1, ATTR_RO, 1);
    end
    field(12'h110, 0, 8, ATTR_RW1C, 0);
    field(12'h114, 0, 8, ATTR_RW, 0);
    field(12'h118, 0, 16, ATTR_RW, 16'h651a);
    field(12'h11c, 8, 2, ATTR_WO, 0);
    if (down) begin
      field(12'h138, 0, 2, ATTR_RW, 0);
      for (int other = 1; other <= NUM_DOWN; other++)
      if (other != port)
        field(12'h13c, other, 1, PEER_TO_PEER ? ATTR_RW : ATTR_RO, PEER_TO_PEER ? 0 : 1);
    end

    // Arbitration weights of the sources that reach this egress
    for (int source = 0; source <= NUM_DOWN; source++) begin
      bit reaches = (source != port) && (port == 0 || source == 0 || PEER_TO_PEER);
      if (reaches)
        field(12'h140 + 4 * (source / 4), 8 * (source % 4), 8, ATTR_RW, 8'd8);
    end
    if (down) field(12'h148, 0, 32, ATTR_RW, 32'h0001_0000);
    field(12'h14c, 0, 16, ATTR_RO, 16'd64);
    field(12'h150, 0, 3, ATTR_RO, 3'(port));
    field(12'h150, 4, 3, ATTR_RO, 3'(NUM_DOWN));
    field(12'h150, 8, 1, ATTR_RO, PEER_TO_PEER);
    if (!down) field(12'h154, 0, 11, ATTR_RO, 11'd1024);
  endfunction

  // Bits that follow port inputs, and their value with the link in the given state
  function bit [31:0] input_mask(int offset);
    case (offset)
      12'h050: return down ? 32'h23ff_0000 : 32'h03ff_0000;
      12'h058: return down ? 32'h0040_0000 : 32'h0;
      12'h10c: return down ? 32'h0000_0100 : 32'h0;
      default: return 32'h0;
    endcase
  endfunction

  function bit [31:0] input_value(int offset, bit link_up, bit open_port, int speed, int width);
    case (offset)
      12'h050: return {2'b0, down && link_up, 3'b0, 6'(width), 4'(speed), 16'h0};
      12'h058: return {9'h0, down && link_up, 22'h0};
      12'h10c: return {23'h0, down && !open_port, 8'h0};
      default: return 32'h0;
    endcase
  endfunction

  // Writable bits of a dword that a register test must leave alone
  function bit [31:0] unsafe(int offset);
    case (offset)
      12'h018: return down ? 32'h0 : 32'h00ff_ffff;
      12'h03c: return 32'h0040_0000;
      12'h050: return 32'h0000_0010;
      12'h10c: return 32'h0000_0001;
      default: return 32'h0;
    endcase
  endfunction

  // Header values as the specification defines them
  static function void header_expectations(ref longint expected[string]);
    expected["QPS_CFG_SPACE_SIZE"] = 'h1000;
    expected["QPS_PCIE_CAP_OFFSET"] = 'h040;
    expected["QPS_MSI_CAP_OFFSET"] = 'h080;
    expected["QPS_VSEC_OFFSET"] = 'h100;
    expected["QPS_VENDOR_ID"] = 'h00;
    expected["QPS_DEVICE_ID"] = 'h02;
    expected["QPS_COMMAND"] = 'h04;
    expected["QPS_COMMAND_IO_SPACE"] = 'h001;
    expected["QPS_COMMAND_MEMORY_SPACE"] = 'h002;
    expected["QPS_COMMAND_BUS_MASTER"] = 'h004;
    expected["QPS_COMMAND_PARITY_RESPONSE"] = 'h040;
    expected["QPS_COMMAND_SERR_ENABLE"] = 'h100;
    expected["QPS_COMMAND_INTX_DISABLE"] = 'h400;
    expected["QPS_STATUS"] = 'h06;
    expected["QPS_STATUS_INTERRUPT"] = 'h0008;
    expected["QPS_STATUS_CAP_LIST"] = 'h0010;
    expected["QPS_STATUS_SIG_TARGET_ABORT"] = 'h0800;
    expected["QPS_STATUS_SIG_SYSTEM_ERROR"] = 'h4000;
    expected["QPS_STATUS_DETECTED_PARITY"] = 'h8000;
    expected["QPS_REVISION_ID"] = 'h08;
    expected["QPS_CLASS_CODE"] = 'h09;
    expected["QPS_CLASS_CODE_BRIDGE"] = 'h060400;
    expected["QPS_CACHE_LINE_SIZE"] = 'h0c;
    expected["QPS_LATENCY_TIMER"] = 'h0d;
    expected["QPS_HEADER_TYPE"] = 'h0e;
    expected["QPS_HEADER_TYPE_BRIDGE"] = 'h01;
    expected["QPS_BIST"] = 'h0f;
    expected["QPS_BAR0"] = 'h10;
    expected["QPS_BAR1"] = 'h14;
    expected["QPS_PRIMARY_BUS"] = 'h18;
    expected["QPS_SECONDARY_BUS"] = 'h19;
    expected["QPS_SUBORDINATE_BUS"] = 'h1a;
    expected["QPS_SEC_LATENCY_TIMER"] = 'h1b;
    expected["QPS_IO_BASE"] = 'h1c;
    expected["QPS_IO_LIMIT"] = 'h1d;
    expected["QPS_SEC_STATUS"] = 'h1e;
    expected["QPS_SEC_STATUS_SIG_TARGET_ABORT"] = 'h0800;
    expected["QPS_SEC_STATUS_RCV_SYSTEM_ERROR"] = 'h4000;
    expected["QPS_SEC_STATUS_DETECTED_PARITY"] = 'h8000;
    expected["QPS_MEMORY_BASE"] = 'h20;
    expected["QPS_MEMORY_LIMIT"] = 'h22;
    expected["QPS_PREF_MEMORY_BASE"] = 'h24;
    expected["QPS_PREF_MEMORY_LIMIT"] = 'h26;
    expected["QPS_PREF_BASE_UPPER32"] = 'h28;
    expected["QPS_PREF_LIMIT_UPPER32"] = 'h2c;
    expected["QPS_WINDOW_ADDR_MASK"] = 'hfff0;
    expected["QPS_WINDOW_ADDR_SHIFT"] = 16;
    expected["QPS_PREF_WINDOW_64BIT"] = 'h1;
    expected["QPS_MEMORY_BASE_RESET"] = 'hfff0;
    expected["QPS_MEMORY_LIMIT_RESET"] = 'h0000;
    expected["QPS_PREF_MEMORY_BASE_RESET"] = 'hfff1;
    expected["QPS_PREF_MEMORY_LIMIT_RESET"] = 'h0001;
    expected["QPS_PREF_BASE_UPPER32_RESET"] = 'hffff_ffff;
    expected["QPS_PREF_LIMIT_UPPER32_RESET"] = 'h0000_0000;
    expected["QPS_IO_UPPER16"] = 'h30;
    expected["QPS_CAP_POINTER"] = 'h34;
    expected["QPS_EXPANSION_ROM"] = 'h38;
    expected["QPS_INTERRUPT_LINE"] = 'h3c;
    expected["QPS_INTERRUPT_PIN"] = 'h3d;
    expected["QPS_BRIDGE_CONTROL"] = 'h3e;
    expected["QPS_BRIDGE_CONTROL_PARITY_RESPONSE"] = 'h01;
    expected["QPS_BRIDGE_CONTROL_SERR_ENABLE"] = 'h02;
    expected["QPS_BRIDGE_CONTROL_SEC_BUS_RESET"] = 'h40;
    expected["QPS_PCIE_CAP_ID"] = 'h40;
    expected["QPS_PCIE_CAP_ID_VALUE"] = 'h10;
    expected["QPS_PCIE_NEXT_POINTER"] = 'h41;
    expected["QPS_PCIE_CAPS"] = 'h42;
    expected["QPS_PCIE_CAPS_VERSION_MASK"] = 'h000f;
    expected["QPS_PCIE_CAPS_TYPE_SHIFT"] = 4;
    expected["QPS_PCIE_CAPS_TYPE_MASK"] = 'h00f0;
    expected["QPS_PCIE_TYPE_UPSTREAM"] = 'h5;
    expected["QPS_PCIE_TYPE_DOWNSTREAM"] = 'h6;
    expected["QPS_PCIE_CAPS_SLOT"] = 'h0100;
    expected["QPS_DEVCAP"] = 'h44;
    expected["QPS_DEVCAP_MPS_MASK"] = 'h7;
    expected["QPS_DEVCAP_EXT_TAG"] = 'h20;
    expected["QPS_DEVCAP_ROLE_BASED_ERR"] = 'h8000;
    expected["QPS_DEVCTL"] = 'h48;
    expected["QPS_DEVCTL_COR_ERR_EN"] = 'h1;
    expected["QPS_DEVCTL_NONFATAL_ERR_EN"] = 'h2;
    expected["QPS_DEVCTL_FATAL_ERR_EN"] = 'h4;
    expected["QPS_DEVCTL_UR_EN"] = 'h8;
    expected["QPS_DEVCTL_MPS_SHIFT"] = 5;
    expected["QPS_DEVCTL_MPS_MASK"] = 'he0;
    expected["QPS_DEVCTL_MPS_128"] = 0;
    expected["QPS_DEVCTL_MPS_256"] = 1;
    expected["QPS_DEVCTL_MPS_512"] = 2;
    expected["QPS_DEVCTL_EXT_TAG_EN"] = 'h100;
    expected["QPS_DEVSTA"] = 'h4a;
    expected["QPS_DEVSTA_COR_ERR"] = 'h1;
    expected["QPS_DEVSTA_NONFATAL_ERR"] = 'h2;
    expected["QPS_DEVSTA_FATAL_ERR"] = 'h4;
    expected["QPS_DEVSTA_UR"] = 'h8;
    expected["QPS_LINKCAP"] = 'h4c;
    expected["QPS_LINKCAP_SPEED_MASK"] = 'hf;
    expected["QPS_LINKCAP_WIDTH_SHIFT"] = 4;
    expected["QPS_LINKCAP_WIDTH_MASK"] = 'h3f0;
    expected["QPS_LINKCAP_SURPRISE_DOWN"] = 'h0008_0000;
    expected["QPS_LINKCAP_DLL_ACTIVE_REPORTING"] = 'h0010_0000;
    expected["QPS_LINKCAP_ASPM_COMPLIANCE"] = 'h0040_0000;
    expected["QPS_LINKCAP_PORT_SHIFT"] = 24;
    expected["QPS_LINKCAP_PORT_MASK"] = 'hff00_0000;
    expected["QPS_LINKCTL"] = 'h50;
    expected["QPS_LINKCTL_LINK_DISABLE"] = 'h10;
    expected["QPS_LINKCTL_COMMON_CLOCK"] = 'h40;
    expected["QPS_LINKCTL_EXTENDED_SYNCH"] = 'h80;
    expected["QPS_LINKSTA"] = 'h52;
    expected["QPS_LINKSTA_SPEED_MASK"] = 'hf;
    expected["QPS_LINKSTA_WIDTH_SHIFT"] = 4;
    expected["QPS_LINKSTA_WIDTH_MASK"] = 'h3f0;
    expected["QPS_LINKSTA_DLL_ACTIVE"] = 'h2000;
    expected["QPS_SLOTCAP"] = 'h54;
    expected["QPS_SLOTCAP_HOTPLUG_SURPRISE"] = 'h20;
    expected["QPS_SLOTCAP_HOTPLUG_CAPABLE"] = 'h40;
    expected["QPS_SLOTCAP_NO_COMMAND_COMPLETED"] = 'h0004_0000;
    expected["QPS_SLOTCAP_SLOT_NUMBER_SHIFT"] = 19;
    expected["QPS_SLOTCAP_SLOT_NUMBER_MASK"] = 'hfff8_0000;
    expected["QPS_SLOTCTL"] = 'h58;
    expected["QPS_SLOTCTL_HOTPLUG_INT_EN"] = 'h20;
    expected["QPS_SLOTCTL_DLL_CHANGED_EN"] = 'h1000;
    expected["QPS_SLOTSTA"] = 'h5a;
    expected["QPS_SLOTSTA_PRESENCE"] = 'h40;
    expected["QPS_SLOTSTA_DLL_CHANGED"] = 'h100;
    expected["QPS_ROOT_CONTROL"] = 'h5c;
    expected["QPS_ROOT_STATUS"] = 'h60;
    expected["QPS_DEVCAP2"] = 'h64;
    expected["QPS_DEVCAP2_ARI_FORWARDING"] = 'h20;
    expected["QPS_DEVCAP2_ATOMIC_ROUTING"] = 'h40;
    expected["QPS_DEVCTL2"] = 'h68;
    expected["QPS_DEVCTL2_ARI_FORWARDING_EN"] = 'h20;
    expected["QPS_DEVCTL2_IDO_REQUEST_EN"] = 'h100;
    expected["QPS_DEVCTL2_IDO_COMPLETION_EN"] = 'h200;
    expected["QPS_DEVSTA2"] = 'h6a;
    expected["QPS_LINKCAP2"] = 'h6c;
    expected["QPS_LINKCAP2_SPEEDS_MASK"] = 'hfe;
    expected["QPS_LINKCTL2"] = 'h70;
    expected["QPS_LINKCTL2_TARGET_SPEED_MASK"] = 'hf;
    expected["QPS_LINKSTA2"] = 'h72;
    expected["QPS_SLOTCAP2"] = 'h74;
    expected["QPS_SLOTCTL2"] = 'h78;
    expected["QPS_MSI_CAP_ID"] = 'h80;
    expected["QPS_MSI_CAP_ID_VALUE"] = 'h05;
    expected["QPS_MSI_NEXT_POINTER"] = 'h81;
    expected["QPS_MSI_CONTROL"] = 'h82;
    expected["QPS_MSI_CONTROL_ENABLE"] = 'h01;
    expected["QPS_MSI_CONTROL_MMC_MASK"] = 'h0e;
    expected["QPS_MSI_CONTROL_MME_MASK"] = 'h70;
    expected["QPS_MSI_CONTROL_64BIT"] = 'h80;
    expected["QPS_MSI_ADDRESS"] = 'h84;
    expected["QPS_MSI_ADDRESS_MASK"] = 'hffff_fffc;
    expected["QPS_MSI_UPPER_ADDRESS"] = 'h88;
    expected["QPS_MSI_DATA"] = 'h8c;
    expected["QPS_MSI_DATA_MASK"] = 'hffff;
    expected["QPS_VSEC_CAP"] = 'h100;
    expected["QPS_VSEC_CAP_VALUE"] = 'h0001_000b;
    expected["QPS_VSEC_HDR"] = 'h104;
    expected["QPS_VSEC_HDR_VALUE"] = 'h0881_0051;
    expected["QPS_VSEC_ID"] = 'h0051;
    expected["QPS_VSEC_LENGTH"] = 'h088;
    expected["QPS_CTN_CTL"] = 'h108;
    expected["QPS_CTN_CTL_SURPRISE_EN"] = 'h001;
    expected["QPS_CTN_CTL_POISON_EN"] = 'h002;
    expected["QPS_CTN_CTL_OVERFLOW_EN"] = 'h004;
    expected["QPS_CTN_CTL_MALFORMED_EN"] = 'h008;
    expected["QPS_CTN_CTL_STALL_EN"] = 'h010;
    expected["QPS_CTN_CTL_TRIGGER_EN_MASK"] = 'h01f;
    expected["QPS_CTN_CTL_POISON_ARM"] = 'h100;
    expected["QPS_CTN_CTL_CPL_CA"] = 'h200;
    expected["QPS_CTN_CTL_INT_EN"] = 'h400;
    expected["QPS_CTN_CTL_RESET"] = 'h21f;
    expected["QPS_CTN_STS"] = 'h10c;
    expected["QPS_CTN_STS_CONTAINED"] = 'h001;
    expected["QPS_CTN_STS_TRIGGER_SHIFT"] = 1;
    expected["QPS_CTN_STS_TRIGGER_MASK"] = 'h03e;
    expected["QPS_CTN_STS_TRIGGER_SURPRISE"] = 'h002;
    expected["QPS_CTN_STS_TRIGGER_POISON"] = 'h004;
    expected["QPS_CTN_STS_TRIGGER_OVERFLOW"] = 'h008;
    expected["QPS_CTN_STS_TRIGGER_MALFORMED"] = 'h010;
    expected["QPS_CTN_STS_TRIGGER_STALL"] = 'h020;
    expected["QPS_CTN_STS_CLOSED"] = 'h100;
    expected["QPS_CTN_STS_HOLDING"] = 'h200;
    expected["QPS_ERR_MALFORMED"] = 0;
    expected["QPS_ERR_OVERFLOW"] = 1;
    expected["QPS_ERR_UNSUPPORTED"] = 2;
    expected["QPS_ERR_UNEXPECTED_CPL"] = 3;
    expected["QPS_ERR_ACCESS"] = 4;
    expected["QPS_ERR_POISONED"] = 5;
    expected["QPS_ERR_SURPRISE_DOWN"] = 6;
    expected["QPS_ERR_STALL"] = 7;
    expected["QPS_ERR_KINDS"] = 8;
    expected["QPS_ERR_STS"] = 'h110;
    expected["QPS_ERR_MASK"] = 'h114;
    expected["QPS_ERR_SEV"] = 'h118;
    expected["QPS_ERR_SEV_SHIFT(7)"] = 14;
    expected["QPS_ERR_SEV_FIELD_MASK(7)"] = 'hc000;
    expected["QPS_SEV_COR"] = 0;
    expected["QPS_SEV_NONFATAL"] = 1;
    expected["QPS_SEV_FATAL"] = 2;
    expected["QPS_ERR_SEV_RESET"] = 'h651a;
    expected["QPS_LOG_CTL"] = 'h11c;
    expected["QPS_LOG_CTL_COUNT_MASK"] = 'h007;
    expected["QPS_LOG_CTL_POP"] = 'h100;
    expected["QPS_LOG_CTL_CLEAR"] = 'h200;
    expected["QPS_LOG_DEPTH"] = 4;
    expected["QPS_LOG_INFO"] = 'h120;
    expected["QPS_LOG_INFO_VALID"] = 'h001;
    expected["QPS_LOG_INFO_REASON_SHIFT"] = 4;
    expected["QPS_LOG_INFO_REASON_MASK"] = 'h0f0;
    expected["QPS_LOG_INFO_SOURCE_SHIFT"] = 8;
    expected["QPS_LOG_INFO_SOURCE_MASK"] = 'h700;
    expected["QPS_LOG_HDR0"] = 'h124;
    expected["QPS_LOG_HDR1"] = 'h128;
    expected["QPS_LOG_HDR2"] = 'h12c;
    expected["QPS_LOG_HDR3"] = 'h130;
    expected["QPS_LOG_HDR(0)"] = 'h124;
    expected["QPS_LOG_HDR(3)"] = 'h130;
    expected["QPS_LOG_FULL_DROPS"] = 'h134;
    expected["QPS_ACC_CTL"] = 'h138;
    expected["QPS_ACC_CTL_SV_EN"] = 'h1;
    expected["QPS_ACC_CTL_P2P_REDIRECT"] = 'h2;
    expected["QPS_EGR_CTL_VEC"] = 'h13c;
    expected["QPS_EGR_CTL_VEC_PORT(2)"] = 'h4;
    expected["QPS_ARB_WEIGHT0"] = 'h140;
    expected["QPS_ARB_WEIGHT1"] = 'h144;
    expected["QPS_ARB_WEIGHT_REG(3)"] = 'h140;
    expected["QPS_ARB_WEIGHT_REG(4)"] = 'h144;
    expected["QPS_ARB_WEIGHT_SHIFT(3)"] = 24;
    expected["QPS_ARB_WEIGHT_SHIFT(4)"] = 0;
    expected["QPS_ARB_WEIGHT_RESET"] = 8;
    expected["QPS_STALL_TIMEOUT"] = 'h148;
    expected["QPS_STALL_TIMEOUT_RESET"] = 'h0001_0000;
    expected["QPS_RX_GAP_LIMIT"] = 'h14c;
    expected["QPS_RX_GAP_LIMIT_VALUE"] = 64;
    expected["QPS_PORT_INFO"] = 'h150;
    expected["QPS_PORT_INFO_PORT_MASK"] = 'h007;
    expected["QPS_PORT_INFO_NUM_DOWN_SHIFT"] = 4;
    expected["QPS_PORT_INFO_NUM_DOWN_MASK"] = 'h070;
    expected["QPS_PORT_INFO_P2P"] = 'h100;
    expected["QPS_BUF_STATUS"] = 'h154;
    expected["QPS_BUF_STATUS_FREE_MASK"] = 'h7ff;
    expected["QPS_BUF_STATUS_ALLOC_SHIFT"] = 16;
    expected["QPS_BUF_STATUS_ALLOC_MASK"] = 'h07ff_0000;
    expected["QPS_BUF_LINES"] = 1024;
    expected["QPS_REASON_COUNT(0)"] = 'h160;
    expected["QPS_REASON_COUNT(9)"] = 'h184;
    expected["QPS_REASON_MALFORMED"] = 0;
    expected["QPS_REASON_OVERFLOW"] = 1;
    expected["QPS_REASON_UNSUPPORTED"] = 2;
    expected["QPS_REASON_UNEXPECTED_CPL"] = 3;
    expected["QPS_REASON_ACCESS"] = 4;
    expected["QPS_REASON_CONTAINED"] = 5;
    expected["QPS_REASON_PORT_CLOSED"] = 6;
    expected["QPS_REASON_TRUNCATED"] = 7;
    expected["QPS_REASON_POISONED"] = 8;
    expected["QPS_REASON_ERROR_MSG"] = 9;
    expected["QPS_REASONS"] = 10;
  endfunction
endclass
