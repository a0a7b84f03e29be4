// Ingress unit testbench types

package qps_tb_ingress_pkg;
  import qps_pkg::*;

  // One TLP as the partner sends it, with what the testbench expects of it
  class tlp_c;
    int id;
    byte unsigned bytes[$];
    logic [QPS_HDR_BITS-1:0] hdr;
    int hdr_dw;
    int payload_dw;
    bit digest;
    bit poisoned;
    bit has_data;
    qps_class_e cls;
    int credits;
    int lines;
    bit cfg_io_write;
    bit is_cfg;
    bit is_cfg1;
    bit is_np_request;
    bit is_msg;

    // Errors put in by the testbench
    bit nullify;
    bit hdr_bad;
    bit len_bad;
    bit truncate;
    bit overflow;

    // Events put in by a directed case, at a beat index (-1 for none)
    int trigger_beat = -1;
    int pause_beat = -1;
    int link_cut_beat = -1;
    bit fc_drop;
    bit triggered;

    // Receive events seen by the port
    bit contained_sop;
    bit caught;
    bit cut;
    bit link_cut;
    bit end_nullified;
    bit sent_done;
    bit settled;

    // Routing
    qps_route_rsp_t rsp;
    bit routed;

    // Outcome
    bit resolved;
    bit stored;
    bit forward;
    qps_tail_e tail;
    bit any_bad_tail;
    int deliveries_due;
    int deliveries;
    bit answer_due;
    bit answered;
    bit abandoned;
    int abandons;
    bit closed_logged;
  endclass

  // Expected log record
  typedef struct {
    qps_reason_e reason;
    logic [QPS_HDR_BITS-1:0] hdr;
    int id;
  } rec_t;

  // Token as queued at one egress
  typedef struct {
    int entry;
    qps_class_e cls;
    qps_token_t token;
    logic [QPS_MAX_PORTS-1:0] mask;
    bit picked;
    int id;
  } queued_t;

  // Header dword in specification order from four bytes
  function automatic logic [31:0] spec_dw(byte unsigned b0, byte unsigned b1, byte unsigned b2,
                                          byte unsigned b3);
    return {b0, b1, b2, b3};
  endfunction

endpackage
