// Rochlitz-RDMA shared definitions
package rcz_pkg;

  // Build parameters and their ranges
  localparam int NUM_QP_DEFAULT = 1024;
  localparam int NUM_QP_MIN = 64;
  localparam int NUM_QP_MAX = 4096;
  localparam int PMTU_MAX_DEFAULT = 4096;
  localparam int PMTU_MAX_MIN = 256;
  localparam int PMTU_MAX_MAX = 4096;
  localparam int WQE_INFLIGHT_DEFAULT = 16;
  localparam int WQE_INFLIGHT_MIN = 4;
  localparam int WQE_INFLIGHT_MAX = 64;

  // Proofs shrink the PSN space through this macro
`ifdef RCZ_PSN_W
  localparam int PSN_W = `RCZ_PSN_W;
`else
  localparam int PSN_W = 24;
`endif
  localparam int WINDOW_PKTS = (PSN_W >= 8) ? 64 : (1 << (PSN_W - 2));

  localparam int POOL_SLOTS = 256;
  localparam int NUM_MR = 1024;
  localparam int ROB_BYTES = 16384;
  localparam int RX_BUF_BYTES = 16384;
  localparam int RD_IDS = 16;

  // Widths carried in every struct, sized for the top of each range
  localparam int QPN_W = 12;
  localparam int BTH_QPN_W = 24;
  localparam int WIRE_PSN_W = 24;
  localparam int GEN_W = 8;
  localparam int TAG_W = 16;
  localparam int EPOCH_W = 4;
  localparam int SLOT_W = $clog2(POOL_SLOTS);
  localparam int WQE_IDX_W = 16;
  localparam int MSN_W = 24;
  localparam int ADDR_W = 64;
  localparam int DATA_W = 512;
  localparam int KEEP_W = DATA_W / 8;
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int LEN_W = 32;
  localparam int PKT_LEN_W = 13;
  localparam int PD_W = 16;
  localparam int MR_IDX_W = $clog2(NUM_MR);
  localparam int JOB_W = 5;
  localparam int RD_TAG_W = 16;
  localparam int CNT_W = 32;
  localparam int WQE_PER_START = 4;
  localparam int ACK_OWED_W = 8;

  typedef logic [QPN_W-1:0] qpn_t;
  typedef logic [PSN_W-1:0] psn_t;
  typedef logic [WIRE_PSN_W-1:0] wire_psn_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [WQE_IDX_W-1:0] wqe_idx_t;
  typedef logic [MSN_W-1:0] msn_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [KEEP_W-1:0] keep_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [PKT_LEN_W-1:0] pkt_len_t;
  typedef logic [PD_W-1:0] pd_t;
  typedef logic [JOB_W-1:0] job_t;

  // ---------------------------------------------------------------------------
  // Modular PSN arithmetic
  // ---------------------------------------------------------------------------

  function automatic psn_t psn_add(input psn_t psn, input psn_t count);
    return psn_t'(psn + count);
  endfunction

  // Distance from b forward to a
  function automatic psn_t psn_diff(input psn_t a, input psn_t b);
    return psn_t'(a - b);
  endfunction

  // a strictly before b within half the PSN space
  function automatic logic psn_lt(input psn_t a, input psn_t b);
    psn_t distance;
    distance = psn_t'(a - b);
    return distance[PSN_W-1];
  endfunction

  function automatic logic psn_le(input psn_t a, input psn_t b);
    return psn_lt(a, b) || (a == b);
  endfunction

  // psn inside [base, base + size)
  function automatic logic psn_in_window(input psn_t psn, input psn_t base, input psn_t size);
    return psn_t'(psn - base) < size;
  endfunction

  typedef enum logic [1:0] {
    PSN_EXPECTED  = 2'd0,
    PSN_DUPLICATE = 2'd1,
    PSN_AHEAD     = 2'd2
  } psn_class_e;

  // Responder check against the expected PSN
  function automatic psn_class_e psn_classify(input psn_t psn, input psn_t expected);
    psn_t distance;
    distance = psn_t'(psn - expected);
    if (distance == '0) return PSN_EXPECTED;
    if (distance[PSN_W-1]) return PSN_DUPLICATE;
    return PSN_AHEAD;
  endfunction

  // ---------------------------------------------------------------------------
  // Tag order (receive arrival tags and drain tag)
  // ---------------------------------------------------------------------------

  // True once the drain has moved past tag. Tags between the drain pointer and the next
  // arrival tag are still pending; a half-space compare would misjudge a tag that waited
  // while more than half the tag space drained. The answer holds only while the tag is
  // younger than 65,536 arrivals, so a tag held longer must have been marked passed before.
  function automatic logic tag_passed(input tag_t tag, input tag_t drain_next,
                                      input tag_t arrival_next);
    return tag_t'(tag - drain_next) >= tag_t'(arrival_next - drain_next);
  endfunction

  // Every tag not yet drained holds a receive buffer beat, so a tag that lies more than this
  // many arrivals behind arrival_next has drained
  localparam int TAG_SPAN = RX_BUF_BYTES / BEAT_BYTES;
  localparam int TAG_TICK_BIT = $clog2(TAG_SPAN);

  // ---------------------------------------------------------------------------
  // Wire encodings
  // ---------------------------------------------------------------------------

  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [15:0] ROCE_UDP_PORT = 16'd4791;
  localparam logic [15:0] DEFAULT_PKEY = 16'hFFFF;
  localparam int ETH_HDR_BYTES = 14;
  localparam int IPV4_HDR_BYTES = 20;
  localparam int UDP_HDR_BYTES = 8;
  localparam int BTH_BYTES = 12;
  localparam int RETH_BYTES = 16;
  localparam int AETH_BYTES = 4;
  localparam int ICRC_BYTES = 4;
  localparam int BASE_HDR_BYTES = ETH_HDR_BYTES + IPV4_HDR_BYTES + UDP_HDR_BYTES + BTH_BYTES;

  // Cycles from a last beat at the ICRC engine to its result
  localparam int ICRC_LATENCY = 5;

  // BTH opcodes, RC transport
  typedef enum logic [7:0] {
    OP_SEND_FIRST       = 8'h00,
    OP_SEND_MIDDLE      = 8'h01,
    OP_SEND_LAST        = 8'h02,
    OP_SEND_ONLY        = 8'h04,
    OP_WRITE_FIRST      = 8'h06,
    OP_WRITE_MIDDLE     = 8'h07,
    OP_WRITE_LAST       = 8'h08,
    OP_WRITE_ONLY       = 8'h0A,
    OP_READ_REQUEST     = 8'h0C,
    OP_READ_RESP_FIRST  = 8'h0D,
    OP_READ_RESP_MIDDLE = 8'h0E,
    OP_READ_RESP_LAST   = 8'h0F,
    OP_READ_RESP_ONLY   = 8'h10,
    OP_ACKNOWLEDGE      = 8'h11
  } bth_opcode_e;

  localparam logic [2:0] BTH_TRANSPORT_RC = 3'b000;

  function automatic logic opcode_is_rc(input logic [7:0] opcode);
    return (opcode & 8'hE0) == {BTH_TRANSPORT_RC, 5'd0};
  endfunction

  function automatic logic opcode_is_request(input logic [7:0] opcode);
    return opcode_is_rc(opcode) && (opcode[4:0] <= 5'h0C);
  endfunction

  function automatic logic opcode_is_response(input logic [7:0] opcode);
    return opcode_is_rc(opcode) && (opcode[4:0] >= 5'h0D) && (opcode[4:0] <= 5'h12);
  endfunction

  function automatic logic opcode_has_reth(input logic [7:0] opcode);
    return (opcode == OP_WRITE_FIRST) || (opcode == OP_WRITE_ONLY) || (opcode == OP_READ_REQUEST);
  endfunction

  function automatic logic opcode_has_aeth(input logic [7:0] opcode);
    return (opcode == OP_READ_RESP_FIRST) || (opcode == OP_READ_RESP_LAST) ||
        (opcode == OP_READ_RESP_ONLY) || (opcode == OP_ACKNOWLEDGE);
  endfunction

  // AETH syndrome: bits 7:5 the type, bits 4:0 credits, RNR timer or NAK code
  localparam logic [2:0] AETH_ACK = 3'b000;
  localparam logic [2:0] AETH_RNR_NAK = 3'b001;
  localparam logic [2:0] AETH_NAK = 3'b011;

  typedef enum logic [4:0] {
    NAK_PSN_SEQ_ERR   = 5'd0,
    NAK_INVALID_REQ   = 5'd1,
    NAK_REMOTE_ACCESS = 5'd2,
    NAK_REMOTE_OP_ERR = 5'd3
  } nak_code_e;

  localparam logic [4:0] CREDIT_INVALID = 5'd31;

  // AETH credit count decode
  function automatic logic [15:0] credit_decode(input logic [4:0] code);
    case (code)
      5'd0: return 16'd0;
      5'd1: return 16'd1;
      5'd2: return 16'd2;
      5'd3: return 16'd3;
      5'd4: return 16'd4;
      5'd5: return 16'd6;
      5'd6: return 16'd8;
      5'd7: return 16'd12;
      5'd8: return 16'd16;
      5'd9: return 16'd24;
      5'd10: return 16'd32;
      5'd11: return 16'd48;
      5'd12: return 16'd64;
      5'd13: return 16'd96;
      5'd14: return 16'd128;
      5'd15: return 16'd192;
      5'd16: return 16'd256;
      5'd17: return 16'd384;
      5'd18: return 16'd512;
      5'd19: return 16'd768;
      5'd20: return 16'd1024;
      5'd21: return 16'd1536;
      5'd22: return 16'd2048;
      5'd23: return 16'd3072;
      5'd24: return 16'd4096;
      5'd25: return 16'd6144;
      5'd26: return 16'd8192;
      5'd27: return 16'd12288;
      5'd28: return 16'd16384;
      5'd29: return 16'd24576;
      5'd30: return 16'd32768;
      default: return 16'd0;
    endcase
  endfunction

  // Largest credit code whose count does not exceed the free receive WQEs
  function automatic logic [4:0] credit_encode(input logic [15:0] free_wqes);
    logic [4:0] code;
    code = '0;
    for (int index = 1; index <= 30; index++) begin
      if (credit_decode(5'(index)) <= free_wqes) code = 5'(index);
    end
    return code;
  endfunction

  // Path MTU codes as carried in the QP attributes
  typedef enum logic [2:0] {
    PMTU_256  = 3'd1,
    PMTU_512  = 3'd2,
    PMTU_1024 = 3'd3,
    PMTU_2048 = 3'd4,
    PMTU_4096 = 3'd5
  } pmtu_e;

  function automatic int unsigned pmtu_log2(input pmtu_e pmtu);
    return 32'(pmtu) + 7;
  endfunction

  // ---------------------------------------------------------------------------
  // Timer scale: one scan tick is 1,024 cycles, 2.56 us at 400 MHz
  // ---------------------------------------------------------------------------

  localparam int TIMER_TICK_CYCLES = 1024;
  localparam int TIMER_DEADLINE_W = 34;

  // RNR timer code to scan ticks, rounded up
  function automatic logic [TIMER_DEADLINE_W-1:0] rnr_timer_ticks(input logic [4:0] code);
    case (code)
      5'd0: return 34'd256000;
      5'd1: return 34'd4;
      5'd2: return 34'd8;
      5'd3: return 34'd12;
      5'd4: return 34'd16;
      5'd5: return 34'd24;
      5'd6: return 34'd32;
      5'd7: return 34'd47;
      5'd8: return 34'd63;
      5'd9: return 34'd94;
      5'd10: return 34'd125;
      5'd11: return 34'd188;
      5'd12: return 34'd250;
      5'd13: return 34'd375;
      5'd14: return 34'd500;
      5'd15: return 34'd750;
      5'd16: return 34'd1000;
      5'd17: return 34'd1500;
      5'd18: return 34'd2000;
      5'd19: return 34'd3000;
      5'd20: return 34'd4000;
      5'd21: return 34'd6000;
      5'd22: return 34'd8000;
      5'd23: return 34'd12000;
      5'd24: return 34'd16000;
      5'd25: return 34'd24000;
      5'd26: return 34'd32000;
      5'd27: return 34'd48000;
      5'd28: return 34'd64000;
      5'd29: return 34'd96000;
      5'd30: return 34'd128000;
      default: return 34'd192000;
    endcase
  endfunction

  // Local ACK timeout 4.096 us * 2^code in ticks, rounded up; code 0 disables the timer
  function automatic logic [TIMER_DEADLINE_W-1:0] ack_timeout_ticks(input logic [4:0] code);
    case (code)
      5'd0: return 34'd0;
      5'd1: return 34'd4;
      5'd2: return 34'd7;
      5'd3: return 34'd13;
      5'd4: return 34'd26;
      5'd5: return 34'd52;
      5'd6: return 34'd103;
      5'd7: return 34'd205;
      5'd8: return 34'd410;
      5'd9: return 34'd820;
      5'd10: return 34'd1639;
      5'd11: return 34'd3277;
      5'd12: return 34'd6554;
      5'd13: return 34'd13108;
      5'd14: return 34'd26215;
      5'd15: return 34'd52429;
      5'd16: return 34'd104858;
      5'd17: return 34'd209716;
      5'd18: return 34'd419431;
      5'd19: return 34'd838861;
      5'd20: return 34'd1677722;
      5'd21: return 34'd3355444;
      5'd22: return 34'd6710887;
      5'd23: return 34'd13421773;
      5'd24: return 34'd26843546;
      5'd25: return 34'd53687092;
      5'd26: return 34'd107374183;
      5'd27: return 34'd214748365;
      5'd28: return 34'd429496730;
      5'd29: return 34'd858993460;
      5'd30: return 34'd1717986919;
      5'd31: return 34'd3435973837;
      default: return 34'd0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Queue pair states and attributes
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    QPS_RST  = 3'd0,
    QPS_INIT = 3'd1,
    QPS_RTR  = 3'd2,
    QPS_RTS  = 3'd3,
    QPS_SQD  = 3'd4,
    QPS_SQE  = 3'd5,
    QPS_ERR  = 3'd6
  } qp_state_e;

  typedef struct packed {
    logic remote_read;
    logic remote_write;
  } access_t;

  // Attribute mask bits of Modify
  typedef enum int {
    MASK_STATE              = 0,
    MASK_ACCESS             = 1,
    MASK_PATH               = 2,
    MASK_PMTU               = 3,
    MASK_DEST_QPN           = 4,
    MASK_RQ_PSN             = 5,
    MASK_SQ_PSN             = 6,
    MASK_TIMEOUT            = 7,
    MASK_RETRY_CNT          = 8,
    MASK_RNR_RETRY          = 9,
    MASK_MIN_RNR_TIMER      = 10,
    MASK_MAX_RD_ATOMIC      = 11,
    MASK_MAX_DEST_RD_ATOMIC = 12
  } attr_mask_bit_e;

  localparam int ATTR_MASK_W = 13;

  typedef struct packed {
    addr_t sq_base;
    logic [3:0] sq_log_size;
    addr_t rq_base;
    logic [3:0] rq_log_size;
    addr_t scq_base;
    addr_t rcq_base;
    pd_t pd;
  } qp_queues_t;

  typedef struct packed {
    access_t access;
    logic [47:0] dest_mac;
    logic [31:0] dest_ip;
    logic [15:0] udp_sport;
    pmtu_e pmtu;
    logic [BTH_QPN_W-1:0] dest_qpn;
    wire_psn_t rq_psn;
    wire_psn_t sq_psn;
    logic [4:0] timeout;
    logic [2:0] retry_cnt;
    logic [2:0] rnr_retry;
    logic [4:0] min_rnr_timer;
    logic [4:0] max_rd_atomic;
    logic [4:0] max_dest_rd_atomic;
  } qp_attr_t;

  // ---------------------------------------------------------------------------
  // Host memory formats
  // ---------------------------------------------------------------------------

  localparam int SQ_WQE_BYTES = 128;
  localparam int RQ_WQE_BYTES = 16;
  localparam int CQE_BYTES = 32;
  localparam int INLINE_MAX_BYTES = 64;

  typedef enum logic [7:0] {
    WQE_OP_WRITE = 8'd0,
    WQE_OP_SEND  = 8'd2,
    WQE_OP_READ  = 8'd4
  } wqe_opcode_e;

  localparam int WQE_FLAG_INLINE = 0;

  // SQ WQE control segment, bytes 0 to 63, little-endian from bit 0
  typedef struct packed {
    logic [255:0] reserved;
    logic [31:0] reserved_lkey;
    logic [31:0] rkey;
    addr_t remote_addr;
    addr_t local_addr;
    len_t length;
    logic [15:0] reserved_b2;
    logic [7:0] flags;
    logic [7:0] opcode;
  } sq_wqe_ctrl_t;

  // RQ WQE, 16 bytes
  typedef struct packed {
    logic [31:0] reserved;
    len_t length;
    addr_t addr;
  } rq_wqe_t;

  typedef enum logic [7:0] {
    CQE_OP_WRITE = 8'd1,
    CQE_OP_SEND  = 8'd0,
    CQE_OP_READ  = 8'd2,
    CQE_OP_RECV  = 8'd128
  } cqe_opcode_e;

  // Completion status codes
  typedef enum logic [7:0] {
    WC_SUCCESS           = 8'd0,
    WC_LOC_LEN_ERR       = 8'd1,
    WC_LOC_QP_OP_ERR     = 8'd2,
    WC_LOC_PROT_ERR      = 8'd4,
    WC_WR_FLUSH_ERR      = 8'd5,
    WC_BAD_RESP_ERR      = 8'd7,
    WC_REM_INV_REQ_ERR   = 8'd9,
    WC_REM_ACCESS_ERR    = 8'd10,
    WC_REM_OP_ERR        = 8'd11,
    WC_RETRY_EXC_ERR     = 8'd12,
    WC_RNR_RETRY_EXC_ERR = 8'd13,
    WC_HOST_ERR          = 8'd21
  } wc_status_e;

  // CQE, 32 bytes, written in one beat
  typedef struct packed {
    logic [127:0] reserved_hi;
    logic [31:0] reserved_c;
    len_t byte_len;
    logic [7:0] reserved_7;
    logic [7:0] flags;
    logic [7:0] status;
    logic [7:0] opcode;
    logic [15:0] qpn;
    wqe_idx_t wqe_idx;
  } cqe_t;

  localparam int CQE_FLAG_PHASE = 0;

  // ---------------------------------------------------------------------------
  // Commands (rcz_csr to rcz_qpc)
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    CMD_NOP           = 4'd0,
    CMD_CREATE        = 4'd1,
    CMD_MODIFY        = 4'd2,
    CMD_QUERY         = 4'd3,
    CMD_DESTROY       = 4'd4,
    CMD_MR_WRITE      = 4'd5,
    CMD_MR_INVALIDATE = 4'd6
  } cmd_op_e;

  typedef enum logic [3:0] {
    CMD_OK            = 4'd0,
    CMD_ERR_BAD_OP    = 4'd1,
    CMD_ERR_BAD_QPN   = 4'd2,
    CMD_ERR_BAD_STATE = 4'd3,
    CMD_ERR_BAD_ATTR  = 4'd4,
    CMD_ERR_NO_QPN    = 4'd5,
    CMD_ERR_BAD_MR    = 4'd6,
    CMD_ERR_BUSY      = 4'd7
  } cmd_status_e;

  typedef struct packed {
    logic valid;
    logic [7:0] key;
    pd_t pd;
    access_t access;
    addr_t va;
    len_t length;
    addr_t host_base;
  } mr_entry_t;

  typedef struct packed {
    cmd_op_e op;
    qpn_t qpn;
    qp_state_e target_state;
    logic [ATTR_MASK_W-1:0] mask;
    qp_attr_t attr;
    qp_queues_t queues;
    logic [MR_IDX_W-1:0] mr_index;
    mr_entry_t mr;
  } cmd_req_t;

  typedef struct packed {
    cmd_status_e status;
    qpn_t qpn;
    qp_state_e state;
    qp_attr_t attr;
    qp_queues_t queues;
  } cmd_rsp_t;

  // ---------------------------------------------------------------------------
  // Context broadcast (rcz_qpc to every slice owner)
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    CFG_ROW_RESET = 2'd0,
    CFG_ATTR      = 2'd1,
    CFG_STATE     = 2'd2
  } cfg_kind_e;

  // Row reset: new generation, dynamic fields cleared, attributes and state written.
  // State change into ERR or RST carries the arrival tag that flushes wait for.
  // by_command tells a software command's change from one an error event made.
  typedef struct packed {
    cfg_kind_e kind;
    qpn_t qpn;
    gen_t gen;
    qp_state_e state;
    qp_attr_t attr;
    qp_queues_t queues;
    tag_t flush_tag;
    logic by_command;
  } qp_cfg_t;

  // Per-QP state as seen by the receive classifier
  typedef struct packed {
    logic allocated;
    qp_state_e state;
    gen_t gen;
  } rx_state_t;

  // Per-QP header fields for the transmit builder
  typedef struct packed {
    logic [47:0] dest_mac;
    logic [31:0] dest_ip;
    logic [15:0] udp_sport;
    logic [BTH_QPN_W-1:0] dest_qpn;
  } tx_hdr_t;

  // Global configuration from the register file
  typedef struct packed {
    logic [47:0] local_mac;
    logic [31:0] local_ip;
    logic [15:0] pkey;
    logic [15:0] drr_quantum;
    logic [6:0]  tx_start_beats;
    logic [7:0]  ip_ttl;
    logic [7:0]  ip_dscp_ecn;
  } global_cfg_t;

  // ---------------------------------------------------------------------------
  // Errors, events and counters
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    ERR_CAUSE_RETRY_EXC   = 4'd1,
    ERR_CAUSE_RNR_EXC     = 4'd2,
    ERR_CAUSE_REM_ACCESS  = 4'd3,
    ERR_CAUSE_REM_INV_REQ = 4'd4,
    ERR_CAUSE_REM_OP      = 4'd5,
    ERR_CAUSE_LOC_ACCESS  = 4'd6,
    ERR_CAUSE_LOC_INV_REQ = 4'd7,
    ERR_CAUSE_HOST_READ   = 4'd8,
    ERR_CAUSE_HOST_WRITE  = 4'd9,
    ERR_CAUSE_LOC_QP_OP   = 4'd10,
    ERR_CAUSE_BAD_RESP    = 4'd11
  } err_cause_e;

  // Datapath unit to the command engine: move the QP to ERR
  typedef struct packed {
    qpn_t qpn;
    gen_t gen;
    err_cause_e cause;
  } qp_err_t;

  typedef enum logic [3:0] {
    EV_QP_FATAL      = 4'd1,
    EV_QP_REQ_ERR    = 4'd2,
    EV_QP_ACCESS_ERR = 4'd3,
    EV_SQ_DRAINED    = 4'd4,
    EV_SQ_DB_REFUSED = 4'd5,
    EV_QP_ERR        = 4'd6,
    EV_DEVICE_FATAL  = 4'd7,
    EV_CMD_DONE      = 4'd8
  } async_event_e;

  typedef struct packed {
    async_event_e event_type;
    qpn_t qpn;
  } async_event_t;

  typedef enum int {
    CNT_TX_FRAMES      = 0,
    CNT_TX_ABORTS      = 1,
    CNT_RX_FRAMES      = 2,
    CNT_RX_ICRC_DROPS  = 3,
    CNT_RX_CSUM_DROPS  = 4,
    CNT_RX_MAC_BAD     = 5,
    CNT_RX_STATE_DROPS = 6,
    CNT_EXC_FRAMES     = 7,
    CNT_EXC_DROPS      = 8,
    CNT_SQ_DB_REFUSED  = 9,
    CNT_SEQ_NAKS_SENT  = 10,
    CNT_RNR_NAKS_SENT  = 11,
    CNT_DUP_REQUESTS   = 12,
    CNT_RETRANSMITS    = 13,
    CNT_TIMEOUTS       = 14,
    CNT_RNR_NAKS_RCVD  = 15,
    CNT_SEQ_NAKS_RCVD  = 16,
    CNT_STALE_EVENTS   = 17,
    CNT_HOST_RD_ERRS   = 18,
    CNT_HOST_WR_ERRS   = 19,
    CNT_ACKS_SENT      = 20,
    CNT_DUP_READS      = 21,
    CNT_RX_BUF_DROPS   = 22,
    CNT_TX_STALE_DROPS = 23
  } counter_e;

  localparam int NUM_COUNTERS = 24;

  // Exception stream reason codes, carried in tuser
  typedef enum logic [3:0] {
    EXC_NOT_IPV4   = 4'd1,
    EXC_IP_HEADER  = 4'd2,
    EXC_NOT_ROCE   = 4'd3,
    EXC_NOT_LOCAL  = 4'd4,
    EXC_MALFORMED  = 4'd5,
    EXC_QP0        = 4'd6,
    EXC_QP1        = 4'd7,
    EXC_BTH        = 4'd8,
    EXC_OPCODE     = 4'd9,
    EXC_UNKNOWN_QP = 4'd10
  } exc_reason_e;

  // ---------------------------------------------------------------------------
  // Doorbells
  // ---------------------------------------------------------------------------

  typedef struct packed {
    qpn_t qpn;
    wqe_idx_t producer_index;
  } doorbell_t;

  // ---------------------------------------------------------------------------
  // Host read DMA (rcz_dma_rd)
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    RD_CLIENT_SQ_WQE   = 3'd0,
    RD_CLIENT_RQ_WQE   = 3'd1,
    RD_CLIENT_REQ_PAY  = 3'd2,
    RD_CLIENT_RETX_PAY = 3'd3,
    RD_CLIENT_RSP_PAY  = 3'd4
  } rd_client_e;

  localparam int RD_CLIENTS = 5;

  // One read request: any length and alignment up to 4 KiB of payload or 16 WQEs
  typedef struct packed {
    addr_t addr;
    pkt_len_t length;
    logic [RD_TAG_W-1:0] tag;
  } dma_rd_req_t;

  // Payload beats come back in request order per client, the first beat holding the
  // 64-byte line of addr; WQE beats carry the request tag and the beat index.
  typedef struct packed {
    data_t data;
    logic [RD_TAG_W-1:0] tag;
    logic [5:0] beat;
    logic last;
    logic error;
  } dma_rd_beat_t;

  // ---------------------------------------------------------------------------
  // Host write DMA (rcz_dma_wr)
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    WR_KIND_PAYLOAD = 2'd0,
    WR_KIND_CQE     = 2'd1
  } wr_kind_e;

  // Payload byte i sits in the beat stream at byte source_offset + i
  typedef struct packed {
    wr_kind_e kind;
    qpn_t qpn;
    gen_t gen;
    addr_t addr;
    pkt_len_t length;
    logic [5:0] source_offset;
  } dma_wr_req_t;

  typedef struct packed {
    data_t data;
    logic  last;
  } dma_wr_beat_t;

  // Write response for a payload or CQE write
  typedef struct packed {
    wr_kind_e kind;
    qpn_t qpn;
    gen_t gen;
    logic error;
  } dma_wr_status_t;

  // ---------------------------------------------------------------------------
  // Send scheduler and transmit builder
  // ---------------------------------------------------------------------------

  // One packet of a request
  typedef struct packed {
    qpn_t qpn;
    gen_t gen;
    epoch_t epoch;
    logic [7:0] opcode;
    wire_psn_t psn;
    logic ack_req;
    addr_t reth_va;
    logic [31:0] reth_rkey;
    len_t reth_length;
    pkt_len_t payload_length;
    logic [5:0] payload_offset;
    logic payload_inline;
    data_t inline_data;
  } tx_req_desc_t;

  // Send epoch move, flagged when a row reset made it
  typedef struct packed {
    qpn_t   qpn;
    epoch_t epoch;
    logic   row_reset;
  } epoch_update_t;

  // ACK or NAK from the responder
  typedef struct packed {
    qpn_t qpn;
    wire_psn_t psn;
    logic [7:0] syndrome;
    msn_t msn;
  } tx_ack_desc_t;

  // One Read response packet
  typedef struct packed {
    qpn_t qpn;
    gen_t gen;
    job_t job;
    logic [7:0] opcode;
    wire_psn_t psn;
    logic [7:0] syndrome;
    msn_t msn;
    pkt_len_t payload_length;
    logic [5:0] payload_offset;
    logic job_last;
  } tx_rsp_desc_t;

  // ---------------------------------------------------------------------------
  // Send scheduler and retransmission tracker
  // ---------------------------------------------------------------------------

  typedef struct packed {
    slot_t slot;
    wqe_idx_t wqe_idx;
    wire_psn_t first_psn;
    logic [23:0] packets;
    wqe_opcode_e opcode;
    len_t length;
    addr_t local_addr;
  } wqe_start_entry_t;

  // Up to WQE_PER_START newly started WQEs of one QP, oldest first. A flush event hands
  // over WQEs that never started so they complete with flush status. A rebind event gives
  // re-fetched WQEs their new pool slots and leaves the rest of their ring entries alone. A
  // give-back event carries no WQEs and asks the tracker to release the QP's slots. A fail
  // event names one started WQE whose read failed when the segmenter reached it again.
  // The bind epoch is the one of the latest rewind that gave slots back when it was sent.
  typedef struct packed {
    qpn_t qpn;
    gen_t gen;
    epoch_t bind_epoch;
    logic flush;
    wc_status_e flush_status;
    logic rebind;
    logic give_back;
    logic fail;
    logic [$clog2(WQE_PER_START+1)-1:0] count;
    wqe_start_entry_t [WQE_PER_START-1:0] entries;
  } wqe_start_t;

  // A request frame that the builder ended because a payload read failed
  typedef struct packed {
    qpn_t qpn;
    gen_t gen;
    wire_psn_t psn;
  } host_error_t;

  typedef enum logic [1:0] {
    REWIND_SEQ_NAK = 2'd0,
    REWIND_TIMEOUT = 2'd1,
    REWIND_RNR     = 2'd2,
    REWIND_READ    = 2'd3
  } rewind_reason_e;

  // Re-enter a WQE at a packet offset, first giving back the slots from it onward on release.
  // A give-back release re-enters nothing and gives back the whole chain.
  typedef struct packed {
    qpn_t qpn;
    gen_t gen;
    logic release_slots;
    logic give_back;
    epoch_t bind_epoch;
    rewind_reason_e reason;
    wqe_idx_t wqe_idx;
    slot_t slot;
    wire_psn_t psn;
    logic [23:0] packet_offset;
  } rewind_t;

  // Tracker progress: what completed and the new limits
  typedef struct packed {
    qpn_t qpn;
    gen_t gen;
    wire_psn_t oldest_unacked_psn;
    wqe_idx_t oldest_incomplete;
    logic [23:0] oldest_packet_offset;
    logic [6:0] completed_wqes;
    logic [6:0] completed_reads;
    msn_t lsn;
    logic rnr_wait;
    epoch_t bind_epoch;
    logic idle;
  } progress_t;

  // ---------------------------------------------------------------------------
  // Receive path
  // ---------------------------------------------------------------------------

  // Request header from the receive classifier to the responder
  typedef struct packed {
    tag_t tag;
    qpn_t qpn;
    gen_t gen;
    logic [7:0] opcode;
    wire_psn_t psn;
    logic ack_req;
    addr_t reth_va;
    logic [31:0] reth_rkey;
    len_t reth_length;
    pkt_len_t payload_length;
    logic [5:0] payload_offset;
  } rx_req_hdr_t;

  // Response header from the receive classifier to the tracker
  typedef struct packed {
    tag_t tag;
    qpn_t qpn;
    gen_t gen;
    logic [7:0] opcode;
    wire_psn_t psn;
    logic [7:0] syndrome;
    msn_t msn;
    pkt_len_t payload_length;
    logic [5:0] payload_offset;
  } rx_rsp_hdr_t;

  typedef enum logic [1:0] {
    DISP_DROP       = 2'd0,
    DISP_WRITE      = 2'd1,
    DISP_NO_PAYLOAD = 2'd2
  } disp_kind_e;

  // What the drain does with one released frame
  typedef struct packed {
    tag_t tag;
    disp_kind_e kind;
    qpn_t qpn;
    gen_t gen;
    addr_t addr;
  } disposition_t;

  // ---------------------------------------------------------------------------
  // Responder, read-response engine and completions
  // ---------------------------------------------------------------------------

  typedef struct packed {
    qpn_t qpn;
    gen_t gen;
    tag_t tag;
    wire_psn_t first_psn;
    addr_t host_addr;
    len_t length;
    pmtu_e pmtu;
    msn_t msn;
    logic [4:0] credit;
  } read_job_t;

  typedef struct packed {
    qpn_t qpn;
    gen_t gen;
  } read_job_done_t;

  typedef struct packed {
    qpn_t qpn;
    gen_t gen;
    tag_t tag;
    logic receive_side;
    wqe_idx_t wqe_idx;
    logic [7:0] opcode;
    wc_status_e status;
    len_t byte_len;
  } completion_t;

endpackage
