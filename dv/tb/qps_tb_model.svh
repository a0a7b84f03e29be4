// Reference model of the switch

typedef class qps_env;
typedef class qps_test;

// Drop and log reasons
localparam int REASON_MALFORMED = 0;
localparam int REASON_OVERFLOW = 1;
localparam int REASON_UNSUPPORTED = 2;
localparam int REASON_UNEXPECTED_CPL = 3;
localparam int REASON_ACCESS = 4;
localparam int REASON_CONTAINED = 5;
localparam int REASON_PORT_CLOSED = 6;
localparam int REASON_TRUNCATED = 7;
localparam int REASON_POISONED = 8;
localparam int REASON_ERROR_MSG = 9;
localparam int NUM_REASONS = 10;

// Error kinds
localparam int KIND_MALFORMED = 0;
localparam int KIND_OVERFLOW = 1;
localparam int KIND_UNSUPPORTED = 2;
localparam int KIND_UNEXPECTED_CPL = 3;
localparam int KIND_ACCESS = 4;
localparam int KIND_POISONED = 5;
localparam int KIND_SURPRISE_DOWN = 6;
localparam int KIND_STALL = 7;

// Containment triggers, in the order of the TRIGGER field
localparam int TRIGGER_SURPRISE = 0;
localparam int TRIGGER_POISON = 1;
localparam int TRIGGER_OVERFLOW = 2;
localparam int TRIGGER_MALFORMED = 3;
localparam int TRIGGER_STALL = 4;

// Register offsets the model acts on
localparam int REG_COMMAND = 12'h004;
localparam int REG_BUS = 12'h018;
localparam int REG_SECONDARY_STATUS = 12'h01c;
localparam int REG_MEMORY = 12'h020;
localparam int REG_PREFETCH = 12'h024;
localparam int REG_PREFETCH_BASE_UPPER = 12'h028;
localparam int REG_PREFETCH_LIMIT_UPPER = 12'h02c;
localparam int REG_BRIDGE_CONTROL = 12'h03c;
localparam int REG_DEVICE_CONTROL = 12'h048;
localparam int REG_LINK_CONTROL = 12'h050;
localparam int REG_SLOT_CONTROL = 12'h058;
localparam int REG_DEVICE_CONTROL_2 = 12'h068;
localparam int REG_MSI_CONTROL = 12'h080;
localparam int REG_MSI_ADDRESS = 12'h084;
localparam int REG_MSI_UPPER = 12'h088;
localparam int REG_MSI_DATA = 12'h08c;
localparam int REG_CTN_CTL = 12'h108;
localparam int REG_CTN_STS = 12'h10c;
localparam int REG_ERR_STS = 12'h110;
localparam int REG_ERR_MASK = 12'h114;
localparam int REG_ERR_SEV = 12'h118;
localparam int REG_LOG_CTL = 12'h11c;
localparam int REG_LOG_INFO = 12'h120;
localparam int REG_LOG_HDR0 = 12'h124;
localparam int REG_LOG_FULL_DROPS = 12'h134;
localparam int REG_ACC_CTL = 12'h138;
localparam int REG_EGR_CTL_VEC = 12'h13c;
localparam int REG_ARB_WEIGHT0 = 12'h140;
localparam int REG_ARB_WEIGHT1 = 12'h144;
localparam int REG_STALL_TIMEOUT = 12'h148;
localparam int REG_BUF_STATUS = 12'h154;
localparam int REG_REASON_COUNT0 = 12'h160;

// One log record as the model expects it
typedef struct {
  int reason;
  int source;
  bit [31:0] header[4];
  longint earliest;
  longint latest;
} log_record_t;

// Record that a hot reset can still discard, until the cycle it is written by at the latest
typedef struct {
  int port;
  int reason;
  bit full;
  longint written_by;
} recent_record_t;

// TLP toward a downstream port whose queue window is not over yet
class qps_queue_watch;
  qps_expect item;
  qps_tlp out;
  int source;
  int port;
  longint from;
  longint to;
endclass

// Open or close of a downstream port, in the cycle it takes effect
typedef struct {
  longint cycle;
  bit open;
} port_change_t;

// Result of routing one TLP
typedef enum int {
  ROUTE_FORWARD,
  ROUTE_BROADCAST,
  ROUTE_LOCAL_CFG,
  ROUTE_CONSUME,
  ROUTE_UR,
  ROUTE_CA,
  ROUTE_DROP
} route_e;

class qps_route_result;
  route_e kind;
  int port;
  int reason;
  int answer_bridge;
  int error_kind;
  bit peer;
  qps_tlp out;
endclass

// INTx message waiting for the head of its posted path
typedef struct {
  int port;
  bit [7:0] code;
  longint before_seq;
} intx_message_t;

// Configuration write waiting for its completion to leave
class qps_cfg_write;
  int bridge;
  int offset;
  bit [31:0] data;
  bit [3:0] be;
  int bus;
  longint header_cycle;
endclass

// Registers of every bridge as they were before a configuration write took effect
class qps_reg_snapshot;
  longint done_cycle;
  qps_bridge_regs regs[NUM_PORTS];
endclass

class qps_model extends qps_commit_hook;
  qps_env env;
  qps_scoreboard sb;
  qps_bridge_regs regs[NUM_PORTS];
  int captured_bus[NUM_PORTS];
  qps_cfg_write writes[longint];

  // Register states before the latest writes, and the error side effects of outcomes that a
  // write in flight leaves open, applied when the outcome is met
  localparam int SNAPSHOT_CYCLES = 4096;
  qps_reg_snapshot snapshots[$];
  int open_kind[longint][int];
  bit open_abort[longint][int];
  int open_bridge[longint];
  int open_errors[NUM_PORTS];

  // Port state as seen from outside
  bit link_up[NUM_PORTS];
  bit fc_valid[NUM_PORTS];
  bit contained[NUM_PORTS];
  bit releasing[NUM_PORTS];
  bit close_reported[NUM_PORTS];
  longint trigger_cycle[NUM_PORTS];
  longint close_cycle[NUM_PORTS];
  bit steady[NUM_PORTS];
  bit last_link_disable[NUM_PORTS];
  bit last_hot_reset[NUM_PORTS];

  // Log contents per bridge
  log_record_t log_fifo[NUM_PORTS][$];
  int log_records[NUM_PORTS];
  int log_full_drops[NUM_PORTS];
  bit log_exact[NUM_PORTS];

  // First cycle of the current close of a port (-1 while open), and the cycle before which
  // a log may still lack a record whose time is known only within a window
  longint closed_since[NUM_PORTS];
  longint floating_until[NUM_PORTS];
  longint record_earliest;
  longint record_latest;

  // INTx wires of the ports and of the upstream port, and bridge event status seen last
  bit [3:0] port_wires[NUM_PORTS];
  bit [3:0] upstream_wires;
  bit [1:0] event_status[NUM_PORTS];
  intx_message_t intx_queue[$];
  longint discard_cycle;
  longint upstream_down_cycle;
  bit log_inexact[NUM_PORTS];

  // Records of TLPs the switch may still hold, and how far a hot reset may have moved the
  // counts below or above the model's
  localparam int RECORD_LATENCY = 32;
  longint record_due;
  recent_record_t recent_records[$];
  int lost_records[NUM_PORTS][NUM_REASONS];
  int lost_full_drops[NUM_PORTS];
  int extra_records[NUM_PORTS][NUM_REASONS];
  int extra_full_drops[NUM_PORTS];

  // A token is queued 5 to 32 cycles after its sop. The port state is taken over that window,
  // widened by one cycle each side because the model sees a port change one cycle apart from
  // the switch.
  localparam int QUEUE_EARLIEST = 5;
  localparam int QUEUE_LATEST = 32;
  localparam int QUEUE_MARGIN = 1;
  port_change_t port_changes[NUM_PORTS][$];
  bit recorded_open[NUM_PORTS];
  qps_queue_watch queue_watch[$];

  // Answer status of a stale request: CA while contained with CPL_CA set. A release write in
  // flight may already have taken effect, so from its header on UR is possible too.
  longint ca_until[NUM_PORTS];
  longint release_header[NUM_PORTS];

  // Reopen bound: the cycles of the events it counts from, for the current close of each port
  localparam int REOPEN_BOUND = 32;
  localparam int REOPEN_MARGIN = 3;
  longint bound_low_seen[NUM_PORTS];
  longint bound_ready[NUM_PORTS];
  bit bound_void[NUM_PORTS];
  bit bound_shut[NUM_PORTS];
  bit bound_reported[NUM_PORTS];
  longint bound_release[NUM_PORTS];

  // First cycle the model saw dn_fc_valid low, or -1 while it is high
  longint fc_low_since[NUM_PORTS];
  localparam longint REOPEN_BEFORE_RELEASE = -2;
  int reopens_before_release;
  int reopens_checked;
  int reopens_early;
  longint reopen_worst;
  int reopen_count[NUM_PORTS];
  longint last_reopen_delay[NUM_PORTS];

  // Set by a test that knows a stall trigger only within its window while another trigger of
  // the port falls in it, and that checks TRIGGER and the STALL error kind itself
  bit stall_unsure[NUM_PORTS];

  function new(qps_env env);
    this.env = env;
    this.sb  = env.sb;
    for (int p = 0; p < NUM_PORTS; p++) regs[p] = new(p);
    reopen_worst = -1;
    reset();
  endfunction

  // Register layout and reset values
  function void f(qps_bridge_regs r, int byte_offset, int lsb, int width, reg_attr_e attr,
                  bit [31:0] reset_value, bit sticky = 1'b0);
    r.field(byte_offset & ~3, 8 * (byte_offset & 3) + lsb, width, attr, reset_value, sticky);
  endfunction

  function void define_registers(int port);
    qps_bridge_regs r = new(port);
    bit down = (port != 0);
    reg_attr_e rw_down = down ? ATTR_RW : ATTR_RO;
    reg_attr_e w1c_down = down ? ATTR_RW1C : ATTR_RO;
    regs[port] = r;

    // Type 1 header
    f(r, 12'h000, 0, 16, ATTR_RO, 16'h0000);
    f(r, 12'h002, 0, 16, ATTR_RO, down ? 16'h5101 : 16'h5100);
    f(r, 12'h004, 0, 16, ATTR_RO, 0);
    f(r, 12'h004, 1, 1, ATTR_RW, 0);
    f(r, 12'h004, 2, 1, ATTR_RW, 0);
    f(r, 12'h004, 6, 1, ATTR_RW, 0);
    f(r, 12'h004, 8, 1, ATTR_RW, 0);
    f(r, 12'h004, 10, 1, rw_down, 0);
    f(r, 12'h006, 0, 16, ATTR_RO, 0);
    f(r, 12'h006, 4, 1, ATTR_RO, 1);
    f(r, 12'h006, 11, 1, ATTR_RW1C, 0);
    f(r, 12'h006, 14, 1, ATTR_RW1C, 0);
    f(r, 12'h006, 15, 1, ATTR_RW1C, 0);
    f(r, 12'h008, 0, 32, ATTR_RO, 32'h0604_0000);
    f(r, 12'h00c, 0, 32, ATTR_RO, 32'h0001_0000);
    f(r, 12'h00c, 0, 8, ATTR_RW, 0);
    f(r, 12'h010, 0, 32, ATTR_RO, 0);
    f(r, 12'h014, 0, 32, ATTR_RO, 0);
    f(r, 12'h018, 0, 32, ATTR_RO, 0);
    f(r, 12'h018, 0, 24, ATTR_RW, 0);
    f(r, 12'h01c, 0, 32, ATTR_RO, 0);
    f(r, 12'h01e, 11, 1, ATTR_RW1C, 0);
    f(r, 12'h01e, 14, 1, ATTR_RW1C, 0);
    f(r, 12'h01e, 15, 1, ATTR_RW1C, 0);
    f(r, 12'h020, 0, 32, ATTR_RO, 0);
    f(r, 12'h020, 4, 12, ATTR_RW, 12'hfff);
    f(r, 12'h022, 4, 12, ATTR_RW, 12'h000);
    f(r, 12'h024, 0, 32, ATTR_RO, 32'h0001_0001);
    f(r, 12'h024, 4, 12, ATTR_RW, 12'hfff);
    f(r, 12'h026, 4, 12, ATTR_RW, 12'h000);
    f(r, 12'h028, 0, 32, ATTR_RW, 32'hffff_ffff);
    f(r, 12'h02c, 0, 32, ATTR_RW, 32'h0000_0000);
    f(r, 12'h030, 0, 32, ATTR_RO, 0);
    f(r, 12'h034, 0, 32, ATTR_RO, 32'h40);
    f(r, 12'h038, 0, 32, ATTR_RO, 0);
    f(r, 12'h03c, 0, 32, ATTR_RO, down ? 32'h0000_0100 : 32'h0);
    f(r, 12'h03c, 0, 8, ATTR_RW, 0);
    f(r, 12'h03e, 0, 1, ATTR_RW, 0);
    f(r, 12'h03e, 1, 1, ATTR_RW, 0);
    f(r, 12'h03e, 6, 1, ATTR_RW, 0);

    // PCI Express capability
    f(r, 12'h040, 0, 8, ATTR_RO, 8'h10);
    f(r, 12'h041, 0, 8, ATTR_RO, down ? 8'h80 : 8'h00);
    f(r, 12'h042, 0, 16, ATTR_RO, down ? 16'h0162 : 16'h0052);
    f(r, 12'h044, 0, 32, ATTR_RO, 32'h0000_8022);
    f(r, 12'h048, 0, 32, ATTR_RO, 0);
    f(r, 12'h048, 0, 4, ATTR_RW, 0);
    f(r, 12'h048, 5, 3, ATTR_RW, 0);
    f(r, 12'h048, 8, 1, ATTR_RW, 0);
    f(r, 12'h04a, 0, 4, ATTR_RW1C, 0);
    f(r, 12'h04c, 0, 32, ATTR_RO, {
      8'(port), 1'b0, 1'b1, 1'b0, down, down, 9'h0, 6'(port == 0 ? 8 : DOWN_LANES), 4'h5});
    f(r, 12'h050, 0, 32, ATTR_RO, 0);
    f(r, 12'h050, 4, 1, rw_down, 0);
    f(r, 12'h050, 6, 2, ATTR_RW, 0);
    f(r, 12'h054, 0, 32, ATTR_RO, down ? {13'(port), 1'b1, 11'h0, 1'b1, 1'b1, 5'h0} : 32'h0);
    f(r, 12'h058, 0, 32, ATTR_RO, 0);
    f(r, 12'h058, 5, 1, rw_down, 0);
    f(r, 12'h058, 12, 1, rw_down, 0);
    f(r, 12'h05a, 8, 1, w1c_down, 0);
    f(r, 12'h05c, 0, 32, ATTR_RO, 0);
    f(r, 12'h060, 0, 32, ATTR_RO, 0);
    f(r, 12'h064, 0, 32, ATTR_RO, down ? 32'h60 : 32'h40);
    f(r, 12'h068, 0, 32, ATTR_RO, 0);
    f(r, 12'h068, 5, 1, rw_down, 0);
    f(r, 12'h068, 8, 2, ATTR_RW, 0);
    f(r, 12'h06c, 0, 32, ATTR_RO, 32'h3e);
    f(r, 12'h070, 0, 32, ATTR_RO, 0);
    f(r, 12'h070, 0, 4, ATTR_RW, 4'h5);
    f(r, 12'h074, 0, 32, ATTR_RO, 0);
    f(r, 12'h078, 0, 32, ATTR_RO, 0);

    // MSI capability
    if (down) begin
      f(r, 12'h080, 0, 32, ATTR_RO, 32'h0080_0005);
      f(r, 12'h082, 0, 1, ATTR_RW, 0);
      f(r, 12'h082, 4, 3, ATTR_RW, 0);
      f(r, 12'h084, 0, 32, ATTR_RO, 0);
      f(r, 12'h084, 2, 30, ATTR_RW, 0);
      f(r, 12'h088, 0, 32, ATTR_RW, 0);
      f(r, 12'h08c, 0, 32, ATTR_RO, 0);
      f(r, 12'h08c, 0, 16, ATTR_RW, 0);
    end

    // Vendor-specific extended capability
    f(r, 12'h100, 0, 32, ATTR_RO, 32'h0001_000b);
    f(r, 12'h104, 0, 32, ATTR_RO, 32'h0881_0051);
    f(r, REG_CTN_CTL, 0, 32, ATTR_RO, 0);
    f(r, REG_CTN_STS, 0, 32, ATTR_RO, 0);
    if (down) begin
      f(r, REG_CTN_CTL, 0, 5, ATTR_RW, 5'h1f);
      f(r, REG_CTN_CTL, 8, 3, ATTR_RW, 3'b010);
      f(r, REG_CTN_STS, 0, 1, ATTR_RW1C, 0);
      f(r, REG_CTN_STS, 8, 1, ATTR_RO, 1);
      f(r, REG_CTN_STS, 9, 1, ATTR_UNKNOWN, 0);
    end
    f(r, REG_ERR_STS, 0, 32, ATTR_RO, 0, 1'b1);
    f(r, REG_ERR_STS, 0, 8, ATTR_RW1C, 0, 1'b1);
    f(r, REG_ERR_MASK, 0, 32, ATTR_RO, 0, 1'b1);
    f(r, REG_ERR_MASK, 0, 8, ATTR_RW, 0, 1'b1);
    f(r, REG_ERR_SEV, 0, 32, ATTR_RO, 0, 1'b1);
    f(r, REG_ERR_SEV, 0, 16, ATTR_RW, 16'h651a, 1'b1);
    f(r, REG_LOG_CTL, 0, 32, ATTR_RO, 0, 1'b1);
    f(r, REG_LOG_CTL, 8, 2, ATTR_WO, 0);
    for (int i = 0; i < 6; i++) f(r, REG_LOG_INFO + 4 * i, 0, 32, ATTR_RO, 0, 1'b1);
    f(r, REG_ACC_CTL, 0, 32, ATTR_RO, 0);
    if (down) f(r, REG_ACC_CTL, 0, 2, ATTR_RW, 0);
    f(r, REG_EGR_CTL_VEC, 0, 32, ATTR_RO, 0);
    if (down)
      for (int j = 1; j < NUM_PORTS; j++)
      if (j != port)
        f(r, REG_EGR_CTL_VEC, j, 1, PEER_TO_PEER ? ATTR_RW : ATTR_RO, PEER_TO_PEER ? 0 : 1);
    f(r, REG_ARB_WEIGHT0, 0, 32, ATTR_RO, 0);
    f(r, REG_ARB_WEIGHT1, 0, 32, ATTR_RO, 0);
    for (int source = 0; source < NUM_PORTS; source++)
    if (source != port && (port == 0 || source == 0 || PEER_TO_PEER))
      f(r, source < 4 ? REG_ARB_WEIGHT0 : REG_ARB_WEIGHT1, 8 * (source % 4), 8, ATTR_RW, 8);
    f(r, REG_STALL_TIMEOUT, 0, 32, down ? ATTR_RW : ATTR_RO, down ? 32'h0001_0000 : 32'h0);
    f(r, 12'h14c, 0, 32, ATTR_RO, 64);
    f(r, 12'h150, 0, 32, ATTR_RO, {23'h0, PEER_TO_PEER, 1'b0, 3'(NUM_DOWN), 1'b0, 3'(port)});
    f(r, REG_BUF_STATUS, 0, 32, ATTR_RO, down ? 32'h0 : 32'd1024);
    f(r, 12'h158, 0, 32, ATTR_RO, 0);
    f(r, 12'h15c, 0, 32, ATTR_RO, 0);
    for (int reason = 0; reason < NUM_REASONS; reason++)
    f(r, REG_REASON_COUNT0 + 4 * reason, 0, 32, ATTR_RO, 0, 1'b1);
  endfunction

  // Power-on reset, sticky registers included
  function void reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      define_registers(p);
      captured_bus[p] = 0;
      link_up[p] = 1'b0;
      fc_valid[p] = 1'b0;
      contained[p] = 1'b0;
      releasing[p] = 1'b0;
      trigger_cycle[p] = -1;
      close_cycle[p] = 0;
      steady[p] = 1'b0;
      log_fifo[p].delete();
      log_records[p] = 0;
      log_full_drops[p] = 0;
      log_exact[p] = 1'b1;
      closed_since[p] = -1;
      floating_until[p] = 0;
      port_wires[p] = 4'h0;
      event_status[p] = 2'b00;
    end
    upstream_wires = 4'h0;
    intx_queue.delete();
    writes.delete();
    forget_open_outcomes();
    discard_cycle = 0;
    upstream_down_cycle = -100;
    record_earliest = -1;
    record_latest = -1;
    foreach (log_inexact[p]) log_inexact[p] = 1'b0;
    record_due = -1;
    recent_records.delete();
    queue_watch.delete();
    fc_low_since = '{default: -1};
    foreach (port_changes[p]) port_changes[p].delete();
    recorded_open = '{default: 1'b0};
    ca_until = '{default: -1};
    release_header = '{default: -1};
    bound_low_seen = '{default: -1};
    bound_ready = '{default: -1};
    bound_void = '{default: 1'b1};
    bound_reported = '{default: 1'b0};
    lost_records = '{default: '{default: 0}};
    lost_full_drops = '{default: 0};
    extra_records = '{default: '{default: 0}};
    extra_full_drops = '{default: 0};
  endfunction

  // Hot reset from an upstream link-down
  function void hot_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      regs[p].reset(1'b1);
      captured_bus[p] = 0;
      contained[p] = 1'b0;
      trigger_cycle[p] = -1;
      port_wires[p] = 4'h0;
      event_status[p] = 2'b00;
    end
    upstream_wires = 4'h0;
    intx_queue.delete();
    writes.delete();
    forget_open_outcomes();
    bound_void = '{default: 1'b1};
    ca_until = '{default: -1};
    release_header = '{default: -1};
  endfunction

  function void forget_open_outcomes();
    snapshots.delete();
    open_kind.delete();
    open_abort.delete();
    open_bridge.delete();
    open_errors = '{default: 0};
  endfunction

  // Bridge events: Data Link Layer State Changed and containment
  function bit [1:0] bridge_events(int port, output bit [1:0] enabled);
    bit [1:0] status;
    status[0]  = regs[port].get(REG_SLOT_CONTROL, 24, 1);
    status[1]  = regs[port].get(REG_CTN_STS, 0, 1);
    enabled[0] = regs[port].get(REG_SLOT_CONTROL, 12, 1) && regs[port].get(REG_SLOT_CONTROL, 5, 1);
    enabled[1] = regs[port].get(REG_CTN_CTL, 10, 1);
    return status;
  endfunction

  // Bridge registers a pending write to an interrupt enable can change
  function bit interrupt_write_pending();
    foreach (writes[seq])
    if (writes[seq].bridge != 0 &&
        writes[seq].offset inside {REG_COMMAND, REG_MSI_CONTROL, REG_SLOT_CONTROL, REG_CTN_CTL})
      return 1'b1;
    return 1'b0;
  endfunction

  // Wires and MSI writes under the registers in place, for the given event status
  function void interrupt_view(bit [1:0] status[NUM_PORTS], output bit [3:0] wires,
                               output bit [NUM_PORTS-1:0] msi, output bit [NUM_PORTS-1:0] pending);
    wires = 4'h0;
    msi = '0;
    pending = '0;
    for (int k = 1; k < NUM_PORTS; k++) begin
      bit [1:0] enabled;
      bit [1:0] unused = bridge_events(k, enabled);
      bit [1:0] rising = status[k] & ~event_status[k];
      bit msi_on = regs[k].get(REG_MSI_CONTROL, 16, 1);
      bit active = |(status[k] & enabled);
      pending[k] = active && !msi_on;
      if (active && !msi_on && !regs[k].get(REG_COMMAND, 10, 1)) wires[(k-1)%4] = 1'b1;
      if (msi_on && |(rising & enabled) && bus_master(k) && bus_master(0)) msi[k] = 1'b1;
      if (port_open(k)) for (int i = 0; i < 4; i++) if (port_wires[k][i]) wires[(i+k-1)%4] = 1'b1;
    end
  endfunction

  // Recompute INTx wires and MSI events, expecting the messages they cause.
  // Writes still waiting for their completion are applied here, because a write
  // may take effect, and change an interrupt, before its completion is sent. A bridge event
  // (a link change or a containment) in that time may still see the enables before those
  // writes, so its messages under the old enables are accepted too.
  function void update_interrupts(bit bridge_event = 1'b0);
    bit [3:0] wires;
    bit [3:0] old_wires;
    bit [NUM_PORTS-1:0] msi;
    bit [NUM_PORTS-1:0] old_msi = '0;
    bit [NUM_PORTS-1:0] interrupt_status;
    bit [NUM_PORTS-1:0] unused;
    bit [1:0] status[NUM_PORTS];
    bit either = bridge_event && interrupt_write_pending();
    qps_bridge_regs saved[NUM_PORTS];
    qps_bridge_regs applied[NUM_PORTS];
    int saved_bus[NUM_PORTS];
    foreach (regs[p]) begin
      saved[p] = regs[p];
      saved_bus[p] = captured_bus[p];
    end

    // Old enables first, with the event status the writes leave
    if (writes.size() > 0) begin
      foreach (regs[p]) regs[p] = saved[p].copy();
      foreach (writes[seq]) begin
        regs[writes[seq].bridge].write(writes[seq].offset, writes[seq].data, writes[seq].be);
        captured_bus[writes[seq].bridge] = writes[seq].bus;
      end
    end
    for (int k = 1; k < NUM_PORTS; k++) begin
      bit [1:0] enabled;
      status[k] = bridge_events(k, enabled);
    end
    applied = regs;
    old_wires = upstream_wires;
    if (either) begin
      regs = saved;
      interrupt_view(status, old_wires, old_msi, unused);
      for (int k = 1; k < NUM_PORTS; k++) if (old_msi[k]) expect_msi(k, 1'b1);
      regs = applied;
    end

    // New enables
    interrupt_view(status, wires, msi, interrupt_status);
    for (int k = 1; k < NUM_PORTS; k++) if (msi[k]) expect_msi(k, either && !old_msi[k]);
    for (int k = 1; k < NUM_PORTS; k++) event_status[k] = status[k];
    for (int w = 0; w < 4; w++) begin
      if (wires[w] != upstream_wires[w]) expect_intx(w, wires[w], 1'b0);
      else if (either && old_wires[w] != upstream_wires[w]) begin
        expect_intx(w, old_wires[w], 1'b1);
        expect_intx(w, wires[w], 1'b1);
      end
    end
    upstream_wires = wires;

    // Restore the registers and keep Interrupt Status in both views
    foreach (regs[p]) begin
      if (p != 0) saved[p].set(REG_COMMAND, 19, 1, interrupt_status[p]);
      regs[p] = saved[p];
      captured_bus[p] = saved_bus[p];
    end
  endfunction

  function void expect_intx(int line, bit level, bit optional);
    qps_tlp message = new_message(
        MSG_LOCAL, 8'(level ? MSG_ASSERT_INTA + line : MSG_DEASSERT_INTA + line), bridge_id(0)
    );
    expect_originated(0, message, optional);
  endfunction

  function void expect_msi(int port, bit optional = 1'b0);
    bit [63:0] address = {regs[port].read(REG_MSI_UPPER), regs[port].read(REG_MSI_ADDRESS)};
    bit [15:0] data = regs[port].get(REG_MSI_DATA, 0, 16);
    qps_tlp write = new_mem_write(address, 4, bridge_id(port));
    write.payload = '{data[7:0], data[15:8], 8'h00, 8'h00};
    expect_originated(0, write, optional);
  endfunction

  // Register fields
  function bit memory_enable(int port);
    return regs[port].get(REG_COMMAND, 1, 1);
  endfunction

  function bit bus_master(int port);
    return regs[port].get(REG_COMMAND, 2, 1);
  endfunction

  function bit serr_enable(int port);
    return regs[port].get(REG_COMMAND, 8, 1);
  endfunction

  function int primary_bus(int port);
    return regs[port].get(REG_BUS, 0, 8);
  endfunction

  function int secondary_bus(int port);
    return regs[port].get(REG_BUS, 8, 8);
  endfunction

  function int subordinate_bus(int port);
    return regs[port].get(REG_BUS, 16, 8);
  endfunction

  function bit bus_in_range(int port, int bus);
    return bus >= secondary_bus(port) && bus <= subordinate_bus(port);
  endfunction

  function int max_payload(int port);
    int code = regs[port].get(REG_DEVICE_CONTROL, 5, 3);
    if (code > 2) code = 2;
    return 128 << code;
  endfunction

  function bit ari_forwarding(int port);
    return regs[port].get(REG_DEVICE_CONTROL_2, 5, 1);
  endfunction

  function bit bridge_serr(int port);
    return regs[port].get(REG_BRIDGE_CONTROL, 17, 1);
  endfunction

  function bit [15:0] bridge_id(int port);
    return make_id(captured_bus[port], port == 0 ? 0 : port - 1, 0);
  endfunction

  function bit ctn_control(int port, int bit_index);
    return port != 0 && regs[port].get(REG_CTN_CTL, bit_index, 1);
  endfunction

  // Window claims
  function bit claims(int port, bit [63:0] address);
    bit [63:0] base = {32'h0, 12'(regs[port].get(REG_MEMORY, 4, 12)), 20'h0};
    bit [63:0] limit = {32'h0, 12'(regs[port].get(REG_MEMORY, 20, 12)), 20'hfffff};
    bit [63:0] pbase = {
      regs[port].get(REG_PREFETCH_BASE_UPPER, 0, 32),
      12'(regs[port].get(REG_PREFETCH, 4, 12)),
      20'h0
    };
    bit [63:0] plimit = {
      regs[port].get(REG_PREFETCH_LIMIT_UPPER, 0, 32),
      12'(regs[port].get(REG_PREFETCH, 20, 12)),
      20'hfffff
    };
    if (base <= limit && address >= base && address <= limit) return 1'b1;
    if (pbase <= plimit && address >= pbase && address <= plimit) return 1'b1;
    return 1'b0;
  endfunction

  // A downstream port is open when its link is up, fc_valid is high and it is not contained
  function bit port_open(int port);
    return link_up[port] && fc_valid[port] && !contained[port];
  endfunction

  // Receive checks in their stated order
  function int malformed_check(int port, qps_tlp tlp, int frame_dwords);
    bit [7:0] fmt_type = {tlp.fmt, tlp.ftype};
    bit valid_type;
    int dwords = (tlp.length == 0) ? 1024 : int'(tlp.length);
    if (frame_dwords < 3) return REASON_MALFORMED;
    case (tlp.ftype)
      TYPE_MEM, TYPE_MEM_LOCKED:
      valid_type = (tlp.ftype == TYPE_MEM) ? tlp.fmt <= 3'b011 : tlp.fmt <= 3'b001;
      TYPE_IO, TYPE_CFG0, TYPE_CFG1: valid_type = tlp.fmt inside {FMT_3DW, FMT_3DW_DATA};
      TYPE_CPL, TYPE_CPL_LOCKED: valid_type = tlp.fmt inside {FMT_3DW, FMT_3DW_DATA};
      TYPE_FETCH_ADD, TYPE_SWAP, TYPE_CAS: valid_type = tlp.fmt inside {FMT_3DW_DATA, FMT_4DW_DATA};
      default:
      valid_type = tlp.is_msg() && tlp.ftype[2:0] <= 3'b101 && tlp.fmt inside {FMT_4DW, FMT_4DW_DATA};
    endcase
    if (!valid_type) return REASON_MALFORMED;
    return -1;
  endfunction

  function int malformed_after_credits(int port, qps_tlp tlp, int frame_dwords);
    int dwords = (tlp.length == 0) ? 1024 : int'(tlp.length);
    int expected = tlp.header_dwords() + (tlp.has_data() ? dwords : 0) + (tlp.td ? 1 : 0);
    if (frame_dwords != expected) return REASON_MALFORMED;
    if (tlp.has_data() && 4 * dwords > max_payload(port)) return REASON_MALFORMED;
    if (tlp.is_mem()) begin
      if (dwords == 1 && tlp.last_be != 0) return REASON_MALFORMED;
      if (dwords > 1 && (tlp.first_be == 0 || tlp.last_be == 0)) return REASON_MALFORMED;
    end
    if (tlp.is_cfg() || tlp.is_io())
      if (dwords != 1 || tlp.last_be != 0 || tlp.tc != 0) return REASON_MALFORMED;
    if (tlp.is_atomic()) begin
      int operand = (tlp.ftype == TYPE_CAS) ? 2 * dwords : 4 * dwords;
      if (tlp.ftype == TYPE_CAS && !(dwords inside {2, 4, 8})) return REASON_MALFORMED;
      if (tlp.ftype != TYPE_CAS && !(dwords inside {1, 2})) return REASON_MALFORMED;
      if (tlp.ftype == TYPE_CAS) operand = 2 * dwords;
      else operand = 4 * dwords;
      if ((tlp.address % operand) != 0) return REASON_MALFORMED;
    end
    if (tlp.is_mem() || tlp.is_atomic())
      if (int'(tlp.address[11:0]) + 4 * dwords > 4096) return REASON_MALFORMED;
    return -1;
  endfunction

  // EP counts only on a TLP with data, and a TLP without data is handled as if EP were clear
  function bit poisoned(qps_tlp tlp);
    return tlp.ep && tlp.has_data();
  endfunction

  // Error kind of a bridge becomes set, with its Device Status bits and message
  function void set_error(int port, int kind, bit quiet = 1'b0);
    bit was_set = regs[port].get(REG_ERR_STS, kind, 1);
    int severity = regs[port].get(REG_ERR_SEV, 2 * kind, 2);
    bit masked = regs[port].get(REG_ERR_MASK, kind, 1);
    int status_bit = (severity == 0) ? 0 : (severity == 1) ? 1 : 2;
    bit enabled;
    regs[port].set(REG_ERR_STS, kind, 1, 1);
    regs[port].set(REG_DEVICE_CONTROL, 16 + status_bit, 1, 1);
    if (kind == KIND_UNSUPPORTED) regs[port].set(REG_DEVICE_CONTROL, 19, 1, 1);
    if (was_set || masked || quiet) return;
    case (status_bit)
      0: enabled = regs[port].get(REG_DEVICE_CONTROL, 0, 1);
      1: enabled = regs[port].get(REG_DEVICE_CONTROL, 1, 1) || serr_enable(port);
      default: enabled = regs[port].get(REG_DEVICE_CONTROL, 2, 1) || serr_enable(port);
    endcase
    if (kind == KIND_UNSUPPORTED) enabled = enabled && regs[port].get(REG_DEVICE_CONTROL, 3, 1);
    if (!enabled) return;
    if (status_bit != 0) regs[port].set(REG_COMMAND, 30, 1, 1);
    begin
      bit [7:0] code = (status_bit == 0) ? MSG_ERR_COR : (status_bit == 1) ? MSG_ERR_NONFATAL :
          MSG_ERR_FATAL;
      qps_tlp message = new_message(MSG_TO_RC, code, bridge_id(port));
      expect_originated(0, message);
    end
  endfunction

  // A TLP the switch sends on its own
  function void expect_originated(int port, qps_tlp tlp, bit optional = 1'b0);
    qps_expect item = new(SOURCE_SWITCH, null);
    item.set_order(tlp);
    if (port_closed_for(port)) item.add(drop_at(port, REASON_PORT_CLOSED, tlp));
    else item.add(answer_at(port, tlp));
    if (optional) item.add(nothing());
    sb.expect_item(item);
  endfunction

  function bit port_closed_for(int port);
    return port != 0 && !port_open(port);
  endfunction

  // Log a record in the log of a bridge
  function void add_record(int port, int reason, int source, qps_tlp tlp);
    log_record_t record;
    bit [31:0] header[4];
    byte_q_t bytes;
    int dwords;
    record.reason = reason;
    record.source = source;
    record.header = '{default: 32'h0};
    if (tlp != null) begin
      bytes  = (tlp.raw.size() > 0) ? tlp.raw : tlp.to_bytes();
      dwords = bytes[0][5] ? 4 : 3;
      for (int i = 0; i < dwords; i++)
      if (4 * i + 3 < bytes.size())
        record.header[i] = {bytes[4*i], bytes[4*i+1], bytes[4*i+2], bytes[4*i+3]};
    end
    record.earliest = (record_earliest >= 0) ? record_earliest : qps_report::cycle;
    record.latest = (record_latest >= 0) ? record_latest : qps_report::cycle;
    log_records[port]++;
    note_recent(port, reason, log_fifo[port].size() >= 4, record.latest);
    place_record(port, record);
    sb.add_record(port, reason);
  endfunction

  // Keep the records that a hot reset could still take back
  function void note_recent(int port, int reason, bit full, longint latest);
    recent_record_t recent;
    recent.port = port;
    recent.reason = reason;
    recent.full = full;
    recent.written_by = (record_due > latest) ? record_due : latest;
    while (recent_records.size() > 0 && recent_records[0].written_by < qps_report::cycle)
      void'(recent_records.pop_front());
    recent_records.push_back(recent);
  endfunction

  // The specification gives no time for a drop record, so a TLP that ended shortly before a hot
  // reset may still be held and be discarded without one. A drop the model has not settled yet
  // may likewise have been written already.
  function void hot_reset_records();
    int extra_stored[NUM_PORTS] = '{default: 0};
    foreach (recent_records[i]) begin
      recent_record_t recent = recent_records[i];
      if (recent.written_by < qps_report::cycle) continue;
      lost_records[recent.port][recent.reason]++;
      if (recent.full) lost_full_drops[recent.port]++;
      else log_exact[recent.port] = 1'b0;
      qps_report::info($sformatf("model: port %0d record of reason %0d may be lost to the hot reset",
                                 recent.port, recent.reason));
    end
    recent_records.delete();
    foreach (sb.pending[i])
    foreach (sb.pending[i].alts[a]) begin
      qps_outcome alt = sb.pending[i].alts[a];
      if (alt.kind != OUT_DROP) continue;
      extra_records[alt.port][alt.reason]++;
      if (log_fifo[alt.port].size() + extra_stored[alt.port] >= 4) extra_full_drops[alt.port]++;
      else log_exact[alt.port] = 1'b0;
      extra_stored[alt.port]++;
      qps_report::info($sformatf("model: port %0d record of reason %0d may be written before the hot reset",
                                 alt.port, alt.reason));
    end
  endfunction

  // How far a counter read may fall below and rise above the model's count
  function void count_spread(int bridge, int offset, output int below, output int above);
    below = 0;
    above = 0;
    if (offset >= REG_REASON_COUNT0 && offset < REG_REASON_COUNT0 + 4 * NUM_REASONS) begin
      below = lost_records[bridge][(offset-REG_REASON_COUNT0)/4];
      above = extra_records[bridge][(offset-REG_REASON_COUNT0)/4];
    end
    if (offset == REG_LOG_FULL_DROPS) begin
      below = lost_full_drops[bridge];
      above = extra_full_drops[bridge];
    end
  endfunction

  function bit same_record(log_record_t a, log_record_t b);
    return a.reason == b.reason && a.source == b.source && a.header == b.header;
  endfunction

  // Put a record into the FIFO in the order of its time. A record known only within a window
  // goes ahead of records that are certainly later. Two different records whose times may be
  // in either order leave the FIFO contents unknown.
  function void place_record(int port, log_record_t record);
    int at = log_fifo[port].size();
    foreach (log_fifo[port][i]) begin
      log_record_t other = log_fifo[port][i];
      if (other.earliest <= record.latest && record.earliest <= other.latest &&
          !same_record(other, record))
        log_exact[port] = 1'b0;
      if (other.earliest > record.latest && at == log_fifo[port].size()) at = i;
    end
    if (record.latest > floating_until[port]) floating_until[port] = record.latest;
    if (at == log_fifo[port].size()) begin
      if (log_fifo[port].size() < 4) log_fifo[port].push_back(record);
      else log_full_drops[port]++;
      return;
    end
    log_fifo[port].insert(at, record);
    if (log_fifo[port].size() > 4) begin
      void'(log_fifo[port].pop_back());
      log_full_drops[port]++;
    end
  endfunction

  // Completion the switch answers a request with
  function qps_tlp answer_for(qps_tlp request, bit [2:0] status, bit [15:0] completer);
    int byte_count = 4;
    bit [6:0] lower = 7'h0;
    qps_tlp cpl;
    if (request.is_mem_read()) begin
      byte_count = request.request_byte_count();
      lower = {request.address[6:2], 2'(request.first_be == 0 ? 0 : request.first_be_offset())};
    end else if (request.is_atomic()) begin
      byte_count = 4 * request.payload_dwords();
      if (request.ftype == TYPE_CAS) byte_count = byte_count / 2;
    end
    cpl = new_completion(request, completer, status, byte_count, lower, 0);
    cpl.length = 0;
    return cpl;
  endfunction

  // Route a TLP that passed the receive checks
  function qps_route_result route(int port, qps_tlp tlp);
    qps_route_result result = new();
    result.kind = ROUTE_FORWARD;
    result.out = tlp;
    result.answer_bridge = port;
    result.error_kind = KIND_UNSUPPORTED;
    result.peer = 1'b0;

    // Configuration requests
    if (tlp.is_cfg()) begin
      int bus = tlp.dest_id[15:8];
      int device = tlp.dest_id[7:3];
      int function_number = tlp.dest_id[2:0];
      if (port != 0) return unsupported(result, tlp);
      if (tlp.is_cfg0()) begin
        if (device == 0 && function_number == 0) begin
          result.kind = ROUTE_LOCAL_CFG;
          result.port = 0;
          return result;
        end
        return unsupported(result, tlp);
      end
      if (bus == secondary_bus(0)) begin
        if (device < NUM_DOWN && function_number == 0) begin
          result.kind = ROUTE_LOCAL_CFG;
          result.port = device + 1;
          return result;
        end
        return unsupported(result, tlp);
      end
      for (int k = 1; k < NUM_PORTS; k++)
      if (bus == secondary_bus(k)) begin
        if (device == 0 || ari_forwarding(k)) begin
          result.port = k;
          result.out = tlp.copy();
          result.out.ftype = TYPE_CFG0;
          return result;
        end
        result.answer_bridge = k;
        return unsupported(result, tlp);
      end
      for (int k = 1; k < NUM_PORTS; k++)
      if (bus > secondary_bus(k) && bus <= subordinate_bus(k)) begin
        result.port = k;
        return result;
      end
      return unsupported(result, tlp);
    end

    if (tlp.is_io() || tlp.ftype == TYPE_MEM_LOCKED) return unsupported(result, tlp);

    // Completions
    if (tlp.is_cpl()) begin
      int bus = tlp.requester_id[15:8];
      if (port == 0) begin
        for (int k = 1; k < NUM_PORTS; k++)
        if (bus_in_range(k, bus)) begin
          result.port = k;
          return result;
        end
        return drop(result, REASON_UNEXPECTED_CPL, KIND_UNEXPECTED_CPL);
      end
      for (int j = 1; j < NUM_PORTS; j++)
      if (j != port && bus_in_range(j, bus)) begin
        if (!PEER_TO_PEER) return drop(result, REASON_ACCESS, KIND_ACCESS);
        result.port = j;
        result.peer = 1'b1;
        return result;
      end
      if (!bus_in_range(0, bus)) begin
        result.port = 0;
        return result;
      end
      return drop(result, REASON_UNEXPECTED_CPL, KIND_UNEXPECTED_CPL);
    end

    // Messages
    if (tlp.is_msg()) begin
      case (tlp.msg_routing())
        MSG_TO_RC, MSG_GATHER: begin
          if (port == 0) return unsupported(result, tlp);
          if (tlp.msg_code inside {MSG_ERR_COR, MSG_ERR_NONFATAL, MSG_ERR_FATAL}) begin
            if (tlp.msg_code != MSG_ERR_COR) regs[port].set(REG_SECONDARY_STATUS, 30, 1, 1);
            if (tlp.msg_routing() == MSG_TO_RC && !bridge_serr(port))
              return drop(result, REASON_ERROR_MSG, -1);
          end
          result.port = 0;
          return result;
        end
        MSG_BY_ADDR: return route_memory(port, tlp, result);
        MSG_BY_ID: begin
          int bus = tlp.address[63:56];
          if (port == 0) begin
            for (int k = 1; k < NUM_PORTS; k++)
            if (bus_in_range(k, bus)) begin
              result.port = k;
              return result;
            end
            if (bus == secondary_bus(0) || tlp.address[63:48] == bridge_id(0))
              return local_message(result, tlp, port);
            return unsupported(result, tlp);
          end
          if (bus == secondary_bus(0)) return local_message(result, tlp, port);
          for (int j = 1; j < NUM_PORTS; j++)
          if (j != port && bus_in_range(j, bus)) return peer(port, j, tlp, result);
          if (!bus_in_range(0, bus)) begin
            result.port = 0;
            return result;
          end
          return unsupported(result, tlp);
        end
        MSG_BCAST: begin
          if (port != 0) return unsupported(result, tlp);
          result.kind = ROUTE_BROADCAST;
          return result;
        end
        default: return local_message(result, tlp, port);
      endcase
    end

    // Memory requests and AtomicOps
    return route_memory(port, tlp, result);
  endfunction

  function qps_route_result local_message(qps_route_result result, qps_tlp tlp, int port);
    if (tlp.msg_code == MSG_VENDOR_0) return unsupported(result, tlp);
    result.kind = ROUTE_CONSUME;

    // Queue INTx messages until every earlier posted TLP of the port has left upstream
    if (port != 0 && tlp.msg_routing() == MSG_LOCAL && tlp.msg_code >= MSG_ASSERT_INTA &&
        tlp.msg_code <= MSG_DEASSERT_INTA + 3) begin
      intx_message_t message;
      message.port = port;
      message.code = tlp.msg_code;
      message.before_seq = qps_expect::next_seq;
      intx_queue.push_back(message);
    end
    return result;
  endfunction

  function bit intx_blocked(intx_message_t message);
    foreach (sb.pending[i]) begin
      qps_expect item = sb.pending[i];
      if (item.source == message.port && item.seq < message.before_seq &&
          item.kind == CLASS_P && item.can_forward(0))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Forget the INTx messages a port received before a link-down or containment cleared its wires
  function void clear_port_wires(int port);
    int i = 0;
    port_wires[port] = 4'h0;
    while (i < intx_queue.size()) begin
      if (intx_queue[i].port == port) begin
        qps_cover::hit(COVER_INTX_OF_LOST_LINK);
        qps_report::debug($sformatf("model: port %0d INTx message %02h of the lost link ignored",
                                    port, intx_queue[i].code));
        intx_queue.delete(i);
      end else i++;
    end
  endfunction

  // Apply INTx messages at the head of their path; a closed port's messages are consumed
  function void step_intx();
    int i = 0;
    while (i < intx_queue.size()) begin
      intx_message_t message = intx_queue[i];
      if (intx_blocked(message)) begin
        i++;
        continue;
      end
      intx_queue.delete(i);
      if (port_open(message.port)) begin
        port_wires[message.port][message.code[1:0]] = (message.code < MSG_DEASSERT_INTA);
        update_interrupts();
      end
    end
  endfunction

  // Register states a TLP may be routed with. A TLP whose header arrives after a write's
  // header and no later than its completion's eop may see the register before or after that
  // write, and writes take effect one at a time in their order.
  function void candidate_states(qps_rx_item rx, ref qps_bridge_regs states[$][NUM_PORTS]);
    qps_bridge_regs state[NUM_PORTS];
    longint sop = (rx != null) ? rx.start_cycle : qps_report::cycle;
    while (snapshots.size() > 0 && snapshots[0].done_cycle + SNAPSHOT_CYCLES < qps_report::cycle)
      void'(snapshots.pop_front());
    foreach (snapshots[i]) if (snapshots[i].done_cycle > sop) states.push_back(snapshots[i].regs);
    state = regs;
    states.push_back(state);
    foreach (writes[seq]) begin
      if (writes[seq].header_cycle > sop) break;
      foreach (state[p]) state[p] = state[p].copy();
      state[writes[seq].bridge].write(writes[seq].offset, writes[seq].data, writes[seq].be);
      states.push_back(state);
    end
  endfunction

  // Source validation, then routing, with the registers in force
  function qps_route_result decide(int port, qps_tlp tlp);
    if (port != 0 && regs[port].get(REG_ACC_CTL, 0, 1)) begin
      int bus = tlp.is_cpl() ? tlp.completer_id[15:8] : tlp.requester_id[15:8];
      if (!bus_in_range(port, bus)) begin
        qps_route_result result = new();
        result.out = tlp;
        result.answer_bridge = port;
        result.error_kind = KIND_ACCESS;
        if (tlp.tlp_class() == CLASS_NP) begin
          result.kind = ROUTE_CA;
          return result;
        end
        return drop(result, REASON_ACCESS, KIND_ACCESS);
      end
    end
    return route(port, tlp);
  endfunction

  function bit same_decision(qps_route_result a, qps_route_result b);
    if (a.kind != b.kind) return 1'b0;
    case (a.kind)
      ROUTE_FORWARD: return a.port == b.port && a.out.to_bytes() == b.out.to_bytes();
      ROUTE_UR: return a.answer_bridge == b.answer_bridge;
      ROUTE_DROP: return a.reason == b.reason && a.error_kind == b.error_kind;
      default: return 1'b1;
    endcase
  endfunction

  // Every distinct decision over the candidate register states, the one in force first
  function void decisions(int port, qps_tlp tlp, qps_rx_item rx, ref qps_route_result found[$]);
    qps_bridge_regs states[$][NUM_PORTS];
    qps_bridge_regs saved[NUM_PORTS];
    found.push_back(decide(port, tlp));
    if (tlp.is_msg() || tlp.is_cfg()) return;
    candidate_states(rx, states);
    if (states.size() < 2) return;
    saved = regs;
    foreach (states[i]) begin
      qps_route_result result;
      bit known = 1'b0;
      regs = states[i];
      result = decide(port, tlp);
      foreach (found[j]) if (same_decision(found[j], result)) known = 1'b1;
      if (!known) found.push_back(result);
    end
    regs = saved;
  endfunction

  // A TLP that a write in flight leaves with several outcomes gets each as an alternative. The
  // error kind, status bits and record of an alternative count only when it is met, and the
  // error status of the bridge is not compared until then.
  function void open_outcome(qps_expect item, int port, qps_tlp tlp, qps_route_result found[$]);
    bit forwards = 1'b0;
    foreach (found[i]) if (found[i].kind == ROUTE_FORWARD) forwards = 1'b1;
    item.barrier_free = 1'b0;
    if (!forwards) begin
      item.source  = SOURCE_SWITCH;
      item.ordered = 1'b0;
    end
    open_bridge[item.seq] = port;
    open_errors[port]++;
    foreach (found[i]) begin
      qps_route_result result = found[i];
      int first_alt = item.alts.size();
      int kind = -1;
      bit abort = 1'b0;
      case (result.kind)
        ROUTE_FORWARD: begin
          set_ido(item, port, result.out);
          toward_port(item, port, result.port, result.out, tlp);
        end
        ROUTE_UR, ROUTE_CA: begin
          bit [2:0] status = (result.kind == ROUTE_UR) ? CPL_UR : CPL_CA;
          int completer = (result.kind == ROUTE_UR) ? result.answer_bridge : port;
          qps_tlp cpl = answer_for(tlp, status, bridge_id(completer));
          if (tlp.ftype == TYPE_MEM_LOCKED) cpl.ftype = TYPE_CPL_LOCKED;
          if (!forwards) item.set_order(cpl);
          add_answer(item, port, cpl);
          kind = (result.kind == ROUTE_UR) ? KIND_UNSUPPORTED : KIND_ACCESS;
          abort = (result.kind == ROUTE_CA);
        end
        default: begin
          qps_outcome drop = drop_at(port, result.reason, tlp);
          drop.earliest = qps_report::cycle - 4;
          drop.latest = qps_report::cycle + RECORD_LATENCY;
          item.add(drop);
          kind = result.error_kind;
        end
      endcase
      for (int a = first_alt; a < item.alts.size(); a++) begin
        open_kind[item.seq][a] = kind;
        open_abort[item.seq][a] = abort;
      end
    end
    qps_report::debug($sformatf("model: a configuration write in flight leaves %0d outcomes for %s",
                                found.size(), tlp.sprint()));
  endfunction

  // Apply the error side effects of the alternative that was met
  function void close_open_outcome(qps_expect item, int alternative);
    int bridge;
    if (!open_bridge.exists(item.seq)) return;
    bridge = open_bridge[item.seq];
    if (open_kind[item.seq].exists(alternative) && open_kind[item.seq][alternative] >= 0)
      set_error(bridge, open_kind[item.seq][alternative], 1'b1);
    if (open_abort[item.seq].exists(alternative) && open_abort[item.seq][alternative])
      regs[bridge].set(REG_SECONDARY_STATUS, 27, 1, 1);
    open_kind.delete(item.seq);
    open_abort.delete(item.seq);
    open_bridge.delete(item.seq);
    if (open_errors[bridge] > 0) open_errors[bridge]--;
  endfunction

  function qps_route_result route_memory(int port, qps_tlp tlp, qps_route_result result);
    bit [63:0] address = tlp.address;
    if (port == 0) begin
      if (!memory_enable(0) || !claims(0, address)) return unsupported(result, tlp);
      for (int k = 1; k < NUM_PORTS; k++)
      if (claims(k, address) && memory_enable(k)) begin
        result.port = k;
        return result;
      end
      return unsupported(result, tlp);
    end
    if (claims(port, address) || !bus_master(port)) return unsupported(result, tlp);
    for (int j = 1; j < NUM_PORTS; j++)
    if (j != port && claims(j, address) && memory_enable(j)) return peer(port, j, tlp, result);
    if (claims(0, address) || !bus_master(0)) return unsupported(result, tlp);
    result.port = 0;
    return result;
  endfunction

  // Peer request or ID-routed peer message under access control
  function qps_route_result peer(int port, int target, qps_tlp tlp, qps_route_result result);
    if (regs[port].get(REG_ACC_CTL, 1, 1)) begin
      if (!bus_master(0)) return unsupported(result, tlp);
      result.port = 0;
      return result;
    end
    if (regs[port].get(REG_EGR_CTL_VEC, target, 1)) begin
      result.error_kind = KIND_ACCESS;
      if (tlp.tlp_class() == CLASS_NP) begin
        result.kind = ROUTE_CA;
        return result;
      end
      return drop(result, REASON_ACCESS, KIND_ACCESS);
    end
    result.port = target;
    result.peer = 1'b1;
    return result;
  endfunction

  function qps_route_result unsupported(qps_route_result result, qps_tlp tlp);
    result.error_kind = KIND_UNSUPPORTED;
    if (tlp.tlp_class() == CLASS_NP) begin
      result.kind = ROUTE_UR;
      return result;
    end
    return drop(result, REASON_UNSUPPORTED, KIND_UNSUPPORTED);
  endfunction

  function qps_route_result drop(qps_route_result result, int reason, int kind);
    result.kind = ROUTE_DROP;
    result.reason = reason;
    result.error_kind = kind;
    return result;
  endfunction

  // Answer a request through the completion path of its port
  function void add_answer(qps_expect item, int port, qps_tlp cpl);
    if (port_closed_for(port)) item.add(drop_at(port, REASON_PORT_CLOSED, cpl));
    else item.add(answer_at(port, cpl));
  endfunction

  // Outcome of a TLP toward a port that is closed or closes
  function void add_closed_outcome(qps_expect item, int source, int target, qps_tlp tlp);
    qps_cover::closed_outcome(this, source, target, tlp);
    if (item.ingress == null) begin
      item.add(drop_at(target, REASON_PORT_CLOSED, tlp));
      return;
    end
    if (tlp.tlp_class() == CLASS_NP) begin
      bit [2:0] status = (contained[target] && regs[target].get(
          REG_CTN_CTL, 9, 1
      )) ? CPL_CA : CPL_UR;
      qps_tlp cpl = answer_for(tlp, status, bridge_id(target));
      if (tlp.ftype == TYPE_MEM_LOCKED) cpl.ftype = TYPE_CPL_LOCKED;
      add_answer(item, source, cpl);
      if (status == CPL_CA) item.alts[item.alts.size()-1].abort_bridge = target;
    end else begin
      item.add(drop_at(target, REASON_PORT_CLOSED, tlp));
    end
  endfunction

  // Port history, kept for the length of a queue window
  function void note_port(int port, bit open, longint cycle);
    port_change_t change;
    if (port == 0 || recorded_open[port] == open) return;
    recorded_open[port] = open;
    change.cycle = cycle;
    change.open = open;
    port_changes[port].push_back(change);
    while (port_changes[port].size() > 1 &&
           port_changes[port][1].cycle + 2 * QUEUE_LATEST < qps_report::cycle)
      void'(port_changes[port].pop_front());
  endfunction

  // The port was in the given state in some cycle of the window. From now on the state is the
  // present one, and later changes reach the watched TLPs as they happen.
  function bit state_in_window(int port, longint from, longint to, bit open);
    bit state = recorded_open[port];
    longint start = from;
    if (port_changes[port].size() > 0) state = !port_changes[port][0].open;
    foreach (port_changes[port][i]) begin
      if (port_changes[port][i].cycle > to) break;
      if (port_changes[port][i].cycle > start && state == open) return 1'b1;
      state = port_changes[port][i].open;
      if (port_changes[port][i].cycle > start) start = port_changes[port][i].cycle;
    end
    return state == open;
  endfunction

  // Status a stale request gets, as the port could have given it in the window
  function void stale_status(int port, longint from, longint to, output bit ca, output bit ur);
    bit ca_now = contained[port] && regs[port].get(REG_CTN_CTL, 9, 1);
    ca = ca_now || (ca_until[port] >= from);
    ur = !ca_now || (release_header[port] >= 0 && release_header[port] <= to);
  endfunction

  // Stale outcome: dropped as PORT_CLOSED, or answered with the status recorded when queued
  function void add_stale_outcome(qps_expect item, int source, int target, qps_tlp tlp,
                                  longint from, longint to);
    bit ca;
    bit ur;
    if (item.ingress == null || tlp.tlp_class() != CLASS_NP) begin
      item.add(drop_at(target, REASON_PORT_CLOSED, tlp));
      item.alts[item.alts.size()-1].stale = 1'b1;
      return;
    end
    stale_status(target, from, to, ca, ur);
    if (ca) add_stale_answer(item, source, target, tlp, CPL_CA);
    if (ur) add_stale_answer(item, source, target, tlp, CPL_UR);
  endfunction

  function void add_stale_answer(qps_expect item, int source, int target, qps_tlp tlp,
                                 bit [2:0] status);
    qps_tlp cpl = answer_for(tlp, status, bridge_id(target));
    if (tlp.ftype == TYPE_MEM_LOCKED) cpl.ftype = TYPE_CPL_LOCKED;
    add_answer(item, source, cpl);
    item.alts[item.alts.size()-1].stale = 1'b1;
    if (status == CPL_CA) item.alts[item.alts.size()-1].abort_bridge = target;
    qps_cover::stale_answer(status);
  endfunction

  // A TLP toward a port is fresh or stale by the port state while its token is queued
  function void toward_port(qps_expect item, int source, int target, qps_tlp out, qps_tlp tlp);
    qps_queue_watch watch;
    bit fresh;
    bit stale;
    if (target == 0 || item.rx == null) begin
      if (port_closed_for(target)) add_closed_outcome(item, source, target, tlp);
      else item.add(forward_to(target, out));
      return;
    end
    watch = new();
    watch.item = item;
    watch.out = out;
    watch.source = source;
    watch.port = target;
    watch.from = item.rx.start_cycle + QUEUE_EARLIEST - QUEUE_MARGIN;
    watch.to = item.rx.start_cycle + QUEUE_LATEST + QUEUE_MARGIN;
    fresh = state_in_window(target, watch.from, watch.to, 1'b1);
    stale = state_in_window(target, watch.from, watch.to, 1'b0);
    if (fresh) item.add(forward_to(target, out));
    if (stale) add_stale_outcome(item, source, target, tlp, watch.from, watch.to);
    if (fresh && stale) qps_cover::hit(COVER_QUEUE_WINDOW_EITHER);
    if (stale) qps_cover::closed_outcome(this, source, target, tlp);
    if (watch.to >= qps_report::cycle) queue_watch.push_back(watch);
    qps_report::debug($sformatf("model: port %0d %s%s%s for %s", target, fresh ? "fresh" : "",
                                (fresh && stale) ? " or " : "", stale ? "stale" : "", tlp.sprint()));
  endfunction

  function void forget_watches();
    while (queue_watch.size() > 0 && queue_watch[0].to < qps_report::cycle - 2 * QUEUE_LATEST)
      void'(queue_watch.pop_front());
  endfunction

  // A port that opens inside a window makes that TLP possibly fresh. Whatever the old link
  // still had toward the port can no longer reach the new one.
  function void port_opens(int port);
    note_port(port, 1'b1, qps_report::cycle);
    foreach (sb.pending[i])
    foreach (sb.pending[i].alts[a])
    if (sb.pending[i].alts[a].kind == OUT_FORWARD && sb.pending[i].alts[a].port == port)
      sb.pending[i].alts[a].retired = 1'b1;
    forget_watches();
    foreach (queue_watch[i]) begin
      qps_queue_watch watch = queue_watch[i];
      if (watch.port != port || watch.to < qps_report::cycle || watch.item.met ||
          watch.item.resolved)
        continue;
      watch.item.add(forward_to(port, watch.out));
      qps_cover::hit(COVER_QUEUE_WINDOW_EITHER);
      qps_report::debug($sformatf("model: port %0d opens in the queue window of %s", port,
                                  watch.out.sprint()));
    end
  endfunction

  // A release write in flight makes UR possible for stale requests whose window is still open
  function void release_starts(int port);
    release_header[port] = qps_report::cycle;
    forget_watches();
    foreach (queue_watch[i]) begin
      qps_queue_watch watch = queue_watch[i];
      bit has_ca = 1'b0;
      bit has_ur = 1'b0;
      if (watch.port != port || watch.to < qps_report::cycle || watch.item.met ||
          watch.item.resolved || watch.item.ingress == null)
        continue;
      foreach (watch.item.alts[a])
      if (watch.item.alts[a].stale && watch.item.alts[a].kind == OUT_ANSWER) begin
        if (watch.item.alts[a].tlp.status == CPL_CA) has_ca = 1'b1;
        if (watch.item.alts[a].tlp.status == CPL_UR) has_ur = 1'b1;
      end
      if (has_ca && !has_ur)
        add_stale_answer(watch.item, watch.source, port, watch.item.ingress, CPL_UR);
    end
  endfunction

  // Predict the outcome of one received TLP
  function void ingress(int port, qps_rx_item rx);
    int width_bytes = env.dll[port].width_bytes;
    byte_q_t frame = rx.received_bytes(width_bytes);
    qps_tlp tlp = qps_tlp::from_bytes(frame);
    qps_expect item;
    int frame_dwords = rx.field_chosen() ? rx.received_dwords(width_bytes) : frame.size() / 4;
    bit field_bad = rx.field_chosen() && (rx.eop_field == 0 || rx.eop_field > width_bytes / 4);
    int reason;
    qps_route_result result;
    qps_route_result found[$];

    // A TLP that meets the hot reset may be discarded, with or without its record
    if (rx.end_cycle >= upstream_down_cycle - 2 && rx.end_cycle <= upstream_down_cycle + 4) begin
      log_inexact[port] = 1'b1;
      return;
    end
    // A drive whose link stays up can send while dn_fc_valid is low, and the switch does not
    // take such a TLP. The model sees fc_valid one cycle after the switch drives it, and the
    // switch sees a sop one cycle after the port model drives it, so a sop within a cycle or
    // two of the edge may have been taken and dropped as CONTAINED, and its record may count.
    if (port != 0 && fc_low_since[port] >= 0 && rx.start_cycle >= fc_low_since[port] - 2) begin
      if (rx.start_cycle <= fc_low_since[port] + 1 && trigger_cycle[port] >= 0 &&
          rx.start_cycle > trigger_cycle[port]) begin
        extra_records[port][REASON_CONTAINED]++;
        log_exact[port] = 1'b0;
      end
      qps_report::debug($sformatf("model: port %0d ignores %s sent while fc_valid was low", port,
                                  tlp.sprint()));
      return;
    end
    item = new(port, tlp);
    item.rx = rx;

    // Contained at sop
    if (port != 0 && trigger_cycle[port] >= 0 && rx.start_cycle > trigger_cycle[port]) begin
      finish_drop(item, port, REASON_CONTAINED, -1, tlp);
      return;
    end

    // Truncated by the gap limit
    if (rx.truncated) begin
      finish_drop(item, port, REASON_TRUNCATED, KIND_MALFORMED, tlp);
      trigger(port, TRIGGER_MALFORMED, rx.truncate_cycle);
      return;
    end

    // Malformed and overflow, framing first
    reason = (rx.cut || field_bad) ? REASON_MALFORMED : malformed_check(port, tlp, frame_dwords);
    if (reason < 0 && rx.over_credit) reason = REASON_OVERFLOW;
    if (reason < 0) reason = malformed_after_credits(port, tlp, frame_dwords);
    if (reason == REASON_MALFORMED && !rx.cut && !field_bad)
      qps_cover::malformed(tlp, frame_dwords, max_payload(port),
                           malformed_check(port, tlp, frame_dwords) >= 0);
    if (reason == REASON_OVERFLOW) begin
      finish_drop(item, port, REASON_OVERFLOW, KIND_OVERFLOW, tlp);
      trigger(port, TRIGGER_OVERFLOW, rx.end_cycle);
      return;
    end
    if (reason == REASON_MALFORMED) begin
      finish_drop(item, port, REASON_MALFORMED, KIND_MALFORMED, tlp);
      trigger(port, TRIGGER_MALFORMED, rx.end_cycle);
      return;
    end

    // Contained in flight. The TLP that a cutting sop starts in the trigger cycle is open at T.
    if (port != 0 && trigger_cycle[port] >= 0 && rx.start_cycle <= trigger_cycle[port] &&
        rx.end_cycle >= trigger_cycle[port]) begin
      finish_drop(item, port, REASON_CONTAINED, -1, tlp);
      return;
    end

    // Poisoned TLPs
    if (poisoned(tlp)) begin
      set_error(port, KIND_POISONED);
      if (port == 0) regs[0].set(REG_COMMAND, 31, 1, 1);
      else regs[port].set(REG_SECONDARY_STATUS, 31, 1, 1);
      if (port != 0 && tlp.is_mem_write() && ctn_control(port, 1) && ctn_control(port, 8)) begin
        finish_drop(item, port, REASON_POISONED, -1, tlp);
        trigger(port, TRIGGER_POISON, rx.end_cycle);
        return;
      end
    end

    // Source validation and routing, with every outcome a write in flight allows
    decisions(port, tlp, rx, found);
    if (found.size() > 1) begin
      open_outcome(item, port, tlp, found);
      finish(item, tlp, port);
      return;
    end
    result = found[0];
    case (result.kind)
      ROUTE_DROP: begin
        if (result.error_kind >= 0) set_error(port, result.error_kind);
        finish_drop(item, port, result.reason, -1, tlp);
        return;
      end
      ROUTE_UR: begin
        set_error(port, KIND_UNSUPPORTED);
        answer(item, port, tlp, CPL_UR, bridge_id(result.answer_bridge));
      end
      ROUTE_CA: begin
        set_error(port, KIND_ACCESS);
        answer(item, port, tlp, CPL_CA, bridge_id(port));
        regs[port].set(REG_SECONDARY_STATUS, 27, 1, 1);
      end
      ROUTE_CONSUME: begin
        item.add(nothing());
        finish(item, tlp, port, 1'b0);
        return;
      end
      ROUTE_LOCAL_CFG: local_config(item, port, tlp, result.port);
      ROUTE_BROADCAST: begin
        broadcast(item, port, tlp, rx);
        return;
      end
      default: begin
        item.barrier_free = 1'b0;
        set_ido(item, port, result.out);
        toward_port(item, port, result.port, result.out, tlp);
      end
    endcase
    finish(item, tlp, port);
  endfunction

  // IDO exception depends on the enables of the ingress bridge
  function void set_ido(qps_expect item, int port, qps_tlp tlp);
    bit enable = tlp.is_cpl() ? regs[port].get(
        REG_DEVICE_CONTROL_2, 9, 1
    ) : regs[port].get(
        REG_DEVICE_CONTROL_2, 8, 1
    );
    item.id_based = tlp.ido && enable;
  endfunction

  function void answer(qps_expect item, int port, qps_tlp tlp, bit [2:0] status,
                       bit [15:0] completer);
    qps_tlp cpl = answer_for(tlp, status, completer);
    if (tlp.ftype == TYPE_MEM_LOCKED) cpl.ftype = TYPE_CPL_LOCKED;
    if (item.source != SOURCE_CONFIG) begin
      item.source  = SOURCE_SWITCH;
      item.ordered = 1'b0;
    end
    item.set_order(cpl);
    add_answer(item, port, cpl);
  endfunction

  // Local configuration access, applied when its completion leaves
  function void local_config(qps_expect item, int port, qps_tlp tlp, int bridge);
    int offset = 4 * tlp.register_number;
    qps_tlp cpl;
    bit [15:0] completer = tlp.dest_id;
    item.source  = SOURCE_CONFIG;
    item.ordered = 1'b1;
    if (poisoned(tlp)) begin
      set_error(port, KIND_UNSUPPORTED);
      answer(item, port, tlp, CPL_UR, completer);
      return;
    end
    if (tlp.has_data()) begin
      qps_cfg_write write = new();
      write.bridge = bridge;
      write.offset = offset;
      write.data = {tlp.payload[3], tlp.payload[2], tlp.payload[1], tlp.payload[0]};
      write.be = tlp.first_be;
      write.bus = tlp.dest_id[15:8];
      write.header_cycle = (item.rx != null) ? item.rx.start_cycle : qps_report::cycle;
      writes[item.seq] = write;
      if (offset == REG_CTN_STS && write.be[0] && write.data[0] && contained[bridge]) begin
        releasing[bridge] = 1'b1;
        release_starts(bridge);
      end
      update_interrupts();
      cpl = new_completion(tlp, completer, CPL_SC, 4, 7'h0, 0);
      item.set_order(cpl);
      item.barrier_free = 1'b1;
      item.add(answer_at(port, cpl));
    end else begin
      bit [31:0] value = read_register(bridge, offset);
      bit [31:0] known = known_bits(bridge, offset);
      qps_outcome outcome;
      int below;
      int above;
      cpl = new_completion(tlp, completer, CPL_SC, 4, 7'h0, 1);
      for (int b = 0; b < 4; b++) cpl.payload.push_back(value[8*b+:8]);
      item.set_order(cpl);
      outcome = answer_at(port, cpl);
      for (int b = 0; b < 4; b++)
      if (known[8*b+:8] != 8'hff) outcome.ignore_payload_bits(b, ~known[8*b+:8]);
      item.add(outcome);

      // Accept every count a hot reset may have left
      count_spread(bridge, offset, below, above);
      for (longint other = longint'(value) - below; other <= longint'(value) + above; other++) begin
        qps_tlp other_cpl;
        bit [31:0] other_value = 32'(other);
        if (other == value || other < 0) continue;
        other_cpl = cpl.copy();
        for (int b = 0; b < 4; b++) other_cpl.payload[b] = other_value[8*b+:8];
        outcome = answer_at(port, other_cpl);
        for (int b = 0; b < 4; b++)
        if (known[8*b+:8] != 8'hff) outcome.ignore_payload_bits(b, ~known[8*b+:8]);
        item.add(outcome);
      end
    end
  endfunction

  // Register value as a read would return it now
  function bit [31:0] read_register(int bridge, int offset);
    bit [31:0] value = regs[bridge].read(offset);
    if (offset >= REG_REASON_COUNT0 && offset < REG_REASON_COUNT0 + 4 * NUM_REASONS)
      return sb.record_count(bridge, (offset - REG_REASON_COUNT0) / 4);
    if (offset == REG_LOG_CTL) return {value[31:3], 3'(log_fifo[bridge].size())};
    if (offset == REG_LOG_FULL_DROPS) return log_full_drops[bridge];
    if (offset == REG_LOG_INFO)
      return (log_fifo[bridge].size() == 0) ? 32'h0 :
          {21'h0, 3'(log_fifo[bridge][0].source), 4'(log_fifo[bridge][0].reason), 3'h0, 1'b1};
    if (offset >= REG_LOG_HDR0 && offset < REG_LOG_HDR0 + 16)
      return (log_fifo[bridge].size() == 0) ? 32'h0 :
          log_fifo[bridge][0].header[(offset-REG_LOG_HDR0)/4];
    return value;
  endfunction

  // Bits of a read the model can predict now
  function bit [31:0] known_bits(int bridge, int offset);
    bit [31:0] known = regs[bridge].known(offset);
    bit settled = (unsettled_records(bridge) == 0) && !log_inexact[bridge] &&
        qps_report::cycle >= floating_until[bridge];
    if (offset >= REG_LOG_CTL && offset < REG_LOG_CTL + 28 && (!settled || !log_exact[bridge]))
      known = 32'h0;
    if (offset == REG_LOG_CTL && (!settled || !log_exact[bridge])) known = 32'hffff_fff8;
    if (offset >= REG_REASON_COUNT0 && offset < REG_REASON_COUNT0 + 4 * NUM_REASONS && !settled)
      known = 32'h0;
    if (offset == REG_BUF_STATUS && bridge == 0 && !idle()) known = 32'h0;
    if (offset == REG_ERR_STS && (!settled || open_errors[bridge] > 0)) known = 32'h0;
    if (open_errors[bridge] > 0) begin
      if (offset == REG_DEVICE_CONTROL) known &= 32'hfff0_ffff;
      if (offset == REG_SECONDARY_STATUS) known &= ~(32'h1 << 27);
      if (offset == REG_COMMAND) known &= ~(32'h1 << 30);
    end
    if (offset == REG_CTN_STS) known &= 32'hffff_fdff;
    if (offset == REG_CTN_STS && stall_unsure[bridge]) known &= 32'hffff_ffc1;
    if (offset == REG_ERR_STS && stall_unsure[bridge]) known &= ~(32'h1 << KIND_STALL);
    return known;
  endfunction

  // Records that are still open at this log
  function int unsettled_records(int bridge);
    int count = 0;
    foreach (sb.pending[i])
    foreach (sb.pending[i].alts[a])
    if (sb.pending[i].alts[a].kind == OUT_DROP && sb.pending[i].alts[a].port == bridge) count++;
    return count;
  endfunction

  // The switch holds no line: nothing is expected, no TLP is on its way in or out, and no port
  // has closed lately. A register read is answered some cycles after it arrives, so TLPs queued
  // in the port models or the device models would still reach the switch before it.
  function bit idle();
    if (sb.pending.size() != 0 || !env.quiet()) return 1'b0;
    for (int p = 1; p < NUM_PORTS; p++)
    if (closed_since[p] >= 0 && qps_report::cycle - closed_since[p] < 300) return 1'b0;
    return 1'b1;
  endfunction

  // Broadcast to every open downstream port
  function void broadcast(qps_expect item, int port, qps_tlp tlp, qps_rx_item rx);
    bit any = 1'b0;
    for (int k = 1; k < NUM_PORTS; k++) begin
      if (!port_open(k)) continue;
      begin
        qps_expect copy_item = new(port, tlp);
        copy_item.rx = rx;
        copy_item.add(forward_to(k, tlp));
        sb.expect_item(copy_item);
        any = 1'b1;
      end
    end
    // A broadcast that no port takes is consumed, so it gets no record
    if (any && poisoned(tlp)) add_record(port, REASON_POISONED, port, tlp);
  endfunction

  // Expect the outcome. A poisoned TLP that the switch consumes gets no record.
  function void finish(qps_expect item, qps_tlp tlp, int port, bit logged = 1'b1);
    qps_cover::finished(item, tlp);
    if (logged && poisoned(tlp)) add_record(port, REASON_POISONED, port, tlp);
    sb.expect_item(item);
  endfunction

  // A drop decided at once
  function void finish_drop(qps_expect item, int port, int reason, int kind, qps_tlp tlp);
    if (kind >= 0) set_error(port, kind);
    add_record(port, reason, port, tlp);
    qps_report::debug($sformatf("model: port %0d drops %s reason %0d", port, tlp.sprint(), reason));
  endfunction

  // Containment trigger on a downstream port
  function void trigger(int port, int which, longint cycle);
    qps_cover::trigger(this, port, which, cycle);
    if (port == 0) return;
    if (!ctn_control(port, which)) return;

    // TRIGGER keeps the triggers of the containing cycle only
    if (contained[port]) begin
      if (trigger_cycle[port] == cycle) regs[port].set(REG_CTN_STS, 1 + which, 1, 1);
      return;
    end
    regs[port].set(REG_CTN_STS, 1 + which, 1, 1);
    contained[port] = 1'b1;
    close_reported[port] = 1'b0;
    trigger_cycle[port] = cycle;
    regs[port].set(REG_CTN_STS, 0, 1, 1);
    release_header[port] = -1;
    clear_port_wires(port);
    if (regs[port].get(REG_CTN_CTL, 9, 1)) ca_until[port] = -1;
    note_port(port, 1'b0, (which inside {TRIGGER_SURPRISE, TRIGGER_STALL}) ? cycle : cycle + 6);
    qps_report::info($sformatf("model: port %0d contained by trigger %0d at %0d", port, which, cycle
                     ));
    port_closes(port);
    update_interrupts(1'b1);
  endfunction

  // Pending TLPs toward a closing port may still leave or are taken back
  function void port_closes(int port);
    note_port(port, 1'b0, qps_report::cycle);
    if (closed_since[port] < 0) begin
      bound_low_seen[port] = -1;
      bound_ready[port] = -1;
      bound_void[port] = 1'b0;
      bound_shut[port] = 1'b0;
      bound_release[port] = -1;
      bound_reported[port] = 1'b0;
    end
    close_cycle[port] = qps_report::cycle;
    // A test that knows a stall trigger only by its latest cycle reports it ahead of time
    if (closed_since[port] < 0)
      closed_since[port] = (contained[port] && trigger_cycle[port] > qps_report::cycle) ?
          trigger_cycle[port] : qps_report::cycle;
    regs[port].set(REG_CTN_STS, 8, 1, 1);
    foreach (sb.pending[i]) begin
      qps_expect item = sb.pending[i];
      int count = item.alts.size();
      for (int a = 0; a < count; a++) begin
        qps_outcome alt = item.alts[a];
        if (alt.port != port || !(alt.kind inside {OUT_FORWARD, OUT_ANSWER}) || alt.retired)
          continue;
        if (alt.kind == OUT_ANSWER) item.add(drop_at(port, REASON_PORT_CLOSED, alt.tlp));
        else if (item.ingress != null && item.ingress.is_msg() &&
                 item.ingress.msg_routing() == MSG_BCAST)
          item.add(nothing());
        else add_closed_outcome(item, item.source, port, item.ingress);
      end
    end
  endfunction

  // Commit a configuration write when its completion has left, or log a drop settled at the end
  virtual function void met(qps_expect item, int alternative);
    qps_cfg_write write;
    qps_outcome   outcome = item.alts[alternative];
    close_open_outcome(item, alternative);
    if (outcome.kind == OUT_DROP) begin
      longint saved_earliest = record_earliest;
      longint saved_latest = record_latest;
      if (outcome.latest >= 0) begin
        record_earliest = outcome.earliest;
        record_latest = outcome.latest;
      end
      if (item.source >= 0) add_record(outcome.port, outcome.reason, item.source, item.ingress);
      else add_record(outcome.port, outcome.reason, 7, outcome.tlp);
      record_earliest = saved_earliest;
      record_latest = saved_latest;
      return;
    end

    // A CA for a closed port, sent toward the bridge's primary side
    if (outcome.kind == OUT_ANSWER && outcome.abort_bridge >= 0)
      regs[outcome.abort_bridge].set(REG_COMMAND, 27, 1, 1);
    if (!writes.exists(item.seq)) return;
    write = writes[item.seq];
    writes.delete(item.seq);
    apply_write(write);
  endfunction

  function void apply_write(qps_cfg_write write);
    int bridge = write.bridge;
    bit release_port = 1'b0;
    qps_reg_snapshot snapshot = new();
    snapshot.done_cycle = qps_report::cycle;
    foreach (regs[p]) snapshot.regs[p] = regs[p].copy();
    snapshots.push_back(snapshot);
    captured_bus[bridge] = write.bus;
    qps_cover::register_write(this, write);
    if (write.offset == REG_CTN_STS && write.be[0] && write.data[0] && contained[bridge])
      release_port = 1'b1;
    if (write.offset == REG_CTN_STS) releasing[bridge] = 1'b0;
    regs[bridge].write(write.offset, write.data, write.be);

    // Log FIFO actions
    if (write.offset == REG_LOG_CTL && write.be[1]) begin
      if (write.data[8] && log_fifo[bridge].size() > 0) begin
        void'(log_fifo[bridge].pop_front());
        log_exact[bridge] = log_exact[bridge] && log_records[bridge] <= 4;
      end
      if (write.data[9]) begin
        log_records[bridge] = log_fifo[bridge].size();
        log_full_drops[bridge] = 0;
        lost_full_drops[bridge] = 0;
        extra_full_drops[bridge] = 0;
        foreach (lost_records[bridge][reason]) begin
          lost_records[bridge][reason] = 0;
          extra_records[bridge][reason] = 0;
        end
        for (int reason = 0; reason < NUM_REASONS; reason++)
        if (sb.records.exists(bridge)) sb.records[bridge][reason] = 0;
      end
    end

    if (release_port) begin
      bound_release[bridge] = qps_report::cycle;
      if (regs[bridge].get(REG_CTN_CTL, 9, 1)) ca_until[bridge] = qps_report::cycle;
      contained[bridge] = 1'b0;
      trigger_cycle[bridge] = -1;
      regs[bridge].set(REG_CTN_STS, 1, 5, 0);
      qps_report::info($sformatf("model: port %0d released", bridge));
    end
    update_interrupts();
  endfunction

  // Link events from the port models
  function void link_changed(int port, bit up);
    if (port == 0) begin
      if (!up) begin
        link_up[0] = 1'b0;
        upstream_down();
      end else link_up[0] = 1'b1;
      return;
    end
    regs[port].set(REG_SLOT_CONTROL, 24, 1, 1);
    if (up) begin
      // The release write can reopen the port before its completion leaves
      if (contained[port] && releasing[port]) begin
        if (regs[port].get(REG_CTN_CTL, 9, 1)) ca_until[port] = qps_report::cycle;
        contained[port] = 1'b0;
        trigger_cycle[port] = -1;
        regs[port].set(REG_CTN_STS, 0, 6, 0);
        qps_report::info($sformatf("model: port %0d reopened", port));
      end
      link_up[port] = 1'b1;
      steady[port]  = 1'b1;
      if (port_open(port)) port_opens(port);
      regs[port].set(REG_CTN_STS, 8, 1, 0);
      update_interrupts(1'b1);
      return;
    end
    link_up[port] = 1'b0;
    clear_port_wires(port);
    note_port(port, 1'b0, qps_report::cycle);
    if (env.dll[port].vif.cb.link_disable === 1'b1 || env.dll[port].vif.cb.hot_reset === 1'b1 ||
        env.dll[port].vif.cb.fc_valid !== 1'b1)
      steady[port] = 1'b0;
    if (steady[port] && fc_valid[port]) begin
      set_error(port, KIND_SURPRISE_DOWN);
      trigger(port, TRIGGER_SURPRISE, qps_report::cycle);
    end
    steady[port] = 1'b0;
    port_closes(port);
    update_interrupts(1'b1);
  endfunction

  // Upstream link-down resets the switch and discards what it holds
  // A TLP can still complete in the cycle the link falls, so the discard waits a few cycles
  function void upstream_down();
    qps_cover::upstream_down(sb);
    qps_report::info("model: upstream link down, hot reset");
    hot_reset_records();
    hot_reset();
    foreach (sb.pending[i]) sb.pending[i].add(nothing());
    discard_cycle = qps_report::cycle + 4;
    upstream_down_cycle = qps_report::cycle;
  endfunction

  // A TLP cut off by its link is nullified, unless the gap limit ended it first
  function void ingress_aborted(int port, qps_rx_item rx);
    if (rx.truncated && rx.truncate_cycle <= rx.end_cycle) begin
      qps_tlp tlp = qps_tlp::from_bytes(rx.tlp.to_bytes());
      qps_expect item = new(port, tlp);
      if (port != 0 && trigger_cycle[port] >= 0 && rx.start_cycle > trigger_cycle[port]) begin
        finish_drop(item, port, REASON_CONTAINED, -1, tlp);
        return;
      end
      finish_drop(item, port, REASON_TRUNCATED, KIND_MALFORMED, tlp);
      trigger(port, TRIGGER_MALFORMED, rx.truncate_cycle);
    end
  endfunction

  // Track the outputs that make a link-down a surprise, and the link status fields
  function void step();
    if (discard_cycle > 0 && qps_report::cycle >= discard_cycle) begin
      sb.discard_all(1'b0);
      discard_cycle = 0;
    end
    step_intx();
    for (int p = 0; p < NUM_PORTS; p++) begin
      virtual qps_port_if vif = env.dll[p].vif;
      bit valid_now = (vif.cb.fc_valid === 1'b1);
      if (p != 0) begin
        bit disable_now = (vif.cb.link_disable === 1'b1);
        bit reset_now = (vif.cb.hot_reset === 1'b1);

        // A contained port sends nothing and holds its link off from T + 16
        if (contained[p] && !releasing[p] && trigger_cycle[p] >= 0 &&
            qps_report::cycle > trigger_cycle[p] + 18) begin
          if (env.dll[p].tx.accepted_now && !close_reported[p]) begin
            close_reported[p] = 1'b1;
            qps_report::error($sformatf(
                              "port %0d: transmit beat accepted %0d cycles after containment",
                              p,
                              qps_report::cycle - trigger_cycle[p]
                              ));
          end
          if ((!disable_now || valid_now) && !close_reported[p]) begin
            close_reported[p] = 1'b1;
            qps_report::error($sformatf(
                              "port %0d: link_disable %0d fc_valid %0d %0d cycles after containment",
                              p,
                              disable_now,
                              valid_now,
                              qps_report::cycle - trigger_cycle[p]
                              ));
          end
        end
        // Link Disable and Secondary Bus Reset are seen on dn_link_disable and dn_hot_reset.
        // The model's copies of those bits change only when the write's completion leaves, which
        // can be after the new link is up, so they must not end a steady link.
        if (!valid_now || disable_now || reset_now) steady[p] = 1'b0;
        if (fc_valid[p] && !valid_now) port_closes(p);
        if (!port_open(p)) env.dll[p].tx.closed_seen = 1'b1;
        regs[p].set(REG_LINK_CONTROL, 29, 1, env.dll[p].link_up);
        regs[p].set(REG_SLOT_CONTROL, 22, 1, env.dll[p].link_up);
        regs[p].set(REG_CTN_STS, 8, 1, !(env.dll[p].link_up && valid_now && !contained[p]));
        check_reopen(p, valid_now, disable_now, reset_now);
      end
      if (fc_valid[p] && !valid_now) fc_low_since[p] = qps_report::cycle;
      if (valid_now) fc_low_since[p] = -1;
      fc_valid[p] = valid_now;
      if (p != 0 && port_open(p) != recorded_open[p]) begin
        if (port_open(p)) port_opens(p);
        else note_port(p, 1'b0, qps_report::cycle);
      end
      if (p != 0 && port_open(p)) closed_since[p] = -1;
      regs[p].set(REG_LINK_CONTROL, 16, 4, vif.link_speed);
      regs[p].set(REG_LINK_CONTROL, 20, 6, vif.link_width);
    end
    settle_closed_drops();
  endfunction

  // A configuration write in flight that can keep the link of a port off
  function bit link_write_pending(int port);
    foreach (writes[seq])
    if ((writes[seq].bridge == port && writes[seq].offset inside {REG_LINK_CONTROL, REG_BRIDGE_CONTROL}) ||
        (writes[seq].bridge == 0 && writes[seq].offset == REG_BRIDGE_CONTROL))
      return 1'b1;
    return 1'b0;
  endfunction

  // A TLP received on the port, or a fresh one toward it, can still show an outcome. One that
  // may have been dropped without a visible trace holds the model until the end of the test,
  // which only delays the start of the bound.
  function bit port_holding(int port);
    foreach (sb.pending[i]) begin
      qps_expect item = sb.pending[i];
      if (item.can_forward(port)) return 1'b1;
      if (item.source != port) continue;
      foreach (item.alts[a])
      if (item.alts[a].kind inside {OUT_FORWARD, OUT_ANSWER} && !item.alts[a].retired) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Reopen bound. The model sees the release when its completion leaves and an outcome when it
  // shows at a port, both no earlier than the switch, so the bound is counted from a cycle at or
  // after the one the specification names. A reopen before the completion of the release write
  // has left is not judged, because the write takes effect at an unknown cycle before that.
  function void check_reopen(int port, bit valid_now, bit disable_now, bit reset_now);
    bit held_off;
    longint start;
    if (closed_since[port] < 0 || bound_void[port]) return;

    // A hot reset or Secondary Bus Reset restarts the link by other rules
    if (reset_now || !link_up[0]) begin
      bound_void[port] = 1'b1;
      return;
    end
    if (!valid_now || disable_now) bound_shut[port] = 1'b1;
    if (!env.dll[port].link_up && env.dll[port].vif.fc_limit_valid !== 1'b1 &&
        bound_low_seen[port] < 0)
      bound_low_seen[port] = qps_report::cycle;
    start = (bound_ready[port] > bound_release[port]) ? bound_ready[port] : bound_release[port];

    // Count the reopen
    if (bound_shut[port] && valid_now && !disable_now) begin
      reopen_count[port]++;
      if (contained[port]) begin
        last_reopen_delay[port] = REOPEN_BEFORE_RELEASE;
        reopens_before_release++;
      end else if (bound_ready[port] >= 0) begin
        longint delay = qps_report::cycle - start;
        last_reopen_delay[port] = delay;
        reopens_checked++;
        if (delay > reopen_worst) reopen_worst = delay;
        qps_cover::hit(COVER_REOPEN_BOUND_CHECKED);
        qps_report::debug($sformatf("model: port %0d reopened %0d cycles after the last event",
                                    port, delay));
      end else begin
        last_reopen_delay[port] = -1;
        reopens_early++;
      end
      bound_void[port] = 1'b1;
      return;
    end

    // Start the bound once every event other than the release has happened
    held_off = regs[port].get(REG_LINK_CONTROL, 4, 1) ||
        regs[port].get(REG_BRIDGE_CONTROL, 22, 1) || regs[0].get(REG_BRIDGE_CONTROL, 22, 1) ||
        link_write_pending(port);
    if (bound_low_seen[port] < 0 || held_off || port_holding(port)) begin
      bound_ready[port] = -1;
      return;
    end
    if (bound_ready[port] < 0) bound_ready[port] = qps_report::cycle;
    if (contained[port]) return;
    start = (bound_ready[port] > bound_release[port]) ? bound_ready[port] : bound_release[port];
    if (qps_report::cycle > start + REOPEN_BOUND + REOPEN_MARGIN && !bound_reported[port]) begin
      bound_reported[port] = 1'b1;
      qps_report::error($sformatf(
                        "port %0d: link_disable %0d fc_valid %0d %0d cycles after the last event the reopen waits for",
                        port, disable_now, valid_now, qps_report::cycle - start));
    end
  endfunction

  // Reopen bound figures of the run
  function void report_reopens(string name);
    $display("MEASURED %s: reopen bound checked on %0d reopens, latest %0d cycles after the last event (target at most %0d), %0d before the release write's completion left, %0d before the model saw every other event",
             name, reopens_checked, reopen_worst, REOPEN_BOUND, reopens_before_release, reopens_early);
  endfunction

  // Alternative of a TLP that can only be dropped as PORT_CLOSED now, or -1. A delivery at a
  // closed port is impossible from 16 cycles after the close, so 24 cycles are allowed.
  function int doomed_drop(qps_expect item);
    int drop = -1;
    if (item.rx != null && qps_report::cycle <= item.rx.start_cycle + QUEUE_LATEST + QUEUE_MARGIN)
      return -1;
    foreach (item.alts[a]) begin
      qps_outcome alt = item.alts[a];
      if (alt.retired) continue;
      if (alt.kind == OUT_NONE) return -1;
      if (alt.kind == OUT_DROP) begin
        if (alt.reason != REASON_PORT_CLOSED || alt.port == 0 ||
            (closed_since[alt.port] < 0 && !alt.stale))
          return -1;
        if (drop < 0) drop = a;
        continue;
      end
      if (alt.port == 0 || closed_since[alt.port] < 0 ||
          qps_report::cycle < closed_since[alt.port] + 24)
        return -1;
    end
    return drop;
  endfunction

  // Settle drops toward closed ports while the test runs, so that their records take their
  // place in the log FIFO. The switch writes such a record from the close (or the TLP's arrival)
  // up to the 256-cycle bound, so the record's time is that window.
  function void settle_closed_drops();
    qps_expect doomed[$];
    int alts[$];
    foreach (sb.pending[i]) begin
      int a = doomed_drop(sb.pending[i]);
      if (a < 0) continue;
      doomed.push_back(sb.pending[i]);
      alts.push_back(a);
    end
    foreach (doomed[i]) begin
      int port = doomed[i].alts[alts[i]].port;
      record_earliest = ((doomed[i].cycle > closed_since[port]) ? doomed[i].cycle :
                         closed_since[port]) - 4;
      record_latest = record_earliest + 264;
      sb.settle(doomed[i], alts[i]);
      record_earliest = -1;
      record_latest = -1;
    end
  endfunction

  // Read the log counters of every bridge; the model predicts the values
  task check_records(qps_test test);
    bit [31:0] value;
    report_reopens(test.name);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int reason = 0; reason < NUM_REASONS; reason++)
      test.read_bridge(p, REG_REASON_COUNT0 + 4 * reason, value);
      test.read_bridge(p, REG_LOG_CTL, value);
      test.read_bridge(p, REG_LOG_FULL_DROPS, value);
      test.read_bridge(p, REG_LOG_INFO, value);
    end
    test.read_bridge(0, REG_BUF_STATUS, value);
  endtask
endclass
