// Test base class

// Address plan that the standard configuration sets up
class qps_address_map;
  static int primary_bus  = 1;
  static int internal_bus = 2;

  static function int secondary_bus(int port);
    return 3 + 4 * (port - 1);
  endfunction

  static function int subordinate_bus(int port);
    return secondary_bus(port) + 3;
  endfunction

  static function int last_bus();
    return subordinate_bus(NUM_DOWN);
  endfunction

  // Non-prefetchable windows of 16 MB with 16 MB holes between them
  static function bit [63:0] memory_base(int port);
    return 64'h8000_0000 + 64'(port - 1) * 64'h0200_0000;
  endfunction

  static function bit [63:0] memory_limit(int port);
    return memory_base(port) + 64'h00ff_ffff;
  endfunction

  // Prefetchable windows of 256 MB above 4 GB with holes between them
  static function bit [63:0] prefetch_base(int port);
    return 64'h40_0000_0000 + 64'(port - 1) * 64'h2000_0000;
  endfunction

  static function bit [63:0] prefetch_limit(int port);
    return prefetch_base(port) + 64'h0fff_ffff;
  endfunction

  static function bit [63:0] upstream_memory_base();
    return 64'h8000_0000;
  endfunction

  static function bit [63:0] upstream_memory_limit();
    return memory_limit(NUM_DOWN);
  endfunction

  static function bit [63:0] upstream_prefetch_base();
    return 64'h40_0000_0000;
  endfunction

  static function bit [63:0] upstream_prefetch_limit();
    return prefetch_limit(NUM_DOWN);
  endfunction

  // Host memory that downstream devices reach through the upstream port
  static function bit [63:0] host_address(int index);
    return 64'h1_0000_0000 + 64'(index) * 64'h1000;
  endfunction

  static function bit [15:0] root_id();
    return make_id(0, 0, 0);
  endfunction

  static function bit [15:0] device_id(int port, int function_number = 0);
    return make_id(secondary_bus(port), 0, function_number);
  endfunction
endclass

virtual class qps_test;
  string name;
  int seed;
  virtual qps_ctrl_if ctrl;
  virtual qps_port_if vifs[NUM_PORTS];
  qps_env env;
  longint cycle_limit;
  bit check_records;

  // Capability offsets found while configuring
  int pcie_cap[NUM_PORTS];
  int vendor_cap[NUM_PORTS];

  function new(string name);
    this.name = name;
    cycle_limit = 2_000_000;
    check_records = 1'b1;
  endfunction

  pure virtual task body();

  // Chance for a test to set the port models before reset ends
  virtual function void setup();
  endfunction

  task execute();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($test$plusargs("verbose")) qps_report::verbose = 1'b1;
    env = new(ctrl, vifs);
    env.test_name = name;
    env.watchdog_limit = cycle_limit;
    qps_report::info($sformatf("%s: %s build, seed %0d", name, BUILD_NAME, seed));
    setup();
    fork
      env.run();
    join_none
    env.reset();
    env.wait_links_up();
    qps_report::info($sformatf("%s: links up", name));
    body();
    finish();
  endtask

  // Drain, settle undelivered outcomes, check records and report
  task finish();
    qps_report::info($sformatf("%s: draining", name));
    env.drain();
    env.sb.resolve();
    env.check_idle_credits();
    if (check_records) env.model.check_records(this);
    end_checks();
    env.report_gaps();
    $display("%s: %0d passed, %0d failed", name, qps_report::passed, qps_report::failed);
    if (qps_report::failed > 0) $fatal(1, "%s failed", name);
  endtask

  // Checks a test adds after the drain
  virtual task end_checks();
  endtask

  task read_bridge(int port, int offset, output bit [31:0] data);
    env.cfg.read_bridge(port, offset, data);
  endtask

  task write_bridge(int port, int offset, bit [31:0] data, bit [3:0] be = 4'hf);
    env.cfg.write_bridge(port, offset, data, be);
  endtask

  // Program bus numbers, windows, enables and Max_Payload_Size on every bridge
  task configure(bit [15:0] command = 16'h0006);
    int up_sub = qps_address_map::last_bus();
    env.cfg.primary_bus  = qps_address_map::primary_bus;
    env.cfg.internal_bus = qps_address_map::internal_bus;
    qps_report::info($sformatf("%s: configuring the bridges", name));

    // Upstream bridge
    write_bridge(
        0, 12'h018, {
        8'h00, 8'(up_sub), 8'(qps_address_map::internal_bus), 8'(qps_address_map::primary_bus)});
    program_windows(
        0, qps_address_map::upstream_memory_base(), qps_address_map::upstream_memory_limit(),
        qps_address_map::upstream_prefetch_base(), qps_address_map::upstream_prefetch_limit());
    write_bridge(0, 12'h004, {16'h0, command});
    env.cfg.find_capability(0, 8'h10, 1'b0, pcie_cap[0]);
    set_max_payload(0);

    // Downstream bridges
    for (int port = 1; port < NUM_PORTS; port++) begin
      write_bridge(port, 12'h018, {
                   8'h00,
                   8'(qps_address_map::subordinate_bus(port)),
                   8'(qps_address_map::secondary_bus(port)),
                   8'(qps_address_map::internal_bus)
                   });
      program_windows(port, qps_address_map::memory_base(port), qps_address_map::memory_limit(port),
                      qps_address_map::prefetch_base(port), qps_address_map::prefetch_limit(port));
      write_bridge(port, 12'h004, {16'h0, command});
      env.cfg.find_capability(port, 8'h10, 1'b0, pcie_cap[port]);
      set_max_payload(port);
      env.endpoint[port].own_id = qps_address_map::device_id(port);
    end
    env.endpoint[0].own_id = qps_address_map::root_id();
  endtask

  task program_windows(int port, bit [63:0] memory_base, bit [63:0] memory_limit,
                       bit [63:0] prefetch_base, bit [63:0] prefetch_limit);
    write_bridge(port, 12'h020, {memory_limit[31:20], 4'h0, memory_base[31:20], 4'h0});
    write_bridge(port, 12'h024, {prefetch_limit[31:20], 4'h0, prefetch_base[31:20], 4'h0});
    write_bridge(port, 12'h028, prefetch_base[63:32]);
    write_bridge(port, 12'h02c, prefetch_limit[63:32]);
  endtask

  // Max_Payload_Size of 512 bytes in Device Control
  task set_max_payload(int port);
    bit [31:0] control;
    if (pcie_cap[port] == 0) begin
      qps_report::error($sformatf("port %0d: no PCI Express capability", port));
      return;
    end
    read_bridge(port, pcie_cap[port] + 8, control);
    control[7:5] = 3'b010;
    write_bridge(port, pcie_cap[port] + 8, control, 4'b0011);
  endtask

  // Send a TLP and return its item
  function qps_rx_item send(int port, qps_tlp tlp, int gap_percent = 0);
    return env.send(port, tlp, gap_percent);
  endfunction

  // Address inside the memory window of a downstream port
  function bit [63:0] address_in(int port, bit prefetchable, int offset);
    return (prefetchable ? qps_address_map::prefetch_base(port) :
            qps_address_map::memory_base(port)) + 64'(offset);
  endfunction
endclass
