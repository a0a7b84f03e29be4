// TLP transaction

typedef enum int {
  CLASS_P   = 0,
  CLASS_NP  = 1,
  CLASS_CPL = 2
} tlp_class_e;

// Fmt and Type codes
localparam bit [2:0] FMT_3DW = 3'b000;
localparam bit [2:0] FMT_4DW = 3'b001;
localparam bit [2:0] FMT_3DW_DATA = 3'b010;
localparam bit [2:0] FMT_4DW_DATA = 3'b011;
localparam bit [2:0] FMT_PREFIX = 3'b100;

localparam bit [4:0] TYPE_MEM = 5'b00000;
localparam bit [4:0] TYPE_MEM_LOCKED = 5'b00001;
localparam bit [4:0] TYPE_IO = 5'b00010;
localparam bit [4:0] TYPE_CFG0 = 5'b00100;
localparam bit [4:0] TYPE_CFG1 = 5'b00101;
localparam bit [4:0] TYPE_CPL = 5'b01010;
localparam bit [4:0] TYPE_CPL_LOCKED = 5'b01011;
localparam bit [4:0] TYPE_FETCH_ADD = 5'b01100;
localparam bit [4:0] TYPE_SWAP = 5'b01101;
localparam bit [4:0] TYPE_CAS = 5'b01110;
localparam bit [4:0] TYPE_MSG = 5'b10000;

// Message routing codes
localparam bit [2:0] MSG_TO_RC = 3'b000;
localparam bit [2:0] MSG_BY_ADDR = 3'b001;
localparam bit [2:0] MSG_BY_ID = 3'b010;
localparam bit [2:0] MSG_BCAST = 3'b011;
localparam bit [2:0] MSG_LOCAL = 3'b100;
localparam bit [2:0] MSG_GATHER = 3'b101;

// Message codes
localparam bit [7:0] MSG_UNLOCK = 8'h00;
localparam bit [7:0] MSG_PM_PME = 8'h18;
localparam bit [7:0] MSG_PME_TURN_OFF = 8'h19;
localparam bit [7:0] MSG_PME_TO_ACK = 8'h1a;
localparam bit [7:0] MSG_ASSERT_INTA = 8'h20;
localparam bit [7:0] MSG_DEASSERT_INTA = 8'h24;
localparam bit [7:0] MSG_ERR_COR = 8'h30;
localparam bit [7:0] MSG_ERR_NONFATAL = 8'h31;
localparam bit [7:0] MSG_ERR_FATAL = 8'h33;
localparam bit [7:0] MSG_VENDOR_0 = 8'h7e;
localparam bit [7:0] MSG_VENDOR_1 = 8'h7f;

// Completion status
localparam bit [2:0] CPL_SC = 3'b000;
localparam bit [2:0] CPL_UR = 3'b001;
localparam bit [2:0] CPL_CRS = 3'b010;
localparam bit [2:0] CPL_CA = 3'b100;

typedef byte unsigned byte_q_t[$];

// One beat on a port
typedef struct {
  bit [511:0] data;
  bit         sop;
  bit         eop;
  bit         nullify;
  int         dwords;
} qps_beat_t;

typedef qps_beat_t beat_q_t[$];

class qps_tlp;

  static int next_id = 0;

  // DW0
  bit [2:0] fmt;
  bit [4:0] ftype;
  bit [2:0] tc;
  bit tag9;
  bit tag8;
  bit ido;
  bit ln;
  bit th;
  bit td;
  bit ep;
  bit ro;
  bit ns;
  bit [1:0] at;
  bit [9:0] length;

  // Requests and messages
  bit [15:0] requester_id;
  bit [7:0] tag;
  bit [3:0] last_be;
  bit [3:0] first_be;
  bit [7:0] msg_code;

  // Memory address, or DW2 and DW3 of a message as sent
  bit [63:0] address;
  bit [1:0] ph;

  // Configuration target
  bit [15:0] dest_id;
  bit [9:0] register_number;

  // Completions
  bit [15:0] completer_id;
  bit [2:0] status;
  bit bcm;
  bit [11:0] byte_count;
  bit [6:0] lower_address;

  byte unsigned payload[$];
  bit [31:0] digest;

  // Dwords added to or cut from the frame, to make its size disagree with Length
  int frame_extra;

  // Bookkeeping
  int id;
  byte unsigned raw[$];
  string parse_error;

  function new();
    id = next_id++;
    parse_error = "";
  endfunction

  // Classification
  function bit has_data();
    return fmt[1];
  endfunction

  function int header_dwords();
    return fmt[0] ? 4 : 3;
  endfunction

  function int payload_dwords();
    if (!has_data()) return 0;
    return (length == 0) ? 1024 : int'(length);
  endfunction

  function bit is_mem();
    return (ftype == TYPE_MEM || ftype == TYPE_MEM_LOCKED) && fmt != FMT_PREFIX;
  endfunction

  function bit is_mem_write();
    return ftype == TYPE_MEM && has_data();
  endfunction

  function bit is_mem_read();
    return is_mem() && !has_data();
  endfunction

  function bit is_io();
    return ftype == TYPE_IO;
  endfunction

  function bit is_cfg();
    return ftype == TYPE_CFG0 || ftype == TYPE_CFG1;
  endfunction

  function bit is_cfg0();
    return ftype == TYPE_CFG0;
  endfunction

  function bit is_cfg1();
    return ftype == TYPE_CFG1;
  endfunction

  function bit is_cpl();
    return ftype == TYPE_CPL || ftype == TYPE_CPL_LOCKED;
  endfunction

  function bit is_atomic();
    return ftype inside {TYPE_FETCH_ADD, TYPE_SWAP, TYPE_CAS};
  endfunction

  function bit is_msg();
    return ftype[4:3] == 2'b10;
  endfunction

  function bit [2:0] msg_routing();
    return ftype[2:0];
  endfunction

  function bit is_locked();
    return ftype == TYPE_MEM_LOCKED || ftype == TYPE_CPL_LOCKED;
  endfunction

  function tlp_class_e tlp_class();
    if (is_cpl()) return CLASS_CPL;
    if (is_msg() || is_mem_write()) return CLASS_P;
    return CLASS_NP;
  endfunction

  function int data_credits();
    return (payload_dwords() + 3) / 4;
  endfunction

  function int total_bytes();
    return 4 * (header_dwords() + payload_dwords() + (td ? 1 : 0));
  endfunction

  // Transaction ID used by ID-based ordering
  function bit [15:0] ordering_id();
    return is_cpl() ? completer_id : requester_id;
  endfunction

  // Header dwords
  function void get_header(output bit [31:0] header[4]);
    header = '{default: 32'h0};
    header[0] = {fmt, ftype, tag9, tc, tag8, ido, ln, th, td, ep, ro, ns, at, length};
    if (is_cpl()) begin
      header[1] = {completer_id, status, bcm, byte_count};
      header[2] = {requester_id, tag, 1'b0, lower_address};
    end else if (is_msg()) begin
      header[1] = {requester_id, tag, msg_code};
      header[2] = address[63:32];
      header[3] = address[31:0];
    end else if (is_cfg()) begin
      header[1] = {requester_id, tag, last_be, first_be};
      header[2] = {dest_id, 4'h0, register_number[9:6], register_number[5:0], 2'b00};
    end else begin
      header[1] = {requester_id, tag, last_be, first_be};
      if (fmt[0]) begin
        header[2] = address[63:32];
        header[3] = {address[31:2], ph};
      end else begin
        header[2] = {address[31:2], ph};
      end
    end
  endfunction

  function void set_header(bit [31:0] header[4]);
    {fmt, ftype, tag9, tc, tag8, ido, ln, th, td, ep, ro, ns, at, length} = header[0];
    if (is_cpl()) begin
      {completer_id, status, bcm, byte_count} = header[1];
      requester_id = header[2][31:16];
      tag = header[2][15:8];
      lower_address = header[2][6:0];
    end else if (is_msg()) begin
      {requester_id, tag, msg_code} = header[1];
      address = {header[2], header[3]};
    end else if (is_cfg()) begin
      {requester_id, tag, last_be, first_be} = header[1];
      dest_id = header[2][31:16];
      register_number = header[2][11:2];
    end else begin
      {requester_id, tag, last_be, first_be} = header[1];
      if (fmt[0]) begin
        address = {header[2], header[3][31:2], 2'b00};
        ph = header[3][1:0];
      end else begin
        address = {32'h0, header[2][31:2], 2'b00};
        ph = header[2][1:0];
      end
    end
  endfunction

  // Serialize, TLP byte 0 first
  function byte_q_t to_bytes();
    bit [31:0] header[4];
    byte_q_t bytes;
    get_header(header);
    for (int i = 0; i < header_dwords(); i++)
    for (int b = 3; b >= 0; b--) bytes.push_back(header[i][8*b+:8]);
    for (int i = 0; i < 4 * payload_dwords(); i++)
    bytes.push_back(i < payload.size() ? payload[i] : 8'h00);
    if (td) for (int b = 3; b >= 0; b--) bytes.push_back(digest[8*b+:8]);
    for (int i = 0; i < 4 * frame_extra; i++) bytes.push_back(8'($urandom()));
    for (int i = 0; i < -4 * frame_extra && bytes.size() > 4; i++) void'(bytes.pop_back());
    return bytes;
  endfunction

  // Cut into beats of width_bytes, filling unused lanes with noise when asked
  function beat_q_t to_beats(int width_bytes, bit noise = 1'b1);
    byte_q_t bytes = to_bytes();
    beat_q_t beats;
    int count = (bytes.size() + width_bytes - 1) / width_bytes;
    for (int n = 0; n < count; n++) begin
      qps_beat_t beat;
      for (int w = 0; w < 16; w++) beat.data[32*w+:32] = noise ? $urandom() : 32'h0;
      for (int i = 0; i < width_bytes; i++) begin
        int k = n * width_bytes + i;
        if (k < bytes.size()) beat.data[8*i+:8] = bytes[k];
      end
      beat.sop = (n == 0);
      beat.eop = (n == count - 1);
      beat.nullify = 1'b0;
      beat.dwords = beat.eop ? (bytes.size() - n * width_bytes) / 4 : width_bytes / 4;
      beats.push_back(beat);
    end
    return beats;
  endfunction

  // Parse received bytes, keeping them raw for comparison
  static function qps_tlp from_bytes(byte_q_t bytes);
    qps_tlp tlp = new();
    bit [31:0] header[4];
    int header_size;
    int expected;
    tlp.raw = bytes;
    header  = '{default: 32'h0};
    if (bytes.size() < 12 || bytes.size() % 4 != 0) begin
      tlp.parse_error = $sformatf("bad size %0d bytes", bytes.size());
      return tlp;
    end
    header_size = bytes[0][5] ? 4 : 3;
    if (bytes.size() < 4 * header_size) begin
      tlp.parse_error = $sformatf("short header, %0d bytes", bytes.size());
      return tlp;
    end
    for (int i = 0; i < header_size; i++)
    header[i] = {bytes[4*i], bytes[4*i+1], bytes[4*i+2], bytes[4*i+3]};
    tlp.set_header(header);
    expected = tlp.total_bytes();
    if (expected != bytes.size()) begin
      tlp.parse_error =
          $sformatf("length field needs %0d bytes, frame has %0d", expected, bytes.size());
    end
    for (int i = 4 * header_size; i < 4 * (header_size + tlp.payload_dwords()); i++)
    if (i < bytes.size()) tlp.payload.push_back(bytes[i]);
    if (tlp.td && expected == bytes.size()) begin
      int k = bytes.size() - 4;
      tlp.digest = {bytes[k], bytes[k+1], bytes[k+2], bytes[k+3]};
    end
    return tlp;
  endfunction

  function qps_tlp copy();
    qps_tlp other = new();
    bit [31:0] header[4];
    get_header(header);
    other.set_header(header);
    other.payload = payload;
    other.digest = digest;
    other.frame_extra = frame_extra;
    other.raw = raw;
    other.parse_error = parse_error;
    return other;
  endfunction

  // Byte enables, dword address and length from a byte range
  function void set_range(bit [63:0] byte_address, int byte_length);
    int first_pad = byte_address[1:0];
    int last_pad = 3 - int'((byte_address + byte_length - 1) % 4);
    address  = {byte_address[63:2], 2'b00};
    length   = 10'((byte_length + first_pad + last_pad) / 4);
    first_be = 4'(4'hf << first_pad);
    last_be  = 4'(4'hf >> last_pad);
    if (length == 1) begin
      first_be = first_be & last_be;
      last_be  = 4'h0;
    end
  endfunction

  function int first_be_offset();
    if (first_be[0]) return 0;
    if (first_be[1]) return 1;
    if (first_be[2]) return 2;
    return 3;
  endfunction

  function int last_be_offset();
    bit [3:0] be = (payload_dwords() == 1 || length == 1) ? first_be : last_be;
    if (be[3]) return 0;
    if (be[2]) return 1;
    if (be[1]) return 2;
    return 3;
  endfunction

  // Bytes a read asks for, as a completer counts them
  function int request_byte_count();
    int dwords = (length == 0) ? 1024 : int'(length);
    if (dwords == 1 && first_be == 4'h0) return 1;
    return 4 * dwords - first_be_offset() - last_be_offset();
  endfunction

  function void fill_payload(int dwords);
    payload.delete();
    for (int i = 0; i < dwords; i++) begin
      bit [31:0] word = $urandom();
      for (int b = 0; b < 4; b++) payload.push_back(word[8*b+:8]);
    end
  endfunction

  function string kind_name();
    if (fmt == FMT_PREFIX) return "Prefix";
    if (is_cpl()) return has_data() ? "CplD" : "Cpl";
    if (is_msg()) return has_data() ? "MsgD" : "Msg";
    if (is_cfg()) return {has_data() ? "CfgWr" : "CfgRd", is_cfg0() ? "0" : "1"};
    if (is_io()) return has_data() ? "IOWr" : "IORd";
    if (is_atomic()) return "AtomicOp";
    if (ftype == TYPE_MEM_LOCKED) return "MRdLk";
    if (ftype == TYPE_MEM) return has_data() ? "MWr" : "MRd";
    return $sformatf("type%02h", {fmt, ftype});
  endfunction

  function string sprint();
    string text;
    text = $sformatf(
        "%s len=%0d tc=%0d attr=%b%b%b td=%0d ep=%0d",
        kind_name(),
        payload_dwords(),
        tc,
        ido,
        ro,
        ns,
        td,
        ep
    );
    if (is_cpl())
      text = {
        text,
        $sformatf(
            " cid=%04h st=%0d bc=%0d la=%02h rid=%04h tag=%02h",
            completer_id,
            status,
            byte_count,
            lower_address,
            requester_id,
            tag
        )
      };
    else if (is_msg())
      text = {
        text,
        $sformatf(" rid=%04h tag=%02h code=%02h dw23=%016h", requester_id, tag, msg_code, address)
      };
    else if (is_cfg())
      text = {
        text,
        $sformatf(
            " rid=%04h tag=%02h dest=%04h reg=%03h be=%h",
            requester_id,
            tag,
            dest_id,
            4 * register_number,
            first_be
        )
      };
    else
      text = {
        text,
        $sformatf(
            " rid=%04h tag=%02h addr=%016h be=%h/%h", requester_id, tag, address, first_be, last_be
        )
      };
    if (parse_error != "") text = {text, " PARSE ERROR: ", parse_error};
    return text;
  endfunction

endclass

// Constructors for the usual requests and completions
function automatic bit [15:0] make_id(int bus, int device, int function_number);
  return {8'(bus), 5'(device), 3'(function_number)};
endfunction

function automatic qps_tlp new_mem_write(bit [63:0] byte_address, int byte_length,
                                         bit [15:0] requester_id, bit force_64 = 1'b0);
  qps_tlp tlp = new();
  tlp.fmt = (byte_address[63:32] != 0 || force_64) ? FMT_4DW_DATA : FMT_3DW_DATA;
  tlp.ftype = TYPE_MEM;
  tlp.requester_id = requester_id;
  tlp.set_range(byte_address, byte_length);
  tlp.fill_payload(tlp.payload_dwords());
  return tlp;
endfunction

function automatic qps_tlp new_mem_read(bit [63:0] byte_address, int byte_length,
                                        bit [15:0] requester_id, bit [7:0] tag,
                                        bit force_64 = 1'b0);
  qps_tlp tlp = new();
  tlp.fmt = (byte_address[63:32] != 0 || force_64) ? FMT_4DW : FMT_3DW;
  tlp.ftype = TYPE_MEM;
  tlp.requester_id = requester_id;
  tlp.tag = tag;
  tlp.set_range(byte_address, byte_length);
  return tlp;
endfunction

function automatic qps_tlp new_cfg(bit type1, bit write, bit [15:0] dest_id, int byte_offset,
                                   bit [3:0] be, bit [31:0] data, bit [15:0] requester_id,
                                   bit [7:0] tag);
  qps_tlp tlp = new();
  tlp.fmt = write ? FMT_3DW_DATA : FMT_3DW;
  tlp.ftype = type1 ? TYPE_CFG1 : TYPE_CFG0;
  tlp.length = 1;
  tlp.first_be = be;
  tlp.requester_id = requester_id;
  tlp.tag = tag;
  tlp.dest_id = dest_id;
  tlp.register_number = 10'(byte_offset / 4);
  if (write) for (int b = 0; b < 4; b++) tlp.payload.push_back(data[8*b+:8]);
  return tlp;
endfunction

function automatic qps_tlp new_message(bit [2:0] routing, bit [7:0] code, bit [15:0] requester_id,
                                       bit [63:0] dw23 = 64'h0, int data_dwords = 0);
  qps_tlp tlp = new();
  tlp.fmt = data_dwords > 0 ? FMT_4DW_DATA : FMT_4DW;
  tlp.ftype = {2'b10, routing};
  tlp.requester_id = requester_id;
  tlp.msg_code = code;
  tlp.address = dw23;
  tlp.length = 10'(data_dwords);
  if (data_dwords > 0) tlp.fill_payload(data_dwords);
  return tlp;
endfunction

// Completion header for a request, without data
function automatic qps_tlp new_completion(qps_tlp request, bit [15:0] completer_id,
                                          bit [2:0] status, int byte_count, bit [6:0] lower_address,
                                          int data_dwords);
  qps_tlp tlp = new();
  tlp.fmt = data_dwords > 0 ? FMT_3DW_DATA : FMT_3DW;
  tlp.ftype = request.is_locked() ? TYPE_CPL_LOCKED : TYPE_CPL;
  tlp.tc = request.tc;
  tlp.ro = request.ro;
  tlp.ns = request.ns;
  tlp.ido = request.ido;
  tlp.tag8 = request.tag8;
  tlp.tag9 = request.tag9;
  tlp.completer_id = completer_id;
  tlp.status = status;
  tlp.byte_count = 12'(byte_count);
  tlp.lower_address = lower_address;
  tlp.requester_id = request.requester_id;
  tlp.tag = request.tag;
  tlp.length = 10'(data_dwords);
  return tlp;
endfunction
