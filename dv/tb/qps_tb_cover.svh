// Cover point events

typedef enum int {
  COVER_RELAXED_CPL_PASSES_POSTED,
  COVER_ID_BASED_PASSES_POSTED,
  COVER_CONFIG_WRITE_CPL_PASSES_POSTED,
  COVER_POSTED_PASSES_STALLED_NP,
  COVER_POSTED_PASSES_NP,
  COVER_POSTED_PASSES_CPL,
  COVER_NP_AND_CPL_REORDERED,
  COVER_CONTAIN_SURPRISE_DOWN,
  COVER_CONTAIN_POISONED_WRITE,
  COVER_CONTAIN_OVERFLOW,
  COVER_CONTAIN_MALFORMED,
  COVER_CONTAIN_STALL,
  COVER_TWO_TRIGGERS_ONE_CYCLE,
  COVER_TRIGGER_MID_DRAIN,
  COVER_LINK_DOWN_WRITE_TO_DRIVE,
  COVER_LINK_DOWN_WRITE_FROM_DRIVE,
  COVER_RX_WRAP_POSTED_HEADER,
  COVER_RX_WRAP_POSTED_DATA,
  COVER_RX_WRAP_NP_HEADER,
  COVER_RX_WRAP_NP_DATA,
  COVER_RX_WRAP_CPL_HEADER,
  COVER_RX_WRAP_CPL_DATA,
  COVER_TX_WRAP_POSTED_HEADER,
  COVER_TX_WRAP_POSTED_DATA,
  COVER_TX_WRAP_NP_HEADER,
  COVER_TX_WRAP_NP_DATA,
  COVER_TX_WRAP_CPL_HEADER,
  COVER_TX_WRAP_CPL_DATA,
  COVER_INFINITE_CPL_CREDITS,
  COVER_BUS_MOVED_UNDER_TRAFFIC,
  COVER_WINDOW_MOVED_UNDER_TRAFFIC,
  COVER_PEER_CPL_TO_CONTAINED,
  COVER_ANSWER_UR,
  COVER_ANSWER_CA,
  COVER_TYPE1_CONVERTED,
  COVER_MESSAGE_ERR_COR,
  COVER_MESSAGE_ERR_NONFATAL,
  COVER_MESSAGE_ERR_FATAL,
  COVER_ERROR_MESSAGE_FORWARDED,
  COVER_MESSAGE_ASSERT_INTX,
  COVER_MESSAGE_DEASSERT_INTX,
  COVER_MSI_WRITE,
  COVER_HOT_RESET,
  COVER_HOT_RESET_MID_TRAFFIC,
  COVER_RST_N_MID_TRAFFIC,
  COVER_SECONDARY_BUS_RESET,
  COVER_LINK_DISABLE,
  COVER_SOP_FIRST_CYCLE_UP,
  COVER_RX_NULLIFIED,
  COVER_RX_TRUNCATED,
  COVER_MALFORMED_TYPE,
  COVER_MALFORMED_LENGTH,
  COVER_MALFORMED_MAX_PAYLOAD,
  COVER_MALFORMED_4KB_CROSSING,
  COVER_POISONED_FORWARDED,
  COVER_OVERFLOW_UPSTREAM,
  COVER_STALE_ANSWER_UR,
  COVER_STALE_ANSWER_CA,
  COVER_QUEUE_WINDOW_EITHER,
  COVER_REOPEN_BOUND_CHECKED,
  COVER_INTX_OF_LOST_LINK,
  NUM_COVERS
} cover_e;

class qps_cover;

  // Events per point, sampled by the cover module every clock
  static int unsigned count[NUM_COVERS];
  static longint up_cycle[NUM_PORTS];

  static function void hit(cover_e point);
    count[point]++;
  endfunction

  // Permitted passes, by the scoreboard's kind
  static function void ordering_pass(int kind);
    case (kind)
      PASS_RELAXED_CPL: hit(COVER_RELAXED_CPL_PASSES_POSTED);
      PASS_ID_BASED: hit(COVER_ID_BASED_PASSES_POSTED);
      PASS_CONFIG_WRITE_CPL: hit(COVER_CONFIG_WRITE_CPL_PASSES_POSTED);
      PASS_POSTED_STALLED_NP: hit(COVER_POSTED_PASSES_STALLED_NP);
      PASS_POSTED_NP: hit(COVER_POSTED_PASSES_NP);
      PASS_POSTED_CPL: hit(COVER_POSTED_PASSES_CPL);
      PASS_NP_CPL: hit(COVER_NP_AND_CPL_REORDERED);
      default: ;
    endcase
  endfunction

  // Containment trigger as the model takes it
  static function void trigger(qps_model model, int port, int which, longint cycle);
    if (port == 0) begin
      if (which == TRIGGER_OVERFLOW) hit(COVER_OVERFLOW_UPSTREAM);
      return;
    end
    if (!model.ctn_control(port, which)) return;

    // Count a second trigger of a contained port in its first cycle or during its drain
    if (model.contained[port]) begin
      if (model.trigger_cycle[port] == cycle) hit(COVER_TWO_TRIGGERS_ONE_CYCLE);
      else if (cycle > model.trigger_cycle[port] && cycle <= model.trigger_cycle[port] + 256)
        hit(COVER_TRIGGER_MID_DRAIN);
      return;
    end
    case (which)
      TRIGGER_SURPRISE: hit(COVER_CONTAIN_SURPRISE_DOWN);
      TRIGGER_POISON: hit(COVER_CONTAIN_POISONED_WRITE);
      TRIGGER_OVERFLOW: hit(COVER_CONTAIN_OVERFLOW);
      TRIGGER_MALFORMED: hit(COVER_CONTAIN_MALFORMED);
      TRIGGER_STALL: hit(COVER_CONTAIN_STALL);
      default: ;
    endcase
  endfunction

  // TRIGGER field of QPS_CTN_STS read back with more than one bit set
  static function void config_read(int offset, bit [2:0] status, bit [31:0] data);
    if (offset != REG_CTN_STS || status != CPL_SC) return;
    if ($countones(data[5:1]) > 1) hit(COVER_TWO_TRIGGERS_ONE_CYCLE);
  endfunction

  // Find the first malformed rule a TLP broke
  static function void malformed(qps_tlp tlp, int frame_dwords, int max_payload, bit bad_type);
    int dwords = (tlp.length == 0) ? 1024 : int'(tlp.length);
    int expected = tlp.header_dwords() + (tlp.has_data() ? dwords : 0) + (tlp.td ? 1 : 0);
    if (bad_type) hit(COVER_MALFORMED_TYPE);
    else if (frame_dwords != expected) hit(COVER_MALFORMED_LENGTH);
    else if (tlp.has_data() && 4 * dwords > max_payload) hit(COVER_MALFORMED_MAX_PAYLOAD);
    else if ((tlp.is_mem() || tlp.is_atomic()) && int'(tlp.address[11:0]) + 4 * dwords > 4096)
      hit(COVER_MALFORMED_4KB_CROSSING);
  endfunction

  // Poisoned TLP that the switch still forwards
  static function void finished(qps_expect item, qps_tlp tlp);
    if (!tlp.ep) return;
    foreach (item.alts[a]) if (item.alts[a].kind == OUT_FORWARD) hit(COVER_POISONED_FORWARDED);
  endfunction

  // Completion from a drive toward another drive whose port is contained
  static function void closed_outcome(qps_model model, int source, int target, qps_tlp tlp);
    if (tlp == null || source == 0 || target == 0) return;
    if (tlp.is_cpl() && model.contained[target]) hit(COVER_PEER_CPL_TO_CONTAINED);
  endfunction

  // Request toward a closed port that can be stale, by the status it would be answered with
  static function void stale_answer(bit [2:0] status);
    if (status == CPL_CA) hit(COVER_STALE_ANSWER_CA);
    else hit(COVER_STALE_ANSWER_UR);
  endfunction

  // Configuration write taking effect
  static function void register_write(qps_model model, qps_cfg_write write);
    bit [31:0] old = model.regs[write.bridge].read(write.offset);
    bit [31:0] mask = {{8{write.be[3]}}, {8{write.be[2]}}, {8{write.be[1]}}, {8{write.be[0]}}};
    bit changed = ((old ^ write.data) & mask) != 0;
    case (write.offset)
      REG_BUS: if (changed && traffic(model.sb)) hit(COVER_BUS_MOVED_UNDER_TRAFFIC);
      REG_MEMORY, REG_PREFETCH, REG_PREFETCH_BASE_UPPER, REG_PREFETCH_LIMIT_UPPER:
      if (changed && traffic(model.sb)) hit(COVER_WINDOW_MOVED_UNDER_TRAFFIC);
      REG_BRIDGE_CONTROL: if (write.be[2] && write.data[22] && !old[22]) hit(COVER_SECONDARY_BUS_RESET);
      REG_LINK_CONTROL:
      if (write.bridge != 0 && write.be[0] && write.data[4] && !old[4]) hit(COVER_LINK_DISABLE);
      default: ;
    endcase
  endfunction

  // Any ingress TLP other than a configuration request still expected
  static function bit traffic(qps_scoreboard sb);
    foreach (sb.pending[i])
    if (sb.pending[i].source >= 0 && sb.pending[i].ingress != null && !sb.pending[i].ingress.is_cfg())
      return 1'b1;
    return 1'b0;
  endfunction

  static function void upstream_down(qps_scoreboard sb);
    hit(COVER_HOT_RESET);
    if (traffic(sb)) hit(COVER_HOT_RESET_MID_TRAFFIC);
  endfunction

  static function void reset_asserted(qps_env env);
    bit busy = traffic(env.sb);
    for (int p = 0; p < NUM_PORTS; p++) if (env.dll[p].rx.current != null) busy = 1'b1;
    if (busy) hit(COVER_RST_N_MID_TRAFFIC);
  endfunction

  // Delivered TLP and the outcome it met
  static function void delivered(int port, qps_expect item, qps_outcome outcome);
    qps_tlp tlp = outcome.tlp;
    if (tlp == null) return;
    if (outcome.kind == OUT_FORWARD) begin
      if (item.ingress != null && item.ingress.is_cfg1() && tlp.is_cfg0()) hit(COVER_TYPE1_CONVERTED);
      if (port == 0 && tlp.is_msg() && tlp.msg_code inside {MSG_ERR_COR, MSG_ERR_NONFATAL,
                                                              MSG_ERR_FATAL})
        hit(COVER_ERROR_MESSAGE_FORWARDED);
      return;
    end
    if (outcome.kind != OUT_ANSWER) return;
    if (tlp.is_cpl() && tlp.status == CPL_UR) hit(COVER_ANSWER_UR);
    if (tlp.is_cpl() && tlp.status == CPL_CA) hit(COVER_ANSWER_CA);
    if (port != 0 || item.source != SOURCE_SWITCH) return;
    if (tlp.is_mem_write()) hit(COVER_MSI_WRITE);
    if (!tlp.is_msg()) return;
    case (tlp.msg_code)
      MSG_ERR_COR: hit(COVER_MESSAGE_ERR_COR);
      MSG_ERR_NONFATAL: hit(COVER_MESSAGE_ERR_NONFATAL);
      MSG_ERR_FATAL: hit(COVER_MESSAGE_ERR_FATAL);
      default:
      if (tlp.msg_code >= MSG_ASSERT_INTA && tlp.msg_code < MSG_DEASSERT_INTA)
        hit(COVER_MESSAGE_ASSERT_INTX);
      else if (tlp.msg_code >= MSG_DEASSERT_INTA && tlp.msg_code < MSG_DEASSERT_INTA + 4)
        hit(COVER_MESSAGE_DEASSERT_INTX);
    endcase
  endfunction

  // Counter wraps, by direction and class. The switch receives on rx and consumes on tx.
  static function void credits_counted(bit transmit, int kind, int header_before, int header_after,
                                       int data_before, int data_after);
    cover_e first = transmit ? COVER_TX_WRAP_POSTED_HEADER : COVER_RX_WRAP_POSTED_HEADER;
    if (header_after < header_before) hit(cover_e'(first + 2 * kind));
    if (data_after < data_before) hit(cover_e'(first + 2 * kind + 1));
  endfunction

  // TLP sent to a partner that advertised infinite completion credits
  static function void infinite_credits(int kind, int header_init);
    if (kind == CLASS_CPL && header_init == 0) hit(COVER_INFINITE_CPL_CREDITS);
  endfunction

  // Link-down at a drive while a 512-byte write toward it is on the wire
  static function void transmit_cut(int port, bit open_frame, byte_q_t bytes);
    qps_tlp header;
    if (port == 0 || !open_frame || bytes.size() < 16) return;
    header = qps_tlp::from_bytes(bytes);
    if (header.is_mem_write() && header.payload_dwords() == 128) hit(COVER_LINK_DOWN_WRITE_TO_DRIVE);
  endfunction

  static function void link_changed(int port, bit up);
    if (up) up_cycle[port] = qps_report::cycle;
  endfunction

  static function void rx_started(int port, qps_rx_item item);
    if (up_cycle[port] == item.start_cycle) hit(COVER_SOP_FIRST_CYCLE_UP);
  endfunction

  // A 512-byte write from a drive cut by its link-down while another port sends it on
  static function void rx_finished(qps_env env, int port, qps_rx_item item);
    byte_q_t bytes;
    int size;
    if (item.nullify) hit(COVER_RX_NULLIFIED);
    if (item.truncated) hit(COVER_RX_TRUNCATED);
    if (port == 0 || !item.aborted || item.beat_cycles.size() == 0 || env.dll[port].link_up) return;
    if (!item.tlp.is_mem_write() || item.tlp.payload_dwords() != 128) return;
    bytes = item.tlp.to_bytes();
    size  = 4 * item.tlp.header_dwords();
    for (int p = 0; p < NUM_PORTS; p++) begin
      qps_dll_tx tx = env.dll[p].tx;
      bit same = (p != port) && tx.in_frame && !tx.frame_cut && tx.bytes.size() >= size;
      for (int i = 0; same && i < size; i++) same = (tx.bytes[i] == bytes[i]);
      if (same) hit(COVER_LINK_DOWN_WRITE_FROM_DRIVE);
    end
  endfunction
endclass
