// Responder internal types
package rcz_resp_pkg;

  import rcz_pkg::*;

  // Read jobs tracked per QP, duplicates included
  localparam int READ_RING = 32;
  localparam int READ_PTR_W = $clog2(READ_RING) + 1;
  localparam int READ_COUNT_W = 5;

  // Path MTU codes 1 to 5, indexed from 0
  localparam int PMTU_CODES = 5;

  // Request ring index, wide enough for any ring depth up to 16
  localparam int RING_INDEX_W = 4;

  // Message in progress on the responder side
  typedef enum logic [1:0] {
    MSG_NONE  = 2'd0,
    MSG_SEND  = 2'd1,
    MSG_WRITE = 2'd2
  } msg_e;

  // Receive WQE cache entry state
  typedef enum logic [1:0] {
    SLOT_EMPTY    = 2'd0,
    SLOT_FETCHING = 2'd1,
    SLOT_FULL     = 2'd2,
    SLOT_ERROR    = 2'd3
  } slot_state_e;

  // NAK waiting to be sent
  typedef enum logic [2:0] {
    PEND_NONE    = 3'd0,
    PEND_SEQ     = 3'd1,
    PEND_RNR     = 3'd2,
    PEND_INVALID = 3'd3,
    PEND_ACCESS  = 3'd4
  } pend_nak_e;

  // Operations of the responder slice
  typedef enum logic [2:0] {
    KIND_REQUEST   = 3'd0,
    KIND_FETCH     = 3'd1,
    KIND_READ_DONE = 3'd2,
    KIND_DOORBELL  = 3'd3,
    KIND_CONFIG    = 3'd4,
    KIND_ACK       = 3'd5,
    KIND_FLUSH     = 3'd6
  } op_kind_e;

  typedef struct packed {
    slot_state_e state;
    addr_t       addr;
    len_t        length;
  } rq_slot_t;

  // Responder slice row
  typedef struct packed {
    gen_t                    gen;
    qp_state_e               state;
    access_t access;
    pmtu_e                   pmtu;
    logic [4:0]              min_rnr_timer;
    logic [4:0]              max_dest_rd_atomic;
    pd_t                     pd;
    addr_t                   rq_base;
    logic [3:0]              rq_log_size;
    tag_t                    flush_tag;
    psn_t                    epsn;
    msn_t                    msn;
    logic                    silent;
    logic                    fatal;
    msg_e                    msg;
    addr_t                   cursor_base;
    len_t                    cursor_offset;
    len_t                    remaining;
    wqe_idx_t                rq_pi;
    wqe_idx_t                rq_ci;
    rq_slot_t [1:0]          slots;
    logic [READ_RING-1:0]    read_new;
    logic [READ_PTR_W-1:0]   read_issued;
    logic [READ_PTR_W-1:0]   read_done;
    logic [READ_COUNT_W-1:0] read_new_count;
    logic                    ack_pending;
    logic                    ack_fresh;
    pend_nak_e               nak;
    logic                    nak_fresh;
    logic                    ack_queued;
    tag_t                    ack_tag;
    logic                    snap_valid;
    pend_nak_e               snap_nak;
    psn_t                    snap_epsn;
    msn_t                    snap_msn;
    logic                    flush_queued;
  } resp_row_t;

  // Request as the modify stage needs it, decoded and checked against its memory region
  typedef struct packed {
    tag_t                  tag;
    gen_t                  gen;
    psn_t                  psn;
    len_t                  reth_length;
    pkt_len_t              payload_length;
    logic                  is_send;
    logic                  is_write;
    logic                  is_read;
    logic                  is_bad;
    logic                  first;
    logic                  last;
    psn_t [PMTU_CODES-1:0] psn_next;
    logic [PMTU_CODES-1:0] pay_full;
    logic [PMTU_CODES-1:0] pay_fits;
    logic [PMTU_CODES-1:0] reth_above;
    logic                  pay_zero;
    logic                  reth_zero;
    logic                  reth_equal_pay;
    logic                  read_too_long;
    len_t                  reth_after_first;
    logic                  mr_ok;
    pd_t                   mr_pd;
    access_t               mr_access;
    addr_t                 host_addr;
  } req_info_t;

  // One slice operation in flight
  typedef struct packed {
    op_kind_e                kind;
    qpn_t                    qpn;
    gen_t                    gen;
    logic [RING_INDEX_W-1:0] slot;
    logic                    epoch;
    tag_t                    tag;
    tag_t                    flush_stamp;
    wqe_idx_t                wqe_idx;
    addr_t                   wqe_addr;
    len_t                    wqe_length;
    logic                    error;
    logic                    reset_marked;
    logic                    aged;
  } resp_op_t;

  // Fetch command for one or two consecutive receive WQEs
  typedef struct packed {
    qpn_t       qpn;
    gen_t       gen;
    wqe_idx_t   first;
    logic       two;
    addr_t      rq_base;
    logic [3:0] rq_log_size;
  } fetch_cmd_t;

  // Effects of one operation, registered after the modify stage
  typedef struct packed {
    logic       valid;
    op_kind_e   kind;
    qpn_t       qpn;
    gen_t       gen;
    logic       disp_valid;
    disp_kind_e disp_kind;
    tag_t       disp_tag;
    addr_t      disp_base;
    len_t       disp_offset;
    logic       cmp_valid;
    tag_t       cmp_tag;
    wqe_idx_t   cmp_wqe_idx;
    wc_status_e cmp_status;
    len_t       cmp_byte_len;
    logic       job_valid;
    tag_t       job_tag;
    psn_t       job_psn;
    addr_t      job_addr;
    len_t       job_length;
    pmtu_e      job_pmtu;
    msn_t       job_msn;
    wqe_idx_t   job_rq_free;
    logic       ackq_valid;
    tag_t       ackq_tag;
    logic       ackq_stamp;
    logic       ack_valid;
    pend_nak_e  ack_nak;
    psn_t       ack_epsn;
    msn_t       ack_msn;
    wqe_idx_t   ack_rq_pi;
    wqe_idx_t   ack_rq_ci;
    logic [4:0] ack_rnr_timer;
    logic       fetch_valid;
    fetch_cmd_t fetch;
    logic       err_valid;
    err_cause_e err_cause;
    logic       flushq_valid;
    logic       count_seq_nak;
    logic       count_rnr_nak;
    logic       count_dup_request;
    logic       count_ack;
    logic       count_dup_read;
    logic       count_stale;
  } resp_fx_t;

endpackage
