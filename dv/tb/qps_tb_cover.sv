// Testbench cover points

module qps_tb_cover #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic         up_tx_valid,
    input logic         up_tx_ready,
    input logic         up_tx_eop,
    input logic         up_tx_nullify,
    input logic         up_link_up,
    input logic [N-1:0] dn_tx_valid,
    input logic [N-1:0] dn_tx_ready,
    input logic [N-1:0] dn_tx_eop,
    input logic [N-1:0] dn_tx_nullify,
    input logic [N-1:0] dn_hot_reset,
    input logic [N-1:0] dn_link_disable
);

  import qps_tb_pkg::*;

  // Turn each new testbench event into a one-cycle pulse. The classes count events at the same
  // edge, so an event is seen at that edge or the next, and none is lost. Both start at zero
  // because the random initial state would otherwise fire every point in the first cycle.
  int unsigned seen[NUM_COVERS] = '{default: 0};
  logic [NUM_COVERS-1:0] fired = '0;

  always @(posedge clk) begin
    for (int i = 0; i < NUM_COVERS; i++) begin
      fired[i] <= (qps_cover::count[i] != seen[i]);
      seen[i]  <= qps_cover::count[i];
    end
  end

  // Keep the link controls of the last cycle. They are asserted from reset until the upstream
  // link first comes up, so only a rise after that counts.
  logic [N-1:0] hot_reset_last = '0;
  logic [N-1:0] link_disable_last = '0;
  logic upstream_was_up = 1'b0;

  always @(posedge clk) begin
    hot_reset_last <= dn_hot_reset;
    link_disable_last <= dn_link_disable;
    upstream_was_up <= rst_n && (upstream_was_up || up_link_up);
  end

  // Ordering passes the rules permit
  relaxed_cpl_passes_posted:
  cover property (@(posedge clk) fired[COVER_RELAXED_CPL_PASSES_POSTED]);
  id_based_passes_posted:
  cover property (@(posedge clk) fired[COVER_ID_BASED_PASSES_POSTED]);
  config_write_cpl_passes_posted:
  cover property (@(posedge clk) fired[COVER_CONFIG_WRITE_CPL_PASSES_POSTED]);
  posted_passes_stalled_np:
  cover property (@(posedge clk) fired[COVER_POSTED_PASSES_STALLED_NP]);
  posted_passes_np:
  cover property (@(posedge clk) fired[COVER_POSTED_PASSES_NP]);
  posted_passes_cpl:
  cover property (@(posedge clk) fired[COVER_POSTED_PASSES_CPL]);
  np_and_cpl_reordered:
  cover property (@(posedge clk) fired[COVER_NP_AND_CPL_REORDERED]);

  // Containment triggers
  contain_surprise_down:
  cover property (@(posedge clk) fired[COVER_CONTAIN_SURPRISE_DOWN]);
  contain_poisoned_write:
  cover property (@(posedge clk) fired[COVER_CONTAIN_POISONED_WRITE]);
  contain_overflow:
  cover property (@(posedge clk) fired[COVER_CONTAIN_OVERFLOW]);
  contain_malformed:
  cover property (@(posedge clk) fired[COVER_CONTAIN_MALFORMED]);
  contain_stall:
  cover property (@(posedge clk) fired[COVER_CONTAIN_STALL]);
  two_triggers_one_cycle:
  cover property (@(posedge clk) fired[COVER_TWO_TRIGGERS_ONE_CYCLE]);
  trigger_mid_drain:
  cover property (@(posedge clk) fired[COVER_TRIGGER_MID_DRAIN]);

  // Link-down during a 512-byte write
  link_down_write_to_drive:
  cover property (@(posedge clk) fired[COVER_LINK_DOWN_WRITE_TO_DRIVE]);
  link_down_write_from_drive:
  cover property (@(posedge clk) fired[COVER_LINK_DOWN_WRITE_FROM_DRIVE]);

  // Credit counter wraps
  rx_wrap_posted_header:
  cover property (@(posedge clk) fired[COVER_RX_WRAP_POSTED_HEADER]);
  rx_wrap_posted_data:
  cover property (@(posedge clk) fired[COVER_RX_WRAP_POSTED_DATA]);
  rx_wrap_np_header:
  cover property (@(posedge clk) fired[COVER_RX_WRAP_NP_HEADER]);
  rx_wrap_np_data:
  cover property (@(posedge clk) fired[COVER_RX_WRAP_NP_DATA]);
  rx_wrap_cpl_header:
  cover property (@(posedge clk) fired[COVER_RX_WRAP_CPL_HEADER]);
  rx_wrap_cpl_data:
  cover property (@(posedge clk) fired[COVER_RX_WRAP_CPL_DATA]);
  tx_wrap_posted_header:
  cover property (@(posedge clk) fired[COVER_TX_WRAP_POSTED_HEADER]);
  tx_wrap_posted_data:
  cover property (@(posedge clk) fired[COVER_TX_WRAP_POSTED_DATA]);
  tx_wrap_np_header:
  cover property (@(posedge clk) fired[COVER_TX_WRAP_NP_HEADER]);
  tx_wrap_np_data:
  cover property (@(posedge clk) fired[COVER_TX_WRAP_NP_DATA]);
  tx_wrap_cpl_header:
  cover property (@(posedge clk) fired[COVER_TX_WRAP_CPL_HEADER]);
  tx_wrap_cpl_data:
  cover property (@(posedge clk) fired[COVER_TX_WRAP_CPL_DATA]);

  // Infinite completion credits
  infinite_cpl_credits:
  cover property (@(posedge clk) fired[COVER_INFINITE_CPL_CREDITS]);

  // Configuration under traffic
  bus_moved_under_traffic:
  cover property (@(posedge clk) fired[COVER_BUS_MOVED_UNDER_TRAFFIC]);
  window_moved_under_traffic:
  cover property (@(posedge clk) fired[COVER_WINDOW_MOVED_UNDER_TRAFFIC]);

  // Answers and routing
  peer_cpl_to_contained:
  cover property (@(posedge clk) fired[COVER_PEER_CPL_TO_CONTAINED]);
  answer_ur:
  cover property (@(posedge clk) fired[COVER_ANSWER_UR]);
  answer_ca:
  cover property (@(posedge clk) fired[COVER_ANSWER_CA]);
  type1_converted:
  cover property (@(posedge clk) fired[COVER_TYPE1_CONVERTED]);

  // Messages and MSI upstream
  message_err_cor:
  cover property (@(posedge clk) fired[COVER_MESSAGE_ERR_COR]);
  message_err_nonfatal:
  cover property (@(posedge clk) fired[COVER_MESSAGE_ERR_NONFATAL]);
  message_err_fatal:
  cover property (@(posedge clk) fired[COVER_MESSAGE_ERR_FATAL]);
  error_message_forwarded:
  cover property (@(posedge clk) fired[COVER_ERROR_MESSAGE_FORWARDED]);
  message_assert_intx:
  cover property (@(posedge clk) fired[COVER_MESSAGE_ASSERT_INTX]);
  message_deassert_intx:
  cover property (@(posedge clk) fired[COVER_MESSAGE_DEASSERT_INTX]);
  msi_write:
  cover property (@(posedge clk) fired[COVER_MSI_WRITE]);

  // Resets and link controls
  hot_reset:
  cover property (@(posedge clk) fired[COVER_HOT_RESET]);
  hot_reset_mid_traffic:
  cover property (@(posedge clk) fired[COVER_HOT_RESET_MID_TRAFFIC]);
  rst_n_mid_traffic:
  cover property (@(posedge clk) fired[COVER_RST_N_MID_TRAFFIC]);
  secondary_bus_reset:
  cover property (@(posedge clk) fired[COVER_SECONDARY_BUS_RESET]);
  link_disable:
  cover property (@(posedge clk) fired[COVER_LINK_DISABLE]);
  sop_first_cycle_up:
  cover property (@(posedge clk) fired[COVER_SOP_FIRST_CYCLE_UP]);

  // Receive faults
  rx_nullified:
  cover property (@(posedge clk) fired[COVER_RX_NULLIFIED]);
  rx_truncated:
  cover property (@(posedge clk) fired[COVER_RX_TRUNCATED]);
  malformed_type:
  cover property (@(posedge clk) fired[COVER_MALFORMED_TYPE]);
  malformed_length:
  cover property (@(posedge clk) fired[COVER_MALFORMED_LENGTH]);
  malformed_max_payload:
  cover property (@(posedge clk) fired[COVER_MALFORMED_MAX_PAYLOAD]);
  malformed_4kb_crossing:
  cover property (@(posedge clk) fired[COVER_MALFORMED_4KB_CROSSING]);
  poisoned_forwarded:
  cover property (@(posedge clk) fired[COVER_POISONED_FORWARDED]);
  overflow_upstream:
  cover property (@(posedge clk) fired[COVER_OVERFLOW_UPSTREAM]);

  // Stale TLPs and the reopen
  stale_answer_ur:
  cover property (@(posedge clk) fired[COVER_STALE_ANSWER_UR]);
  stale_answer_ca:
  cover property (@(posedge clk) fired[COVER_STALE_ANSWER_CA]);
  queue_window_either:
  cover property (@(posedge clk) fired[COVER_QUEUE_WINDOW_EITHER]);
  reopen_bound_checked:
  cover property (@(posedge clk) fired[COVER_REOPEN_BOUND_CHECKED]);
  intx_of_lost_link:
  cover property (@(posedge clk) fired[COVER_INTX_OF_LOST_LINK]);

  // Port signals
  tx_nullified_upstream:
  cover property (@(posedge clk) up_tx_valid && up_tx_ready && up_tx_eop && up_tx_nullify);
  tx_nullified_downstream:
  cover property (@(posedge clk) |(dn_tx_valid & dn_tx_ready & dn_tx_eop & dn_tx_nullify));
  hot_reset_asserted:
  cover property (@(posedge clk) upstream_was_up && |(dn_hot_reset & ~hot_reset_last));
  link_disable_asserted:
  cover property (@(posedge clk) upstream_was_up && |(dn_link_disable & ~link_disable_last));

endmodule
