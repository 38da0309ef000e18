// Receive path definitions

package rcz_rx_pkg;
  import rcz_pkg::*;

  // Buffer and frame sizes
  localparam int RX_BUF_BEATS = RX_BUF_BYTES / BEAT_BYTES;
  localparam int BUF_ADDR_W = $clog2(RX_BUF_BEATS);
  localparam int BUF_PTR_W = BUF_ADDR_W + 1;
  localparam int FRAME_BYTES_MAX = 4224;
  localparam int FRAME_BEATS_MAX = FRAME_BYTES_MAX / BEAT_BYTES;
  localparam int FRAME_BEATS_W = $clog2(FRAME_BEATS_MAX + 1);
  localparam int FRAME_LEN_W = $clog2(FRAME_BYTES_MAX + 1);
  localparam int BEAT_OFFSET_W = $clog2(BEAT_BYTES);
  localparam int BEAT_COUNT_W = BEAT_OFFSET_W + 1;
  localparam int BYTE_W = 8;

  // Bytes 0 to 69 hold every header field the classifier reads
  localparam int HEADER_BYTES = BASE_HDR_BYTES + RETH_BYTES;
  localparam int HEADER_W = HEADER_BYTES * BYTE_W;
  localparam int EXT_W = RETH_BYTES * BYTE_W;

  // Every tag in flight holds at least one buffer beat
  localparam int DISP_SLOTS = RX_BUF_BEATS;
  localparam int DISP_INDEX_W = $clog2(DISP_SLOTS);

  localparam int EXC_FIFO_BEATS = FRAME_BEATS_MAX;
  localparam int EXC_COUNT_W = 8;

  typedef logic [BUF_ADDR_W-1:0] buf_addr_t;
  typedef logic [FRAME_BEATS_W-1:0] frame_beats_t;
  typedef logic [FRAME_LEN_W-1:0] frame_len_t;
  typedef logic [BEAT_COUNT_W-1:0] beat_count_t;
  typedef logic [EXC_COUNT_W-1:0] exc_count_t;

  // Frame end seen by the ingress
  typedef struct packed {
    buf_addr_t    start;
    frame_beats_t beats;
    frame_len_t   bytes;
    logic         mac_bad;
    logic         oversize;
  } rx_frame_end_t;

  // What the drain needs of a tagged frame
  typedef struct packed {
    buf_addr_t                start;
    frame_beats_t             beats;
    logic                     payload_beat;
    frame_beats_t             payload_beats;
    logic [BEAT_OFFSET_W-1:0] payload_offset;
    pkt_len_t                 payload_length;
    logic                     exc_copy;
  } rx_frame_record_t;

  // Exception frame to copy
  typedef struct packed {
    buf_addr_t    start;
    frame_beats_t beats;
    beat_count_t  last_bytes;
    exc_reason_e  reason;
  } rx_exc_frame_t;

  // Buffer beats the drain reads and then frees
  typedef struct packed {
    buf_addr_t    read_start;
    frame_beats_t read_beats;
    frame_beats_t free_beats;
  } rx_drain_job_t;

  // Host target of a write disposition
  typedef struct packed {
    addr_t addr;
    qpn_t  qpn;
    gen_t  gen;
  } rx_disp_target_t;

  typedef enum logic [2:0] {
    OUTCOME_DROP_MAC   = 3'd0,
    OUTCOME_DROP_BUF   = 3'd1,
    OUTCOME_DROP_CSUM  = 3'd2,
    OUTCOME_DROP_STATE = 3'd3,
    OUTCOME_EXCEPTION  = 3'd4,
    OUTCOME_RESPONDER  = 3'd5,
    OUTCOME_TRACKER    = 3'd6
  } rx_outcome_e;

  // Extended header bytes after the BTH, zero for opcodes the engine does not know
  function automatic logic [4:0] ext_header_bytes(input logic [7:0] opcode);
    case (opcode)
      8'h03, 8'h05, 8'h09: return 5'd4;
      8'h06, 8'h0A, 8'h0C: return 5'(RETH_BYTES);
      8'h0B: return 5'(RETH_BYTES + 4);
      8'h0D, 8'h0F, 8'h10, 8'h11: return 5'(AETH_BYTES);
      8'h12: return 5'(AETH_BYTES + 8);
      default: return 5'd0;
    endcase
  endfunction

  function automatic logic opcode_carries_reth(input logic [7:0] opcode);
    return (opcode == 8'h06) || (opcode == 8'h0A) || (opcode == 8'h0B) || (opcode == 8'h0C);
  endfunction

  function automatic logic opcode_carries_aeth(input logic [7:0] opcode);
    return (opcode == 8'h0D) || (opcode == 8'h0F) || (opcode == 8'h10) || (opcode == 8'h11) ||
        (opcode == 8'h12);
  endfunction

  // Keep mask of bytes 0 through last
  function automatic keep_t keep_through(input logic [BEAT_OFFSET_W-1:0] last);
    keep_t mask;
    for (int index = 0; index < KEEP_W; index++) begin
      mask[index] = BEAT_OFFSET_W'(index) <= last;
    end
    return mask;
  endfunction

  // Byte lanes to bit lanes
  function automatic data_t expand_keep(input keep_t keep);
    data_t bits;
    for (int index = 0; index < KEEP_W; index++) begin
      bits[index*BYTE_W+:BYTE_W] = {BYTE_W{keep[index]}};
    end
    return bits;
  endfunction

endpackage
