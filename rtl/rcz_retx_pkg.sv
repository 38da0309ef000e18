// Retransmission tracker types
package rcz_retx_pkg;
  import rcz_pkg::*;

  // Completions one op can emit, the most a WQE started event carries
  localparam int GROUP_WQES = WQE_PER_START;
  localparam int GROUP_COUNT_W = $clog2(GROUP_WQES + 1);

  // Ring pointers run modulo 128 and index the ring with their low bits
  localparam int POS_W = 7;
  localparam int TIMER_SEQ_W = 6;

  // Reads outstanding per QP, which max_rd_atomic keeps at 16 or fewer. Read ordinals run
  // modulo twice that, so a full table and an empty one differ.
  localparam int READS_MAX = 16;
  localparam int ORDINAL_W = $clog2(READS_MAX) + 1;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [ORDINAL_W-1:0] ordinal_t;
  typedef logic [GROUP_WQES-1:0] group_mask_t;
  typedef ordinal_t [GROUP_WQES-1:0] ordinals_t;
  typedef addr_t [GROUP_WQES-1:0] addresses_t;
  typedef logic [TIMER_SEQ_W-1:0] timer_seq_t;
  typedef logic [TIMER_DEADLINE_W-1:0] deadline_t;
  typedef logic [GROUP_COUNT_W-1:0] group_count_t;

  typedef enum logic [2:0] {
    OP_CFG = 3'd0,
    OP_START = 3'd1,
    OP_RSP = 3'd2,
    OP_TIMER = 3'd3,
    OP_DRAIN = 3'd4,
    OP_HOST_ERR = 3'd5,
    OP_FLUSH = 3'd6
  } op_kind_e;

  typedef enum logic [2:0] {
    RSP_ACK      = 3'd0,
    RSP_ACK_DATA = 3'd1,
    RSP_NAK_SEQ  = 3'd2,
    RSP_NAK_RNR  = 3'd3,
    RSP_NAK_ERR  = 3'd4,
    RSP_READ     = 3'd5,
    RSP_OTHER    = 3'd6
  } rsp_kind_e;

  // Ring opcodes share their codes with the completion opcodes
  typedef enum logic [1:0] {
    RING_SEND  = 2'd0,
    RING_WRITE = 2'd1,
    RING_READ  = 2'd2
  } ring_opcode_e;

  typedef enum logic [1:0] {
    TIMER_KEEP    = 2'd0,
    TIMER_STOP    = 2'd1,
    TIMER_ARM_ACK = 2'd2,
    TIMER_ARM_RNR = 2'd3
  } timer_action_e;

  // One WQE of a started, flush or rebind event
  typedef struct packed {
    slot_t        slot;
    wqe_idx_t     wqe_idx;
    psn_t         first_psn;
    ring_opcode_e opcode;
    len_t         length;
    addr_t        local_addr;
  } start_entry_t;

  // An op as it travels the pipeline
  typedef struct packed {
    op_kind_e                      kind;
    qpn_t                          qpn;
    gen_t                          gen;
    tag_t                          tag;
    psn_t                          psn;
    psn_t                          x;
    psn_t                          x_next;
    logic [7:0]                    opcode;
    logic [7:0]                    syndrome;
    msn_t                          msn;
    pkt_len_t                      payload_length;
    rsp_kind_e                     rsp;
    wc_status_e                    nak_status;
    err_cause_e                    nak_cause;
    logic                          lsn_valid;
    msn_t                          lsn_candidate;
    logic                          start_flush;
    logic                          start_rebind;
    logic                          start_give_back;
    logic                          start_fail;
    epoch_t                        start_epoch;
    wc_status_e                    flush_status;
    group_count_t                  start_count;
    start_entry_t [GROUP_WQES-1:0] start_entries;
    psn_t                          start_last_packets;
    psn_t                          start_next_psn;
    cfg_kind_e                     cfg_kind;
    qp_state_e                     cfg_state;
    logic [4:0]                    cfg_timeout;
    logic [2:0]                    cfg_retry_cnt;
    logic [2:0]                    cfg_rnr_retry;
    pmtu_e                         cfg_pmtu;
    logic [3:0]                    cfg_sq_log_size;
    psn_t                          cfg_sq_psn;
    wqe_idx_t                      cfg_started_end;
    logic                          flush_open;
    tag_t                          flush_stamp;
    timer_seq_t                    timer_seq;
    logic                          timer_rnr;
  } op_t;

  // Fixed part of a PSN slice row; the first PSNs of the ring follow it
  typedef struct packed {
    gen_t      gen;
    qp_state_e state;
    pos_t      tail;
    psn_t      next_psn;
  } psn_state_t;

  // Fixed part of a state slice row; the ring entries follow it
  typedef struct packed {
    gen_t       gen;
    qp_state_e  state;
    logic [4:0] timeout;
    logic [2:0] retry_cnt;
    logic [2:0] rnr_retry;
    pmtu_e      pmtu;
    logic [3:0] sq_log_size;
    pos_t       head;
    wqe_idx_t   next_wqe;
    psn_t       una;
    logic [2:0] retry_left;
    logic [2:0] rnr_left;
    msn_t       lsn;
    logic       rewind_pending;
    logic       rnr_wait;
    epoch_t     bind_epoch;
    psn_t       rewind_psn;
    logic       read_valid;
    pos_t       read_pos;
    psn_t       read_psn;
    ordinal_t   read_ordinal;
    ordinal_t   read_next_ordinal;
    logic       failed;
    pos_t       fail_pos;
    wc_status_e fail_status;
    logic       flush_reported;
    logic       flush_wait;
    logic       flush_queued;
    logic       drain_queued;
    logic       sqd_wait;
    wqe_idx_t   sqd_end;
    logic       timer_armed;
    logic       timer_rnr;
    timer_seq_t timer_seq;
  } track_state_t;

  typedef struct packed {
    slot_t        slot;
    logic         bound;
    ring_opcode_e opcode;
    wqe_idx_t     wqe_idx;
    len_t         length;
  } track_entry_t;

  // Completions of one op, oldest first
  typedef struct packed {
    wqe_idx_t   wqe_idx;
    logic [7:0] opcode;
    wc_status_e status;
    len_t       byte_len;
    tag_t       tag;
  } group_entry_t;

  typedef struct packed {
    qpn_t                          qpn;
    gen_t                          gen;
    logic [3:0]                    sq_log_size;
    group_count_t                  count;
    group_entry_t [GROUP_WQES-1:0] entries;
  } cpl_group_t;

  typedef struct packed {
    qpn_t qpn;
    gen_t gen;
    psn_t psn;
  } drain_op_t;

  typedef struct packed {
    qpn_t       qpn;
    timer_seq_t seq;
    logic       rnr;
  } timer_event_t;

  typedef struct packed {
    logic       armed;
    logic       rnr;
    timer_seq_t seq;
    deadline_t  deadline;
  } timer_entry_t;

  // Everything the state stage decided, for the output stages
  typedef struct packed {
    qpn_t           qpn;
    gen_t           gen;
    pmtu_e          pmtu;
    logic           disp_valid;
    disp_kind_e     disp_kind;
    gen_t           disp_gen;
    tag_t           disp_tag;
    logic           disp_read;
    ordinal_t       disp_ordinal;
    psn_t           disp_psn;
    psn_t           disp_first;
    logic           progress_valid;
    psn_t           una;
    logic           oldest_valid;
    wqe_idx_t       oldest_wqe;
    psn_t           oldest_first;
    group_count_t   done_count;
    group_count_t   done_reads;
    msn_t           lsn;
    logic           rnr_wait;
    epoch_t         bind_epoch;
    logic           idle;
    logic           rewind_valid;
    logic           rewind_release;
    logic           rewind_give_back;
    rewind_reason_e rewind_reason;
    wqe_idx_t       rewind_wqe;
    slot_t          rewind_slot;
    psn_t           rewind_psn;
    psn_t           rewind_first;
    logic           group_valid;
    cpl_group_t     group;
    logic           err_valid;
    err_cause_e     err_cause;
    logic           drain_valid;
    psn_t           drain_psn;
    logic           timer_write;
    logic           timer_armed;
    logic           timer_rnr;
    timer_seq_t     timer_seq;
    logic [4:0]     timer_code;
    logic           drained_valid;
    logic           flushed_valid;
    logic           flushq_valid;
    logic           count_retransmit;
    logic           count_timeout;
    logic           count_rnr_nak;
    logic           count_seq_nak;
    logic           count_stale;
  } track_result_t;

  // Bytes in a packet of a PMTU
  function automatic pkt_len_t pmtu_bytes(input pmtu_e pmtu);
    case (pmtu)
      PMTU_256:  return pkt_len_t'(256);
      PMTU_512:  return pkt_len_t'(512);
      PMTU_1024: return pkt_len_t'(1024);
      PMTU_2048: return pkt_len_t'(2048);
      default:   return pkt_len_t'(4096);
    endcase
  endfunction

  // Payload bytes of a message's last packet
  function automatic pkt_len_t last_packet_bytes(input len_t length, input pmtu_e pmtu);
    logic [11:0] remainder;
    case (pmtu)
      PMTU_256:  remainder = {4'd0, length[7:0]};
      PMTU_512:  remainder = {3'd0, length[8:0]};
      PMTU_1024: remainder = {2'd0, length[9:0]};
      PMTU_2048: remainder = {1'd0, length[10:0]};
      default:   remainder = length[11:0];
    endcase
    if (length == '0) return '0;
    if (remainder == '0) return pmtu_bytes(pmtu);
    return pkt_len_t'(remainder);
  endfunction

  // 24-bit message sequence compare, a strictly before b
  function automatic logic msn_lt(input msn_t a, input msn_t b);
    msn_t distance;
    distance = msn_t'(a - b);
    return distance[MSN_W-1];
  endfunction

  // Deadline reached, modulo the tick counter width
  function automatic logic deadline_reached(input deadline_t now, input deadline_t deadline);
    deadline_t distance;
    distance = deadline_t'(now - deadline);
    return !distance[TIMER_DEADLINE_W-1];
  endfunction

endpackage
