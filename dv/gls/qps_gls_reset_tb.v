// Gate-level reset check from unknown state

`timescale 1ns / 1ps

`ifdef QPS_BUILD_ACCEL
`define QPS_GLS_TOP qps_switch_accel
`define QPS_GLS_NUM_DOWN 2
`define QPS_GLS_DOWN_WIDTH 512
`define QPS_GLS_DOWN_LANES 8
`else
`define QPS_GLS_TOP qps_switch_storage
`define QPS_GLS_NUM_DOWN 4
`define QPS_GLS_DOWN_WIDTH 256
`define QPS_GLS_DOWN_LANES 4
`endif

module qps_gls_reset_tb;

  localparam N = `QPS_GLS_NUM_DOWN;
  localparam DW = `QPS_GLS_DOWN_WIDTH;
  localparam FC_W = 60;
  localparam INF_W = 6;
  localparam CONTROL_W = 5 + 7 * N;
  localparam RESET_CYCLES = 16;
  localparam CPL_TIMEOUT = 400;
  localparam TAIL_CYCLES = 200;

  // Configuration read of Vendor ID and Device ID, and the expected dword
  // (Vendor ID 0x0000, upstream Device ID 0x5100)
  localparam [15:0] REQUESTER_ID = 16'h0100;
  localparam [7:0] TAG = 8'h5a;
  localparam [31:0] ID_DWORD = 32'h5100_0000;

  reg clk;
  reg rst_n;

  // Upstream port
  reg                up_rx_valid;
  reg                up_rx_sop;
  reg                up_rx_eop;
  reg                up_rx_nullify;
  reg  [      511:0] up_rx_data;
  reg  [        4:0] up_rx_dwords;
  wire               up_tx_valid;
  reg                up_tx_ready;
  wire               up_tx_sop;
  wire               up_tx_eop;
  wire               up_tx_nullify;
  wire [      511:0] up_tx_data;
  wire [        4:0] up_tx_dwords;
  reg                up_link_up;
  reg  [        3:0] up_link_speed;
  reg  [        5:0] up_link_width;
  wire               up_fc_valid;
  wire [   FC_W-1:0] up_fc_adv;
  reg  [   FC_W-1:0] up_fc_limit;
  reg  [  INF_W-1:0] up_fc_inf;
  reg                up_fc_limit_valid;

  // Downstream ports
  reg  [      N-1:0] dn_rx_valid;
  reg  [      N-1:0] dn_rx_sop;
  reg  [      N-1:0] dn_rx_eop;
  reg  [      N-1:0] dn_rx_nullify;
  reg  [ N*DW-1:0]   dn_rx_data;
  reg  [    N*5-1:0] dn_rx_dwords;
  wire [      N-1:0] dn_tx_valid;
  reg  [      N-1:0] dn_tx_ready;
  wire [      N-1:0] dn_tx_sop;
  wire [      N-1:0] dn_tx_eop;
  wire [      N-1:0] dn_tx_nullify;
  wire [ N*DW-1:0]   dn_tx_data;
  wire [    N*5-1:0] dn_tx_dwords;
  reg  [      N-1:0] dn_link_up;
  reg  [    N*4-1:0] dn_link_speed;
  reg  [    N*6-1:0] dn_link_width;
  wire [      N-1:0] dn_link_disable;
  wire [      N-1:0] dn_hot_reset;
  wire [      N-1:0] dn_fc_valid;
  wire [ N*FC_W-1:0] dn_fc_adv;
  reg  [ N*FC_W-1:0] dn_fc_limit;
  reg  [N*INF_W-1:0] dn_fc_inf;
  reg  [      N-1:0] dn_fc_limit_valid;

  wire [CONTROL_W-1:0] control = {
    up_tx_valid,
    up_tx_sop,
    up_tx_eop,
    up_tx_nullify,
    up_fc_valid,
    dn_tx_valid,
    dn_tx_sop,
    dn_tx_eop,
    dn_tx_nullify,
    dn_fc_valid,
    dn_link_disable,
    dn_hot_reset
  };

  `QPS_GLS_TOP u_switch (
      .clk(clk),
      .rst_n(rst_n),
      .up_rx_valid(up_rx_valid),
      .up_rx_sop(up_rx_sop),
      .up_rx_eop(up_rx_eop),
      .up_rx_nullify(up_rx_nullify),
      .up_rx_data(up_rx_data),
      .up_rx_dwords(up_rx_dwords),
      .up_tx_valid(up_tx_valid),
      .up_tx_ready(up_tx_ready),
      .up_tx_sop(up_tx_sop),
      .up_tx_eop(up_tx_eop),
      .up_tx_nullify(up_tx_nullify),
      .up_tx_data(up_tx_data),
      .up_tx_dwords(up_tx_dwords),
      .up_link_up(up_link_up),
      .up_link_speed(up_link_speed),
      .up_link_width(up_link_width),
      .up_fc_valid(up_fc_valid),
      .up_fc_adv(up_fc_adv),
      .up_fc_limit(up_fc_limit),
      .up_fc_inf(up_fc_inf),
      .up_fc_limit_valid(up_fc_limit_valid),
      .dn_rx_valid(dn_rx_valid),
      .dn_rx_sop(dn_rx_sop),
      .dn_rx_eop(dn_rx_eop),
      .dn_rx_nullify(dn_rx_nullify),
      .dn_rx_data(dn_rx_data),
      .dn_rx_dwords(dn_rx_dwords),
      .dn_tx_valid(dn_tx_valid),
      .dn_tx_ready(dn_tx_ready),
      .dn_tx_sop(dn_tx_sop),
      .dn_tx_eop(dn_tx_eop),
      .dn_tx_nullify(dn_tx_nullify),
      .dn_tx_data(dn_tx_data),
      .dn_tx_dwords(dn_tx_dwords),
      .dn_link_up(dn_link_up),
      .dn_link_speed(dn_link_speed),
      .dn_link_width(dn_link_width),
      .dn_link_disable(dn_link_disable),
      .dn_hot_reset(dn_hot_reset),
      .dn_fc_valid(dn_fc_valid),
      .dn_fc_adv(dn_fc_adv),
      .dn_fc_limit(dn_fc_limit),
      .dn_fc_inf(dn_fc_inf),
      .dn_fc_limit_valid(dn_fc_limit_valid)
  );

  integer cycle;
  integer errors;
  integer checking;
  integer completions;
  integer bit_index;
  integer link_cycle;
  reg [CONTROL_W-1:0] reported;

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Name a control output bit for the messages
  function [8*24-1:0] control_name;
    input integer index;
    integer k;
    begin
      k = index % N;
      if (index == CONTROL_W - 1) control_name = "up_tx_valid";
      else if (index == CONTROL_W - 2) control_name = "up_tx_sop";
      else if (index == CONTROL_W - 3) control_name = "up_tx_eop";
      else if (index == CONTROL_W - 4) control_name = "up_tx_nullify";
      else if (index == CONTROL_W - 5) control_name = "up_fc_valid";
      else if (index >= 6 * N) control_name = "dn_tx_valid";
      else if (index >= 5 * N) control_name = "dn_tx_sop";
      else if (index >= 4 * N) control_name = "dn_tx_eop";
      else if (index >= 3 * N) control_name = "dn_tx_nullify";
      else if (index >= 2 * N) control_name = "dn_fc_valid";
      else if (index >= N) control_name = "dn_link_disable";
      else control_name = "dn_hot_reset";
    end
  endfunction

  // Check every control output between clock edges
  always @(negedge clk) begin
    if (checking) begin
      for (bit_index = 0; bit_index < CONTROL_W; bit_index = bit_index + 1) begin
        if ((control[bit_index] === 1'bx || control[bit_index] === 1'bz) && !reported[bit_index]) begin
          $display("gls: FAIL cycle %0d, %0s (bit %0d of the control vector) is %b", cycle,
                   control_name(bit_index), bit_index, control[bit_index]);
          reported[bit_index] = 1'b1;
          errors = errors + 1;
        end
      end
      if (up_fc_valid === 1'b1 && ^up_fc_adv === 1'bx) begin
        $display("gls: FAIL cycle %0d, up_fc_adv unknown while up_fc_valid is high", cycle);
        errors = errors + 1;
      end
      if (up_tx_valid === 1'b1 && up_tx_eop === 1'b1 && ^up_tx_dwords === 1'bx) begin
        $display("gls: FAIL cycle %0d, up_tx_dwords unknown in an eop beat", cycle);
        errors = errors + 1;
      end
    end
  end

  // Count cycles
  always @(posedge clk) cycle <= cycle + 1;

  // Check the completion of the first access
  always @(posedge clk) begin
    if (checking && up_tx_valid === 1'b1 && up_tx_ready === 1'b1) begin
      completions = completions + 1;
      $display("gls: cycle %0d, upstream beat sop %b eop %b dwords %0d header %h", cycle, up_tx_sop,
               up_tx_eop, up_tx_dwords, up_tx_data[127:0]);
      if (completions == 1) begin
        if (up_tx_sop !== 1'b1 || up_tx_eop !== 1'b1 || up_tx_nullify !== 1'b0 ||
            up_tx_dwords !== 5'd4) begin
          $display("gls: FAIL completion is not one beat of four dwords");
          errors = errors + 1;
        end
        // Fmt and Type CplD, Length 1
        if (up_tx_data[7:0] !== 8'h4a || up_tx_data[31:24] !== 8'h01 || up_tx_data[17:16] !== 2'b00) begin
          $display("gls: FAIL completion is not a CplD of Length 1");
          errors = errors + 1;
        end
        // Status SC, BCM 0, Byte Count 4
        if (up_tx_data[55:48] !== 8'h00 || up_tx_data[63:56] !== 8'h04) begin
          $display("gls: FAIL completion status or byte count");
          errors = errors + 1;
        end
        // Requester ID, Tag and Lower Address
        if (up_tx_data[71:64] !== REQUESTER_ID[15:8] || up_tx_data[79:72] !== REQUESTER_ID[7:0] ||
            up_tx_data[87:80] !== TAG || up_tx_data[95:88] !== 8'h00) begin
          $display("gls: FAIL requester ID, tag or lower address not copied");
          errors = errors + 1;
        end
        // Completer ID is known
        if (^up_tx_data[47:32] === 1'bx) begin
          $display("gls: FAIL completer ID unknown");
          errors = errors + 1;
        end
        // Data in TLP byte order
        if (up_tx_data[127:96] !== ID_DWORD) begin
          $display("gls: FAIL read data %h, expected the ID dword %h", up_tx_data[127:96], ID_DWORD);
          errors = errors + 1;
        end
      end
    end
  end

  // Follow fc_valid with the upstream link one cycle later
  always @(posedge clk) begin
    up_link_up <= checking && up_fc_valid === 1'b1;
    up_fc_limit_valid <= checking && up_fc_valid === 1'b1;
  end

  initial begin
    cycle = 0;
    errors = 0;
    checking = 0;
    completions = 0;
    reported = {CONTROL_W{1'b0}};
    link_cycle = -1;

    // Drive every input known and hold reset
    rst_n = 1'b0;
    up_rx_valid = 1'b0;
    up_rx_sop = 1'b0;
    up_rx_eop = 1'b0;
    up_rx_nullify = 1'b0;
    up_rx_data = 512'd0;
    up_rx_dwords = 5'd0;
    up_tx_ready = 1'b1;
    up_link_up = 1'b0;
    up_fc_limit_valid = 1'b0;
    up_link_speed = 4'd5;
    up_link_width = 6'd8;
    up_fc_limit = {FC_W{1'b0}};
    up_fc_inf = {INF_W{1'b1}};
    dn_rx_valid = {N{1'b0}};
    dn_rx_sop = {N{1'b0}};
    dn_rx_eop = {N{1'b0}};
    dn_rx_nullify = {N{1'b0}};
    dn_rx_data = {(N * DW) {1'b0}};
    dn_rx_dwords = {(N * 5) {1'b0}};
    dn_tx_ready = {N{1'b1}};
    dn_link_up = {N{1'b0}};
    dn_link_speed = {N{4'd5}};
    dn_link_width = {N{6'd`QPS_GLS_DOWN_LANES}};
    dn_fc_limit = {(N * FC_W) {1'b0}};
    dn_fc_inf = {(N * INF_W) {1'b0}};
    dn_fc_limit_valid = {N{1'b0}};
    $display("gls: %m, %0d control outputs, reset held %0d cycles", CONTROL_W, RESET_CYCLES);

    // Check the control outputs from the second reset cycle on
    repeat (2) @(negedge clk);
    checking = 1;
    repeat (RESET_CYCLES - 2) @(negedge clk);
    rst_n = 1'b1;
    $display("gls: cycle %0d, reset released", cycle);

    // Send the read in the first cycle the link is up
    while (up_link_up !== 1'b1 && cycle < RESET_CYCLES + CPL_TIMEOUT) @(negedge clk);
    if (up_link_up !== 1'b1) begin
      $display("gls: FAIL up_fc_valid did not rise within %0d cycles of reset", CPL_TIMEOUT);
      errors = errors + 1;
    end else begin
      link_cycle = cycle;
      $display("gls: cycle %0d, link up, configuration read sent", cycle);
      up_rx_valid = 1'b1;
      up_rx_sop = 1'b1;
      up_rx_eop = 1'b1;
      up_rx_dwords = 5'd3;
      // CfgRd0 of register 0 at bus 0, device 0, function 0, First DW BE 0xF
      up_rx_data = 512'd0;
      up_rx_data[7:0] = 8'h04;
      up_rx_data[31:24] = 8'h01;
      up_rx_data[39:32] = REQUESTER_ID[15:8];
      up_rx_data[47:40] = REQUESTER_ID[7:0];
      up_rx_data[55:48] = TAG;
      up_rx_data[63:56] = 8'h0f;
      @(negedge clk);
      up_rx_valid = 1'b0;
      up_rx_sop = 1'b0;
      up_rx_eop = 1'b0;
      up_rx_dwords = 5'd0;
      up_rx_data = 512'd0;

      // Wait for the completion
      while (completions == 0 && cycle < link_cycle + CPL_TIMEOUT) @(negedge clk);
      if (completions == 0) begin
        $display("gls: FAIL no completion within %0d cycles of the read", CPL_TIMEOUT);
        errors = errors + 1;
      end
    end

    // Keep checking while the switch idles
    repeat (TAIL_CYCLES) @(negedge clk);
    if (completions > 1) begin
      $display("gls: FAIL %0d upstream beats, expected one", completions);
      errors = errors + 1;
    end
    if (errors == 0) $display("gls: PASSED after %0d cycles", cycle);
    else $display("gls: FAILED with %0d errors after %0d cycles", errors, cycle);
    $finish;
  end

endmodule
