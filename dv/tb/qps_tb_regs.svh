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

  // Hardware update of a field, whatever its attribute
  function void set(int offset, int lsb, int width, bit [31:0] bits);
    int index = offset / 4;
    bit [31:0] field_mask = ((width >= 32) ? 32'hffff_ffff : ((32'h1 << width) - 1)) << lsb;
    ensure(index);
    value[index] = (value[index] & ~field_mask) | ((bits << lsb) & field_mask);
  endfunction
endclass
