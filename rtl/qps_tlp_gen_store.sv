// Generator header store

module qps_tlp_gen_store
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter type hdr_rd_req_t = qps_hdr_rd_req_t,
    parameter type hdr_rd_rsp_t = qps_hdr_rd_rsp_t,
    parameter type release_t = qps_release_t,
    localparam int unsigned NPORTS = qps_num_ports(CFG),
    localparam int unsigned NSRC = NPORTS + 1,
    localparam int unsigned STORE_ENTRIES = qps_gen_entries(CFG),
    localparam int unsigned STORE_AW = $clog2(STORE_ENTRIES),
    localparam int unsigned MSG_ENTRIES = CFG.gen_msg_entries
) (
    input logic clk,
    input logic rst_n,

    // Entry writes from the generator
    input logic                          write_enable,
    input logic           [STORE_AW-1:0] write_addr,
    input qps_hdr_entry_t                write_data,

    // Reads and releases by the egresses
    input  hdr_rd_req_t store_rd_req [NSRC],
    output logic        store_rd_gnt [NSRC],
    output hdr_rd_rsp_t store_rd_rsp,
    input  release_t    store_release[NSRC],

    // Freed message entries, and request entries handed back to the ingresses
    output logic     [MSG_ENTRIES-1:0] msg_released,
    output release_t                   release_out
);

  localparam int unsigned GEN_SRC = qps_gen_src(CFG);

  typedef logic [QPS_MAX_PORTS-1:0][QPS_ENTRY_W-1:0] port_entry_table_t;

  function automatic port_entry_table_t np_base_table(qps_cfg_t cfg);
    port_entry_table_t table_out = '0;
    for (int unsigned p = 0; p < qps_num_ports(cfg); p++) begin
      table_out[p] = QPS_ENTRY_W'(qps_class_base(cfg, p, 32'(QPS_CLS_NP)));
    end
    return table_out;
  endfunction

  function automatic port_entry_table_t cpl_base_table(qps_cfg_t cfg);
    port_entry_table_t table_out = '0;
    for (int unsigned p = 0; p < qps_num_ports(cfg); p++) begin
      table_out[p] = QPS_ENTRY_W'(qps_gen_cpl_base(cfg, p));
    end
    return table_out;
  endfunction

  localparam port_entry_table_t NP_BASE = np_base_table(CFG);
  localparam port_entry_table_t CPL_BASE = cpl_base_table(CFG);

  // Reads
  logic           [         NSRC-1:0] store_request;
  logic           [         NSRC-1:0] store_grant;
  logic                               store_read;
  logic           [     STORE_AW-1:0] store_read_addr;
  qps_hdr_entry_t                     store_read_data;
  logic                               stage_valid;
  logic           [    QPS_SRC_W-1:0] stage_reader;
  logic           [    QPS_SRC_W-1:0] grant_reader;
  logic                               rsp_valid;
  logic           [    QPS_SRC_W-1:0] rsp_reader;
  qps_hdr_entry_t                     rsp_data;

  // Releases
  logic           [STORE_ENTRIES-1:0] release_hit;
  logic           [STORE_ENTRIES-1:0] release_pending;
  logic           [STORE_ENTRIES-1:0] release_clear;
  logic           [       NPORTS-1:0] port_any;
  logic           [       NPORTS-1:0] port_grant;
  logic           [  QPS_ENTRY_W-1:0] port_slot       [NPORTS];
  logic           [   QPS_PORT_W-1:0] choice_port;
  logic           [  QPS_ENTRY_W-1:0] choice_slot;
  logic                               release_valid;
  logic           [   QPS_PORT_W-1:0] release_store;
  logic           [  QPS_ENTRY_W-1:0] release_entry;

  // Arbitrate the readers
  always_comb begin
    for (int unsigned r = 0; r < NSRC; r++) begin
      store_request[r] = store_rd_req[r].valid && store_rd_req[r].store == QPS_SRC_W'(GEN_SRC);
    end
  end

  qps_rr_arb #(
      .N(NSRC)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(store_request),
      .advance(1'b1),
      .grant(store_grant)
  );

  always_comb begin
    store_read = store_grant != '0;
    store_read_addr = '0;
    grant_reader = '0;
    for (int unsigned r = 0; r < NSRC; r++) begin
      store_rd_gnt[r] = store_grant[r];
      if (store_grant[r]) begin
        store_read_addr = STORE_AW'(store_rd_req[r].entry);
        grant_reader = QPS_SRC_W'(r);
      end
    end
  end

  qps_ram_1r1w #(
      .DEPTH(STORE_ENTRIES),
      .WIDTH($bits(qps_hdr_entry_t))
  ) u_ram (
      .clk(clk),
      .read_enable(store_read),
      .read_addr(store_read_addr),
      .read_data(store_read_data),
      .write_enable(write_enable),
      .write_addr(write_addr),
      .write_data(write_data)
  );

  // Answer two cycles after the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      rsp_valid   <= 1'b0;
    end else begin
      stage_valid <= store_read;
      rsp_valid   <= stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_reader <= grant_reader;
    rsp_reader <= stage_reader;
    rsp_data <= store_read_data;
  end

  always_comb begin
    store_rd_rsp = '0;
    store_rd_rsp.valid = rsp_valid;
    store_rd_rsp.reader = rsp_reader;
    store_rd_rsp.final_valid = 1'b1;
    store_rd_rsp.hdr = rsp_data;
    store_rd_rsp.lines.state = QPS_TAIL_GOOD;
  end

  // Decode releases
  always_comb begin
    release_hit  = '0;
    msg_released = '0;
    for (int unsigned r = 0; r < NSRC; r++) begin
      for (int unsigned e = 0; e < STORE_ENTRIES; e++) begin
        if (store_release[r].valid && store_release[r].store == QPS_SRC_W'(GEN_SRC) &&
            store_release[r].entry == QPS_ENTRY_W'(e)) begin
          if (e < MSG_ENTRIES) msg_released[e] = 1'b1;
          else release_hit[e] = 1'b1;
        end
      end
    end
  end

  // Rotate within the completion entries of each requester port
  for (genvar p = 0; p < NPORTS; p++) begin : g_port
    localparam int unsigned SLOTS = qps_class_entries(CFG, p, 32'(QPS_CLS_NP));
    localparam int unsigned BASE = qps_gen_cpl_base(CFG, p);
    logic [SLOTS-1:0] slot_grant;

    qps_rr_arb #(
        .N(SLOTS)
    ) u_slot_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(release_pending[BASE+:SLOTS]),
        .advance(port_grant[p]),
        .grant(slot_grant)
    );

    assign port_any[p] = release_pending[BASE+:SLOTS] != '0;

    always_comb begin
      port_slot[p] = '0;
      for (int unsigned k = 0; k < SLOTS; k++) begin
        if (slot_grant[k]) port_slot[p] = QPS_ENTRY_W'(k);
      end
    end
  end

  // Rotate across requester ports
  qps_rr_arb #(
      .N(NPORTS)
  ) u_port_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(port_any),
      .advance(1'b1),
      .grant(port_grant)
  );

  always_comb begin
    choice_port   = '0;
    choice_slot   = '0;
    release_clear = '0;
    for (int unsigned p = 0; p < NPORTS; p++) begin
      if (port_grant[p]) begin
        choice_port = QPS_PORT_W'(p);
        choice_slot = port_slot[p];
        release_clear[STORE_AW'(CPL_BASE[p]+port_slot[p])] = 1'b1;
      end
    end
  end

  // Hand back one request entry per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pending <= '0;
      release_valid   <= 1'b0;
    end else begin
      release_pending <= (release_pending & ~release_clear) | release_hit;
      release_valid   <= port_grant != '0;
    end
  end

  always_ff @(posedge clk) begin
    release_store <= choice_port;
    release_entry <= NP_BASE[choice_port] + choice_slot;
  end

  always_comb begin
    release_out = '0;
    release_out.valid = release_valid;
    release_out.store = release_store;
    release_out.entry = release_entry;
  end

`ifndef SYNTHESIS
  // Entries holding a TLP, for the checks below
  logic [STORE_ENTRIES-1:0] busy;
  logic [STORE_ENTRIES-1:0] busy_set;

  always_comb begin
    busy_set = '0;
    if (write_enable) busy_set[write_addr] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy <= '0;
    else busy <= (busy & ~release_hit & ~STORE_ENTRIES'(msg_released)) | busy_set;
  end

  for (genvar r = 0; r < NSRC; r++) begin : g_assert_reader
    logic [QPS_ENTRY_W-1:0] read_entry;
    logic [QPS_ENTRY_W-1:0] waiting_entry;
    logic                   waiting;

    assign read_entry = store_rd_req[r].entry;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) waiting <= 1'b0;
      else waiting <= store_request[r] && !store_rd_gnt[r];
    end

    always_ff @(posedge clk) waiting_entry <= read_entry;

    assert property (@(posedge clk) disable iff (!rst_n)
        waiting |-> store_request[r] && read_entry == waiting_entry)
    else $error("qps_tlp_gen_store: reader %0d dropped its read before the grant", r);

    assert property (@(posedge clk) disable iff (!rst_n)
        store_request[r] |-> busy[read_entry[STORE_AW-1:0]] &&
        read_entry < QPS_ENTRY_W'(STORE_ENTRIES))
    else $error("qps_tlp_gen_store: reader %0d reads an entry not in use", r);

    assert property (@(posedge clk) disable iff (!rst_n)
        store_release[r].valid && store_release[r].store == QPS_SRC_W'(GEN_SRC) |->
        !store_release[r].abandoned && store_release[r].freed == '0)
    else $error("qps_tlp_gen_store: reader %0d released an entry as abandoned", r);
  end

  assert property (@(posedge clk) disable iff (!rst_n) write_enable |-> !busy[write_addr])
  else $error("qps_tlp_gen_store: write to an entry in use");

  assert property (@(posedge clk) disable iff (!rst_n)
      ((release_hit | STORE_ENTRIES'(msg_released)) & ~busy) == '0)
  else $error("qps_tlp_gen_store: release of an entry not in use");

  assert property (@(posedge clk) disable iff (!rst_n) (release_hit & release_pending) == '0)
  else $error("qps_tlp_gen_store: second release of a completion entry");
`endif

endmodule
