// Ingress line packer

module qps_ingress_pack
  import qps_pkg::*;
#(
    parameter qps_cfg_t CFG = QPS_CFG_STORAGE,
    parameter int unsigned PORT = 0,
    parameter type line_wr_t = qps_line_wr_t,
    localparam int unsigned WIDTH = qps_port_width(CFG, PORT)
) (
    input logic clk,
    input logic rst_n,

    // Beat after the routing decision
    input logic                    beat_valid,
    input logic                    beat_sop,
    input logic                    beat_eop,
    input logic [       WIDTH-1:0] beat_data,
    input logic [QPS_DWORDS_W-1:0] beat_dwords,
    input logic                    start,
    input logic                    stop,
    input logic                    hdr_4dw,
    input logic [QPS_LCOUNT_W-1:0] max_lines,

    // Lines of the TLP so far, including this beat
    output logic [QPS_LCOUNT_W-1:0] tail_lines,

    // Lines offered to the buffer
    output line_wr_t line_wr,
    output logic     empty
);

  localparam int unsigned PER_LINE = QPS_LINE_BITS / WIDTH;
  // Two slots suffice because a TLP makes no more lines than it has beats,
  // only its eop beat makes two, and one line leaves in every cycle.
  localparam int unsigned DEPTH = 2;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned HDR3_BITS = 96;
  localparam int unsigned HDR4_BITS = 128;

  logic active;
  logic wide_hdr;
  logic [QPS_LCOUNT_W-1:0] limit;
  logic [QPS_LCOUNT_W-1:0] done_lines;
  logic [WIDTH-1:0] prev;
  // verilator lint_off UNUSEDSIGNAL
  // The half line is kept on 256-bit ports only.
  logic [WIDTH-1:0] half;
  logic half_valid;
  // verilator lint_on UNUSEDSIGNAL

  logic pack;
  logic use4;
  logic normal;
  logic flush;
  logic [WIDTH-1:0] chunk_mid;
  logic [WIDTH-1:0] chunk_end;
  logic [QPS_LCOUNT_W-1:0] base;
  logic [QPS_LCOUNT_W-1:0] cap;

  // Realign the stream past the header
  always_comb begin
    pack   = beat_valid && (beat_sop ? start : active) && !stop;
    use4   = beat_sop ? hdr_4dw : wide_hdr;
    normal = pack && !beat_sop;
    flush  = pack && beat_eop && beat_dwords > (use4 ? QPS_DWORDS_W'(4) : QPS_DWORDS_W'(3));
    if (use4) begin
      chunk_mid = (prev >> HDR4_BITS) | (beat_data << (WIDTH - HDR4_BITS));
      chunk_end = beat_data >> HDR4_BITS;
    end else begin
      chunk_mid = (prev >> HDR3_BITS) | (beat_data << (WIDTH - HDR3_BITS));
      chunk_end = beat_data >> HDR3_BITS;
    end
    base = beat_sop ? '0 : done_lines;
    cap  = beat_sop ? max_lines : limit;
  end

  // Assemble lines
  logic [1:0] made;
  logic [1:0][QPS_LINE_BITS-1:0] made_line;
  logic half_next_valid;
  logic [WIDTH-1:0] half_next;

  if (PER_LINE == 1) begin : g_x8
    always_comb begin
      made = 2'(normal) + 2'(flush);
      made_line[0] = normal ? chunk_mid : chunk_end;
      made_line[1] = chunk_end;
      half_next_valid = 1'b0;
      half_next = half;
    end
  end else begin : g_x4
    logic [2:0][WIDTH-1:0] item;
    logic [1:0] items;

    always_comb begin
      item  = '0;
      items = '0;
      if (half_valid && pack && !beat_sop) begin
        item[items] = half;
        items = items + 1'b1;
      end
      if (normal) begin
        item[items] = chunk_mid;
        items = items + 1'b1;
      end
      if (flush) begin
        item[items] = chunk_end;
        items = items + 1'b1;
      end
      made = '0;
      made_line = '0;
      half_next_valid = 1'b0;
      half_next = half;
      if (items >= 2'd2) begin
        made_line[0] = {item[1], item[0]};
        made = 2'd1;
        if (items == 2'd3) begin
          made_line[1] = {{WIDTH{1'b0}}, item[2]};
          made = 2'd2;
        end
      end else if (items == 2'd1) begin
        if (beat_eop) begin
          made_line[0] = {{WIDTH{1'b0}}, item[0]};
          made = 2'd1;
        end else begin
          half_next_valid = 1'b1;
          half_next = item[0];
        end
      end
    end
  end

  // Keep within the lines the header allows
  logic [1:0] push;

  always_comb begin
    if (cap <= base) push = '0;
    else if (QPS_LCOUNT_W'(made) > cap - base) push = 2'd1;
    else push = made;
    tail_lines = base + QPS_LCOUNT_W'(push);
  end

  // Track the TLP being packed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      wide_hdr <= 1'b0;
      limit <= '0;
      done_lines <= '0;
      half_valid <= 1'b0;
    end else if (stop) begin
      active <= 1'b0;
      half_valid <= 1'b0;
    end else if (beat_valid) begin
      if (beat_sop) begin
        active <= start && !beat_eop;
        wide_hdr <= hdr_4dw;
        limit <= max_lines;
      end else if (beat_eop) begin
        active <= 1'b0;
      end
      if (pack) begin
        done_lines <= tail_lines;
        half_valid <= half_next_valid && !beat_eop;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pack) begin
      prev <= beat_data;
      half <= half_next;
    end
  end

  // Line queue, two in and one out
  logic [QPS_LINE_BITS-1:0] slots[DEPTH];
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;
  logic [COUNT_W-1:0] count;

  assign empty = count == '0;
  assign line_wr.valid = !empty;
  assign line_wr.data = slots[read_ptr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      write_ptr <= write_ptr + PTR_W'(push);
      read_ptr <= read_ptr + PTR_W'(!empty);
      count <= count + COUNT_W'(push) - COUNT_W'(!empty);
    end
  end

  always_ff @(posedge clk) begin
    if (push != '0) slots[write_ptr] <= made_line[0];
    if (push == 2'd2) slots[write_ptr+1'b1] <= made_line[1];
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) + 32'(push) <= DEPTH + 32'(!empty))
  else $error("qps_ingress_pack: line queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) push <= made)
  else $error("qps_ingress_pack: pushed more lines than made");
`endif

endmodule
