// Transmit builder definitions

package rcz_tx_pkg;
  import rcz_pkg::*;

  localparam int PAY_CLIENTS = 3;
  localparam int TX_PORTS = 4;
  localparam int LANES = BEAT_BYTES;
  localparam int LANE_W = $clog2(LANES + 1);
  localparam int SHIFT_W = $clog2(LANES);
  localparam int STEP_W = 3;
  localparam int SRC_BEATS_W = 7;
  localparam int READY_BEATS_W = 7;
  localparam int POS_W = 14;
  localparam int EXT_BYTES = RETH_BYTES;
  localparam int EXT_W = 8 * EXT_BYTES;
  localparam int HDR_MAX_BYTES = BASE_HDR_BYTES + EXT_BYTES;
  localparam int HDR_MAX_W = 8 * HDR_MAX_BYTES;
  localparam int IPV4_HDR_W = 8 * IPV4_HDR_BYTES;
  localparam int MIN_FRAME_BYTES = 60;
  localparam int ICRC_POS_BIAS = ICRC_BYTES - 1;
  localparam int THRESHOLD_W = 7;
  localparam int RAISE_W = 3;
  localparam int CLEAN_W = 6;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [LANE_W-1:0] lanes_t;

  // Payload clients in read DMA order
  typedef enum logic [1:0] {
    PAY_REQ  = 2'd0,
    PAY_RETX = 2'd1,
    PAY_RSP  = 2'd2
  } pay_client_e;

  typedef enum logic [1:0] {
    PORT_ACK  = 2'd0,
    PORT_RETX = 2'd1,
    PORT_REQ  = 2'd2,
    PORT_RSP  = 2'd3
  } tx_port_e;

  // One frame in the form the builder works on, lengths already derived
  typedef struct packed {
    tx_port_e               port;
    pay_client_e            client;
    qpn_t                   qpn;
    epoch_t                 epoch;
    logic                   check_epoch;
    gen_t                   gen;
    job_t                   job;
    logic [7:0]             opcode;
    wire_psn_t              psn;
    logic                   ack_req;
    logic [EXT_W-1:0]       ext;
    logic [6:0]             header_bytes;
    pkt_len_t               payload_length;
    logic                   host;
    logic                   inline_payload;
    logic [SRC_BEATS_W-1:0] src_beats;
    logic [1:0]             first_need;
    logic [SHIFT_W-1:0]     shift;
    logic                   pre_pop;
    logic                   late_pop;
    pos_t                   payload_end;
    pos_t                   data_end;
    pos_t                   frame_end;
    logic [1:0]             pad;
  } tx_job_t;

  // One sequencer step, from the sequencer to the former
  typedef struct packed {
    logic               start;
    logic               beat;
    logic               first;
    logic               pop;
    logic [STEP_W-1:0]  fine;
    logic [SHIFT_W-1:0] shift;
    lanes_t             header_lanes;
    lanes_t             payload_lanes;
    logic               feed;
    lanes_t             feed_lanes;
    logic               feed_last;
    lanes_t             keep_lanes;
    logic               last;
    logic               aborted;
    logic               icrc_here;
    logic [LANE_W:0]    icrc_pos;
    logic               count_clean;
    logic               report;
    logic               fault;
  } tx_step_t;

  // Control of one output beat
  typedef struct packed {
    logic            first;
    logic            last;
    logic            aborted;
    lanes_t          keep_lanes;
    logic            icrc_here;
    logic [LANE_W:0] icrc_pos;
    logic            icrc_pop;
    logic            request;
    logic            report;
    logic            fault;
    qpn_t            qpn;
    gen_t            gen;
    wire_psn_t       psn;
    job_t            job;
  } tx_beat_t;

  // Headers in wire order, the first byte in the top bits
  typedef struct packed {
    logic [47:0]      eth_dst;
    logic [47:0]      eth_src;
    logic [15:0]      eth_type;
    logic [7:0]       ip_version_ihl;
    logic [7:0]       ip_tos;
    logic [15:0]      ip_length;
    logic [15:0]      ip_id;
    logic [15:0]      ip_flags_fragment;
    logic [7:0]       ip_ttl;
    logic [7:0]       ip_protocol;
    logic [15:0]      ip_checksum;
    logic [31:0]      ip_src;
    logic [31:0]      ip_dst;
    logic [15:0]      udp_sport;
    logic [15:0]      udp_dport;
    logic [15:0]      udp_length;
    logic [15:0]      udp_checksum;
    logic [7:0]       bth_opcode;
    logic [7:0]       bth_flags;
    logic [15:0]      bth_pkey;
    logic [7:0]       bth_reserved;
    logic [23:0]      bth_dest_qpn;
    logic [7:0]       bth_ack;
    logic [23:0]      bth_psn;
    logic [EXT_W-1:0] ext;
  } wire_header_t;

  localparam int IPV4_LANE = ETH_HDR_BYTES;
  localparam int IPV4_CHECKSUM_LANE = IPV4_LANE + 10;
  localparam logic [7:0] IPV4_VERSION_IHL = 8'h45;
  localparam logic [15:0] IPV4_DONT_FRAGMENT = 16'h4000;
  localparam logic [7:0] BTH_MIGREQ = 8'h40;

  // Reverse wire order into lane order, byte 0 in bits 7:0
  function automatic logic [HDR_MAX_W-1:0] header_lanes_of(input wire_header_t header);
    logic [HDR_MAX_W-1:0] wire_bits;
    logic [HDR_MAX_W-1:0] lanes;
    wire_bits = header;
    for (int index = 0; index < HDR_MAX_BYTES; index++) begin
      lanes[8*index+:8] = wire_bits[8*(HDR_MAX_BYTES-1-index)+:8];
    end
    return lanes;
  endfunction

  // Rotate lanes up by 8 * step, lane i moving to lane i + 8 * step
  function automatic data_t rotate_coarse(input data_t data, input logic [STEP_W-1:0] step);
    data_t rotated;
    rotated = data;
    for (int level = 0; level < STEP_W; level++) begin
      if (step[level]) begin
        rotated = (rotated << (64 * (1 << level))) | (rotated >> (DATA_W - 64 * (1 << level)));
      end
    end
    return rotated;
  endfunction

  // Rotate lanes up by step
  function automatic data_t rotate_fine(input data_t data, input logic [STEP_W-1:0] step);
    data_t rotated;
    rotated = data;
    for (int level = 0; level < STEP_W; level++) begin
      if (step[level]) begin
        rotated = (rotated << (8 * (1 << level))) | (rotated >> (DATA_W - 8 * (1 << level)));
      end
    end
    return rotated;
  endfunction

  // Lanes below count set
  function automatic keep_t lane_mask(input lanes_t count);
    keep_t mask;
    for (int lane = 0; lane < LANES; lane++) begin
      mask[lane] = lanes_t'(lane) < count;
    end
    return mask;
  endfunction

  function automatic data_t expand_lanes(input keep_t mask);
    data_t bits;
    for (int lane = 0; lane < LANES; lane++) begin
      bits[8*lane+:8] = {8{mask[lane]}};
    end
    return bits;
  endfunction

  // Clamp a signed position relative to a beat to 0..64 lanes
  function automatic lanes_t clamp_lanes(input pos_t position);
    if (position[POS_W-1] || position == '0) begin
      return '0;
    end
    if (position >= pos_t'(LANES)) begin
      return lanes_t'(LANES);
    end
    return lanes_t'(position);
  endfunction

  // Derive the lengths and payload placement of a frame
  function automatic tx_job_t place_payload(input tx_job_t job, input logic [5:0] offset);
    tx_job_t placed;
    logic [8:0] distance;
    logic [12:0] rounded;
    placed = job;
    rounded = 13'(job.payload_length + 13'd3) & ~13'd3;
    placed.pad = 2'(-job.payload_length);
    placed.payload_end = pos_t'(job.header_bytes) + pos_t'(job.payload_length);
    placed.data_end = pos_t'(job.header_bytes) + pos_t'(rounded);
    placed.frame_end = (placed.data_end + pos_t'(ICRC_BYTES) < pos_t'(MIN_FRAME_BYTES)) ?
        pos_t'(MIN_FRAME_BYTES) : placed.data_end + pos_t'(ICRC_BYTES);
    if (job.host) begin
      placed.src_beats = SRC_BEATS_W'((14'(offset) + 14'(job.payload_length) + 14'(LANES - 1)) >>
                                      SHIFT_W);
    end else begin
      placed.src_beats = SRC_BEATS_W'(job.inline_payload);
    end
    distance = 9'(job.header_bytes) - 9'(offset);
    placed.shift = distance[SHIFT_W-1:0];
    placed.pre_pop = job.host && distance[8];
    placed.late_pop = !distance[8] && (distance >= 9'(LANES));
    placed.first_need = (placed.pre_pop && placed.src_beats >= SRC_BEATS_W'(2)) ? 2'd2 : 2'd1;
    return placed;
  endfunction

  function automatic tx_job_t empty_job(input tx_port_e port);
    tx_job_t job;
    job = '0;
    job.port = port;
    job.header_bytes = 7'(BASE_HDR_BYTES);
    return job;
  endfunction

  // Request descriptor to frame
  // verilator lint_off UNUSEDSIGNAL
  // The inline data goes its own way through the queue.
  function automatic tx_job_t job_of_request(input tx_req_desc_t desc, input tx_port_e port);
    // verilator lint_on UNUSEDSIGNAL
    tx_job_t job;
    job = empty_job(port);
    job.client = (port == PORT_RETX) ? PAY_RETX : PAY_REQ;
    job.qpn = desc.qpn;
    job.gen = desc.gen;
    job.epoch = desc.epoch;
    job.check_epoch = 1'b1;
    job.opcode = desc.opcode;
    job.psn = desc.psn;
    job.ack_req = desc.ack_req;
    if (opcode_has_reth(desc.opcode)) begin
      job.ext = {desc.reth_va, desc.reth_rkey, desc.reth_length};
      job.header_bytes = 7'(BASE_HDR_BYTES + RETH_BYTES);
    end
    job.payload_length = desc.payload_length;
    job.host = !desc.payload_inline && desc.payload_length != '0;
    job.inline_payload = desc.payload_inline && desc.payload_length != '0;
    return place_payload(job, job.host ? desc.payload_offset : '0);
  endfunction

  // Read response descriptor to frame
  // verilator lint_off UNUSEDSIGNAL
  // Every response frame is reported, so the job's last frame needs no mark.
  function automatic tx_job_t job_of_response(input tx_rsp_desc_t desc);
    // verilator lint_on UNUSEDSIGNAL
    tx_job_t job;
    job = empty_job(PORT_RSP);
    job.client = PAY_RSP;
    job.qpn = desc.qpn;
    job.gen = desc.gen;
    job.job = desc.job;
    job.opcode = desc.opcode;
    job.psn = desc.psn;
    if (opcode_has_aeth(desc.opcode)) begin
      job.ext = {desc.syndrome, desc.msn, 96'd0};
      job.header_bytes = 7'(BASE_HDR_BYTES + AETH_BYTES);
    end
    job.payload_length = desc.payload_length;
    job.host = desc.payload_length != '0;
    return place_payload(job, desc.payload_offset);
  endfunction

  // ACK or NAK descriptor to frame
  function automatic tx_job_t job_of_ack(input tx_ack_desc_t desc);
    tx_job_t job;
    job = empty_job(PORT_ACK);
    job.qpn = desc.qpn;
    job.opcode = OP_ACKNOWLEDGE;
    job.psn = desc.psn;
    job.ext = {desc.syndrome, desc.msn, 96'd0};
    job.header_bytes = 7'(BASE_HDR_BYTES + AETH_BYTES);
    return place_payload(job, '0);
  endfunction

endpackage
