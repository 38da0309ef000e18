// Register map, encodings and host formats for the testbench

package rcz_tb_spec_pkg;

  // Constants are kept whole for the tests that use them
  /* verilator lint_off UNUSEDPARAM */

  // Registers
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_CAPS = 16'h0004;
  localparam bit [15:0] REG_STATUS = 16'h0008;
  localparam bit [15:0] REG_CONTROL = 16'h000c;
  localparam bit [15:0] REG_LOCAL_MAC_LO = 16'h0010;
  localparam bit [15:0] REG_LOCAL_MAC_HI = 16'h0014;
  localparam bit [15:0] REG_LOCAL_IP = 16'h0018;
  localparam bit [15:0] REG_PKEY = 16'h001c;
  localparam bit [15:0] REG_DRR_QUANTUM = 16'h0020;
  localparam bit [15:0] REG_TX_START = 16'h0024;
  localparam bit [15:0] REG_IP_FIELDS = 16'h0028;
  localparam bit [15:0] REG_SQ_DOORBELL = 16'h0040;
  localparam bit [15:0] REG_RQ_DOORBELL = 16'h0044;
  localparam bit [15:0] REG_CMD_CTRL = 16'h0080;
  localparam bit [15:0] REG_CMD_STATUS = 16'h0084;
  localparam bit [15:0] REG_CMD_QPN = 16'h0088;
  localparam bit [15:0] REG_CMD_MASK = 16'h008c;
  localparam bit [15:0] REG_CMD_STATE = 16'h0090;
  localparam bit [15:0] REG_ATTR_ACCESS = 16'h00a0;
  localparam bit [15:0] REG_ATTR_DMAC_LO = 16'h00a4;
  localparam bit [15:0] REG_ATTR_DMAC_HI = 16'h00a8;
  localparam bit [15:0] REG_ATTR_DIP = 16'h00ac;
  localparam bit [15:0] REG_ATTR_SPORT = 16'h00b0;
  localparam bit [15:0] REG_ATTR_PMTU = 16'h00b4;
  localparam bit [15:0] REG_ATTR_DEST_QPN = 16'h00b8;
  localparam bit [15:0] REG_ATTR_RQ_PSN = 16'h00bc;
  localparam bit [15:0] REG_ATTR_SQ_PSN = 16'h00c0;
  localparam bit [15:0] REG_ATTR_TIMERS = 16'h00c4;
  localparam bit [15:0] REG_ATTR_RD_ATOMIC = 16'h00c8;
  localparam bit [15:0] REG_Q_SQ_BASE_LO = 16'h00d0;
  localparam bit [15:0] REG_Q_SQ_BASE_HI = 16'h00d4;
  localparam bit [15:0] REG_Q_SIZES = 16'h00d8;
  localparam bit [15:0] REG_Q_RQ_BASE_LO = 16'h00dc;
  localparam bit [15:0] REG_Q_RQ_BASE_HI = 16'h00e0;
  localparam bit [15:0] REG_Q_SCQ_BASE_LO = 16'h00e4;
  localparam bit [15:0] REG_Q_SCQ_BASE_HI = 16'h00e8;
  localparam bit [15:0] REG_Q_RCQ_BASE_LO = 16'h00ec;
  localparam bit [15:0] REG_Q_RCQ_BASE_HI = 16'h00f0;
  localparam bit [15:0] REG_Q_PD = 16'h00f4;
  localparam bit [15:0] REG_MR_INDEX = 16'h0100;
  localparam bit [15:0] REG_MR_KEY = 16'h0104;
  localparam bit [15:0] REG_MR_PD = 16'h0108;
  localparam bit [15:0] REG_MR_ACCESS = 16'h010c;
  localparam bit [15:0] REG_MR_VA_LO = 16'h0110;
  localparam bit [15:0] REG_MR_VA_HI = 16'h0114;
  localparam bit [15:0] REG_MR_LENGTH = 16'h0118;
  localparam bit [15:0] REG_MR_HOST_LO = 16'h011c;
  localparam bit [15:0] REG_MR_HOST_HI = 16'h0120;
  localparam bit [15:0] REG_EVENT = 16'h0140;
  localparam bit [15:0] REG_EVENT_COUNT = 16'h0144;
  localparam bit [15:0] REG_COUNTER_BASE = 16'h0200;

  localparam bit [31:0] ID_VALUE = 32'h52435a01;
  localparam int POOL_SLOTS = 256;
  localparam int NUM_MR = 1024;
  localparam int NUM_COUNTERS = 24;
  localparam int EVENT_FIFO_DEPTH = 64;
  localparam int WINDOW_PACKETS = 64;
  localparam int TIMER_TICK_CYCLES = 1024;
  localparam int MAX_FRAME_BYTES = 4224;
  localparam int MIN_FRAME_BYTES = 60;
  localparam int INLINE_MAX_BYTES = 64;
  localparam int SQ_WQE_BYTES = 128;
  localparam int RQ_WQE_BYTES = 16;
  localparam int CQE_BYTES = 32;

  // STATUS and CMD_STATUS bits
  localparam int STATUS_INIT_BUSY = 0;
  localparam int STATUS_FATAL = 1;
  localparam int STATUS_CMD_BUSY = 2;
  localparam int STATUS_EVENT_PENDING = 3;
  localparam int CMD_STATUS_DONE = 8;
  localparam int CMD_STATUS_BUSY = 31;

  typedef enum bit [3:0] {
    CMD_NOP = 4'd0,
    CMD_CREATE = 4'd1,
    CMD_MODIFY = 4'd2,
    CMD_QUERY = 4'd3,
    CMD_DESTROY = 4'd4,
    CMD_MR_WRITE = 4'd5,
    CMD_MR_INVALIDATE = 4'd6
  } cmd_op_e;

  typedef enum bit [3:0] {
    CMD_OK = 4'd0,
    CMD_BAD_OP = 4'd1,
    CMD_BAD_QPN = 4'd2,
    CMD_BAD_STATE = 4'd3,
    CMD_BAD_ATTR = 4'd4,
    CMD_NO_QPN = 4'd5,
    CMD_BAD_MR = 4'd6,
    CMD_BUSY = 4'd7
  } cmd_status_e;

  typedef enum bit [2:0] {
    QPS_RST  = 3'd0,
    QPS_INIT = 3'd1,
    QPS_RTR  = 3'd2,
    QPS_RTS  = 3'd3,
    QPS_SQD  = 3'd4,
    QPS_SQE  = 3'd5,
    QPS_ERR  = 3'd6
  } qp_state_e;

  // Modify mask bits
  localparam bit [12:0] MASK_STATE = 13'h0001;
  localparam bit [12:0] MASK_ACCESS = 13'h0002;
  localparam bit [12:0] MASK_PATH = 13'h0004;
  localparam bit [12:0] MASK_PMTU = 13'h0008;
  localparam bit [12:0] MASK_DEST_QPN = 13'h0010;
  localparam bit [12:0] MASK_RQ_PSN = 13'h0020;
  localparam bit [12:0] MASK_SQ_PSN = 13'h0040;
  localparam bit [12:0] MASK_TIMEOUT = 13'h0080;
  localparam bit [12:0] MASK_RETRY_CNT = 13'h0100;
  localparam bit [12:0] MASK_RNR_RETRY = 13'h0200;
  localparam bit [12:0] MASK_MIN_RNR_TIMER = 13'h0400;
  localparam bit [12:0] MASK_MAX_RD_ATOMIC = 13'h0800;
  localparam bit [12:0] MASK_MAX_DEST_RD_ATOMIC = 13'h1000;

  localparam bit [1:0] ACCESS_REMOTE_WRITE = 2'b01;
  localparam bit [1:0] ACCESS_REMOTE_READ = 2'b10;

  typedef enum bit [3:0] {
    EV_NONE = 4'd0,
    EV_QP_FATAL = 4'd1,
    EV_QP_REQ_ERR = 4'd2,
    EV_QP_ACCESS_ERR = 4'd3,
    EV_SQ_DRAINED = 4'd4,
    EV_SQ_DB_REFUSED = 4'd5,
    EV_QP_ERR = 4'd6,
    EV_DEVICE_FATAL = 4'd7,
    EV_CMD_DONE = 4'd8
  } event_e;

  typedef enum int {
    CNT_TX_FRAMES = 0,
    CNT_TX_ABORTS = 1,
    CNT_RX_FRAMES = 2,
    CNT_RX_ICRC_DROPS = 3,
    CNT_RX_CSUM_DROPS = 4,
    CNT_RX_MAC_BAD = 5,
    CNT_RX_STATE_DROPS = 6,
    CNT_EXC_FRAMES = 7,
    CNT_EXC_DROPS = 8,
    CNT_SQ_DB_REFUSED = 9,
    CNT_SEQ_NAKS_SENT = 10,
    CNT_RNR_NAKS_SENT = 11,
    CNT_DUP_REQUESTS = 12,
    CNT_RETRANSMITS = 13,
    CNT_TIMEOUTS = 14,
    CNT_RNR_NAKS_RCVD = 15,
    CNT_SEQ_NAKS_RCVD = 16,
    CNT_STALE_EVENTS = 17,
    CNT_HOST_RD_ERRS = 18,
    CNT_HOST_WR_ERRS = 19,
    CNT_ACKS_SENT = 20,
    CNT_DUP_READS = 21,
    CNT_RX_BUF_DROPS = 22,
    CNT_TX_STALE_DROPS = 23
  } counter_e;

  typedef enum bit [3:0] {
    EXC_NOT_IPV4 = 4'd1,
    EXC_IP_HEADER = 4'd2,
    EXC_NOT_ROCE = 4'd3,
    EXC_NOT_LOCAL = 4'd4,
    EXC_MALFORMED = 4'd5,
    EXC_QP0 = 4'd6,
    EXC_QP1 = 4'd7,
    EXC_BTH = 4'd8,
    EXC_OPCODE = 4'd9,
    EXC_UNKNOWN_QP = 4'd10
  } exc_reason_e;

  // Send WQE opcodes and flags
  localparam bit [7:0] WQE_OP_WRITE = 8'd0;
  localparam bit [7:0] WQE_OP_SEND = 8'd2;
  localparam bit [7:0] WQE_OP_READ = 8'd4;
  localparam bit [7:0] WQE_FLAG_INLINE = 8'h01;

  // Completion opcodes and status codes
  localparam bit [7:0] CQE_OP_SEND = 8'd0;
  localparam bit [7:0] CQE_OP_WRITE = 8'd1;
  localparam bit [7:0] CQE_OP_READ = 8'd2;
  localparam bit [7:0] CQE_OP_RECV = 8'd128;

  localparam bit [7:0] WC_SUCCESS = 8'd0;
  localparam bit [7:0] WC_LOC_LEN_ERR = 8'd1;
  localparam bit [7:0] WC_LOC_QP_OP_ERR = 8'd2;
  localparam bit [7:0] WC_LOC_PROT_ERR = 8'd4;
  localparam bit [7:0] WC_WR_FLUSH_ERR = 8'd5;
  localparam bit [7:0] WC_BAD_RESP_ERR = 8'd7;
  localparam bit [7:0] WC_REM_INV_REQ_ERR = 8'd9;
  localparam bit [7:0] WC_REM_ACCESS_ERR = 8'd10;
  localparam bit [7:0] WC_REM_OP_ERR = 8'd11;
  localparam bit [7:0] WC_RETRY_EXC_ERR = 8'd12;
  localparam bit [7:0] WC_RNR_RETRY_EXC_ERR = 8'd13;
  localparam bit [7:0] WC_HOST_ERR = 8'd21;

  // AETH syndrome types and NAK codes
  localparam bit [1:0] AETH_TYPE_ACK = 2'd0;
  localparam bit [1:0] AETH_TYPE_RNR = 2'd1;
  localparam bit [1:0] AETH_TYPE_RESERVED = 2'd2;
  localparam bit [1:0] AETH_TYPE_NAK = 2'd3;
  localparam bit [4:0] NAK_PSN_SEQUENCE = 5'd0;
  localparam bit [4:0] NAK_INVALID_REQUEST = 5'd1;
  localparam bit [4:0] NAK_REMOTE_ACCESS = 5'd2;
  localparam bit [4:0] NAK_REMOTE_OPERATIONAL = 5'd3;
  localparam bit [4:0] CREDIT_INVALID = 5'd31;

  localparam bit [23:0] PSN_MASK = 24'hffffff;

  /* verilator lint_on UNUSEDPARAM */

  // Host formats

  typedef struct {
    bit [15:0]  wqe_index;
    bit [15:0]  qpn;
    bit [7:0]   opcode;
    bit [7:0]   status;
    bit [7:0]   flags;
    bit [7:0]   reserved_7;
    bit [31:0]  byte_len;
    bit [159:0] reserved_12;
  } cqe_t;

  typedef bit [7:0] cqe_bytes_t[32];

  function automatic cqe_t cqe_unpack(cqe_bytes_t bytes);
    cqe_t cqe;
    cqe.wqe_index = {bytes[1], bytes[0]};
    cqe.qpn = {bytes[3], bytes[2]};
    cqe.opcode = bytes[4];
    cqe.status = bytes[5];
    cqe.flags = bytes[6];
    cqe.reserved_7 = bytes[7];
    cqe.byte_len = {bytes[11], bytes[10], bytes[9], bytes[8]};
    cqe.reserved_12 = '0;
    for (int i = 12; i < 32; i++) cqe.reserved_12[8*(i-12)+:8] = bytes[i];
    return cqe;
  endfunction

  function automatic string cqe_text(cqe_t cqe);
    return $sformatf(
        "index %0d qpn %0d opcode %0d status %0d flags 0x%02x byte_len %0d",
        cqe.wqe_index,
        cqe.qpn,
        cqe.opcode,
        cqe.status,
        cqe.flags,
        cqe.byte_len
    );
  endfunction

  // Path MTU code to bytes; 0 for an illegal code
  function automatic int unsigned pmtu_bytes(bit [2:0] code);
    if (code < 3'd1 || code > 3'd5) return 0;
    return 32'd128 << code;
  endfunction

  function automatic bit [2:0] pmtu_code(int unsigned bytes);
    for (int code = 1; code <= 5; code++) if ((32'd128 << code) == bytes) return 3'(code);
    return 3'd0;
  endfunction

  // Packets of a message, at least one
  function automatic int unsigned message_packets(longint unsigned length, int unsigned pmtu);
    if (length == 0) return 1;
    return int'((length + longint'(pmtu) - 1) / longint'(pmtu));
  endfunction

  // Modular PSN arithmetic
  function automatic bit [23:0] psn_add(bit [23:0] psn, int count);
    return 24'(int'(psn) + count);
  endfunction

  function automatic int unsigned psn_distance(bit [23:0] from, bit [23:0] to);
    return int'(24'(to - from));
  endfunction

  // True when a lies before b within half the PSN space
  function automatic bit psn_before(bit [23:0] a, bit [23:0] b);
    bit [23:0] distance = 24'(a - b);
    return distance >= 24'h800000;
  endfunction

  // Credits of an ACK credit code; -1 for the invalid code
  function automatic int credit_count(bit [4:0] code);
    int table_values[31] = '{
        0,
        1,
        2,
        3,
        4,
        6,
        8,
        12,
        16,
        24,
        32,
        48,
        64,
        96,
        128,
        192,
        256,
        384,
        512,
        768,
        1024,
        1536,
        2048,
        3072,
        4096,
        6144,
        8192,
        12288,
        16384,
        24576,
        32768
    };
    if (code == CREDIT_INVALID) return -1;
    return table_values[code];
  endfunction

  // Credit code that a count of free receive WQEs rounds down to
  function automatic bit [4:0] credit_code(int unsigned free_wqes);
    bit [4:0] code = 5'd0;
    for (int i = 0; i < 31; i++) if (credit_count(5'(i)) <= int'(free_wqes)) code = 5'(i);
    return code;
  endfunction

  // Local ACK timeout in ticks of 1,024 cycles; 0 when disabled
  function automatic longint unsigned timeout_ticks(bit [4:0] code);
    longint unsigned numerator;
    if (code == 0) return 0;
    numerator = 64'd1 << (int'(code) + 3);
    return (numerator + 4) / 5;
  endfunction

  function automatic string counter_name(int index);
    counter_e value = counter_e'(index);
    return value.name();
  endfunction

  function automatic string status_name(bit [7:0] status);
    case (status)
      WC_SUCCESS: return "SUCCESS";
      WC_LOC_LEN_ERR: return "LOC_LEN_ERR";
      WC_LOC_QP_OP_ERR: return "LOC_QP_OP_ERR";
      WC_LOC_PROT_ERR: return "LOC_PROT_ERR";
      WC_WR_FLUSH_ERR: return "WR_FLUSH_ERR";
      WC_BAD_RESP_ERR: return "BAD_RESP_ERR";
      WC_REM_INV_REQ_ERR: return "REM_INV_REQ_ERR";
      WC_REM_ACCESS_ERR: return "REM_ACCESS_ERR";
      WC_REM_OP_ERR: return "REM_OP_ERR";
      WC_RETRY_EXC_ERR: return "RETRY_EXC_ERR";
      WC_RNR_RETRY_EXC_ERR: return "RNR_RETRY_EXC_ERR";
      WC_HOST_ERR: return "HOST_ERR";
      default: return $sformatf("STATUS_%0d", status);
    endcase
  endfunction

endpackage
