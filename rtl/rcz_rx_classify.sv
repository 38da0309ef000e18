// Receive header parse and classification

module rcz_rx_classify
  import rcz_pkg::*;
  import rcz_rx_pkg::*;
#(
    parameter int NUM_QP = NUM_QP_DEFAULT
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The receive path reads only the local address and the PKey.
    input  global_cfg_t                     csr_all_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                            ingress_classify_end_valid_s1,
    input  rx_frame_end_t                   ingress_classify_end_s1,
    input  logic             [HEADER_W-1:0] ingress_classify_header_s1,
    input  logic                            ingress_classify_icrc_match,
    output logic                            rx_qpc_state_read,
    output qpn_t                            rx_qpc_state_qpn,
    input  rx_state_t                       qpc_rx_state,
    output logic                            classify_exc_candidate_valid_s4,
    output buf_addr_t                       classify_exc_candidate_start_s4,
    output logic                            classify_exc_frame_valid_s5,
    output rx_exc_frame_t                   classify_exc_frame_s5,
    input  logic                            exc_classify_fit_s5,
    output logic                            classify_disp_self_valid_s5,
    output tag_t                            classify_disp_self_tag_s5,
    output logic                            classify_drain_record_valid_s5,
    output rx_frame_record_t                classify_drain_record_s5,
    output logic                            rx_resp_req_valid,
    input  logic                            resp_rx_req_ready,
    output rx_req_hdr_t                     rx_resp_req,
    output logic                            rx_retx_hdr_valid,
    input  logic                            retx_rx_hdr_ready,
    output rx_rsp_hdr_t                     rx_retx_hdr,
    output tag_t                            classify_all_arrival_next,
    output logic                            classify_csr_mac_bad,
    output logic                            classify_csr_buf_drop,
    output logic                            classify_csr_csum_drop,
    output logic                            classify_csr_icrc_drop,
    output logic                            classify_csr_state_drop
);

  localparam int EthTypeByte = 12;
  localparam int IpByte = ETH_HDR_BYTES;
  localparam int IpLengthByte = IpByte + 2;
  localparam int IpFlagsByte = IpByte + 6;
  localparam int IpProtoByte = IpByte + 9;
  localparam int IpDestByte = IpByte + 16;
  localparam int UdpByte = IpByte + IPV4_HDR_BYTES;
  localparam int UdpPortByte = UdpByte + 2;
  localparam int UdpLengthByte = UdpByte + 4;
  localparam int BthByte = UdpByte + UDP_HDR_BYTES;
  localparam int BthFlagsByte = BthByte + 1;
  localparam int BthPkeyByte = BthByte + 2;
  localparam int BthQpnByte = BthByte + 5;
  localparam int BthAckByte = BthByte + 8;
  localparam int BthPsnByte = BthByte + 9;
  localparam int MinPacketBytes = IPV4_HDR_BYTES + UDP_HDR_BYTES + BTH_BYTES + ICRC_BYTES;
  localparam int IpHeaderW = IPV4_HDR_BYTES * BYTE_W;
  localparam int PayloadStartW = 7;
  localparam int BeatsSumW = PKT_LEN_W + 1;
  localparam logic [7:0] OpcodeLast = 8'h12;
  localparam logic [7:0] OpcodeLastRequest = 8'h0C;
  localparam logic [7:0] VersionIhl = 8'h45;
  localparam int FragmentMoreBit = 5;

  // Stage 1 follows the last beat of a frame, so stage 5 sees the ICRC result of that beat
  localparam int IcrcVerdictStage = 5;

  typedef struct packed {
    logic [7:0] opcode;
    wire_psn_t psn;
    logic ack_req;
    qpn_t qpn;
    logic [EXT_W-1:0] ext;
  } fields_t;

  typedef struct packed {
    rx_frame_end_t frame;
    fields_t fields;
    logic not_ipv4;
    logic ip_header_bad;
    logic length_bad;
    logic not_roce;
    logic not_local;
    logic udp_length_bad;
    logic [15:0] total_length;
    logic [4:0] ext_bytes;
    logic [1:0] pad;
    logic qp0;
    logic qp1;
    logic bth_bad;
    logic opcode_bad;
    logic qpn_range_bad;
    logic request;
  } parse_t;

  typedef struct packed {
    rx_frame_end_t frame;
    fields_t fields;
    gen_t gen;
    logic not_ipv4;
    logic ip_header_bad;
    logic length_bad;
    logic not_roce;
    logic not_local;
    logic malformed;
    rx_outcome_e late_outcome;
    exc_reason_e late_reason;
    logic [4:0] ext_bytes;
    pkt_len_t payload_length;
  } check_t;

  typedef struct packed {
    rx_frame_end_t frame;
    fields_t fields;
    gen_t gen;
    rx_outcome_e outcome;
    exc_reason_e reason;
    logic icrc_gated;
    logic payload_beat;
    logic [BEAT_OFFSET_W-1:0] payload_offset;
    pkt_len_t payload_length;
  } decide_t;

  typedef struct packed {
    rx_frame_end_t frame;
    rx_outcome_e outcome;
    exc_reason_e reason;
    logic icrc_gated;
    beat_count_t last_bytes;
    logic payload_beat;
    frame_beats_t payload_beats;
    logic [BEAT_OFFSET_W-1:0] payload_offset;
    pkt_len_t payload_length;
    rx_req_hdr_t req_hdr;
    rx_rsp_hdr_t rsp_hdr;
  } final_t;

  // Big-endian field of up to four header bytes
  function automatic logic [31:0] header_field(input logic [HEADER_W-1:0] header, input int first,
                                               input int bytes);
    logic [31:0] value;
    value = '0;
    for (int index = 0; index < bytes; index++) begin
      value = {value[23:0], header[(first+index)*BYTE_W+:BYTE_W]};
    end
    return value;
  endfunction

  // Big-endian field of up to eight extended header bytes
  function automatic logic [63:0] ext_field(input logic [EXT_W-1:0] ext, input int first,
                                            input int bytes);
    logic [63:0] value;
    value = '0;
    for (int index = 0; index < bytes; index++) begin
      value = {value[55:0], ext[(first+index)*BYTE_W+:BYTE_W]};
    end
    return value;
  endfunction

  logic          [            HEADER_W-1:0] header_s1;
  rx_frame_end_t                            frame_s1;
  parse_t                                   parse_s1;
  logic          [                    23:0] dest_qpn_s1;
  logic          [                    15:0] pkey_s1;
  logic                                     pkey_match_s1;
  logic          [                     3:0] version_s1;
  logic          [                     7:0] ip_flags_s1;

  logic                                     valid_s2;
  parse_t                                   parse_s2;
  logic          [                    15:0] min_total_s2;
  logic                                     too_short_s2;
  logic          [                    15:0] padded_s2;
  logic                                     unknown_qp_s2;
  logic                                     takes_request_s2;
  logic                                     takes_response_s2;
  check_t                                   check_s2;

  logic                                     valid_s3;
  check_t                                   check_s3;
  // verilator lint_off UNUSEDSIGNAL
  // The check runs at a fixed latency and needs only the zero flag.
  logic                                     checksum_valid_s3;
  logic          [                    15:0] checksum_value_s3;
  // verilator lint_on UNUSEDSIGNAL
  logic                                     checksum_good_s3;
  logic          [       PayloadStartW-1:0] payload_start_s3;
  decide_t                                  decide_s3;

  logic                                     valid_s4;
  decide_t                                  decide_s4;
  // verilator lint_off UNUSEDSIGNAL
  // The low bits are the byte position inside the last beat.
  logic          [           BeatsSumW-1:0] payload_end_s4;
  // verilator lint_on UNUSEDSIGNAL
  final_t                                   final_s4;

  logic                                     valid_s5;
  final_t                                   final_s5;
  logic                                     icrc_good_s5;
  logic                                     icrc_drop_s5;
  logic                                     tagged_s5;
  logic                                     to_responder_s5;
  logic                                     to_tracker_s5;
  tag_t                                     arrival_next_q;
  rx_req_hdr_t                              req_push_s5;
  rx_rsp_hdr_t                              rsp_push_s5;

  // verilator lint_off UNUSEDSIGNAL
  // The bound checker reads the queue levels.
  logic                                     req_push_ready;
  logic                                     rsp_push_ready;
  logic          [$clog2(DISP_SLOTS+1)-1:0] req_count;
  logic          [$clog2(DISP_SLOTS+1)-1:0] rsp_count;
  // verilator lint_on UNUSEDSIGNAL

  // Parse fixed header fields
  assign header_s1 = ingress_classify_header_s1;
  assign frame_s1 = ingress_classify_end_s1;
  assign dest_qpn_s1 = 24'(header_field(header_s1, BthQpnByte, 3));
  assign pkey_s1 = 16'(header_field(header_s1, BthPkeyByte, 2));
  assign pkey_match_s1 = (pkey_s1[14:0] == csr_all_cfg.pkey[14:0]) &&
      (pkey_s1[15] || csr_all_cfg.pkey[15]);
  assign version_s1 = header_s1[BthFlagsByte*BYTE_W+:4];
  assign ip_flags_s1 = header_s1[IpFlagsByte*BYTE_W+:BYTE_W];

  always_comb begin
    parse_s1 = '0;
    parse_s1.frame = frame_s1;
    parse_s1.fields.opcode = header_s1[BthByte*BYTE_W+:BYTE_W];
    parse_s1.fields.psn = wire_psn_t'(header_field(header_s1, BthPsnByte, 3));
    parse_s1.fields.ack_req = header_s1[BthAckByte*BYTE_W+7];
    parse_s1.fields.ext = header_s1[BASE_HDR_BYTES*BYTE_W+:EXT_W];
    parse_s1.total_length = 16'(header_field(header_s1, IpLengthByte, 2));
    parse_s1.not_ipv4 = (frame_s1.bytes < FRAME_LEN_W'(ETH_HDR_BYTES)) ||
        (16'(header_field(header_s1, EthTypeByte, 2)) != ETHERTYPE_IPV4);
    parse_s1.ip_header_bad = (header_s1[IpByte*BYTE_W+:BYTE_W] != VersionIhl) ||
        ip_flags_s1[FragmentMoreBit] || (ip_flags_s1[4:0] != '0) ||
        (header_s1[(IpFlagsByte+1)*BYTE_W+:BYTE_W] != '0);
    parse_s1.length_bad = (frame_s1.bytes < FRAME_LEN_W'(UdpByte)) ||
        (parse_s1.total_length < 16'(IPV4_HDR_BYTES)) ||
        (17'(frame_s1.bytes) < 17'(parse_s1.total_length) + 17'(ETH_HDR_BYTES));
    parse_s1.not_roce = (header_s1[IpProtoByte*BYTE_W+:BYTE_W] != IP_PROTO_UDP) ||
        (16'(header_field(header_s1, UdpPortByte, 2)) != ROCE_UDP_PORT);
    parse_s1.not_local = header_field(header_s1, IpDestByte, 4) != csr_all_cfg.local_ip;
    parse_s1.udp_length_bad = 16'(header_field(header_s1, UdpLengthByte, 2)) !=
        parse_s1.total_length - 16'(IPV4_HDR_BYTES);
    parse_s1.ext_bytes = ext_header_bytes(parse_s1.fields.opcode);
    parse_s1.pad = header_s1[BthFlagsByte*BYTE_W+4+:2];
    parse_s1.qp0 = dest_qpn_s1 == 24'd0;
    parse_s1.qp1 = dest_qpn_s1 == 24'd1;
    parse_s1.bth_bad = (version_s1 != '0) || !pkey_match_s1;
    parse_s1.opcode_bad = parse_s1.fields.opcode > OpcodeLast;
    parse_s1.qpn_range_bad = dest_qpn_s1 >= 24'(NUM_QP);
    parse_s1.request = parse_s1.fields.opcode <= OpcodeLastRequest;
    parse_s1.fields.qpn = parse_s1.qpn_range_bad ? '0 : qpn_t'(dest_qpn_s1);
  end

  // Read the QP state
  assign rx_qpc_state_read = ingress_classify_end_valid_s1;
  assign rx_qpc_state_qpn  = parse_s1.fields.qpn;

  // Check the IPv4 header checksum
  rcz_ipv4_csum u_checksum (
      .clk           (clk),
      .rst_n         (rst_n),
      .header_valid  (ingress_classify_end_valid_s1),
      .header_check  (1'b1),
      .header_data   (header_s1[IpByte*BYTE_W+:IpHeaderW]),
      .checksum_valid(checksum_valid_s3),
      .checksum_value(checksum_value_s3),
      .checksum_zero (checksum_good_s3)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= ingress_classify_end_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_classify_end_valid_s1) begin
      parse_s2 <= parse_s1;
    end
  end

  // Check lengths and the QP state
  assign min_total_s2 = 16'(MinPacketBytes) + 16'(parse_s2.ext_bytes);
  assign too_short_s2 = parse_s2.total_length < min_total_s2;
  assign padded_s2 = parse_s2.total_length - min_total_s2;
  assign unknown_qp_s2 = parse_s2.qpn_range_bad || !qpc_rx_state.allocated;
  assign takes_request_s2 = (qpc_rx_state.state == QPS_RTR) ||
      (qpc_rx_state.state == QPS_RTS) || (qpc_rx_state.state == QPS_SQD);
  assign takes_response_s2 = (qpc_rx_state.state == QPS_RTS) || (qpc_rx_state.state == QPS_SQD);

  always_comb begin
    check_s2 = '0;
    check_s2.frame = parse_s2.frame;
    check_s2.fields = parse_s2.fields;
    check_s2.gen = qpc_rx_state.gen;
    check_s2.not_ipv4 = parse_s2.not_ipv4;
    check_s2.ip_header_bad = parse_s2.ip_header_bad;
    check_s2.length_bad = parse_s2.length_bad;
    check_s2.not_roce = parse_s2.not_roce;
    check_s2.not_local = parse_s2.not_local;
    check_s2.malformed = parse_s2.udp_length_bad || too_short_s2 || (16'(parse_s2.pad) > padded_s2);
    check_s2.ext_bytes = parse_s2.ext_bytes;
    check_s2.payload_length = pkt_len_t'(padded_s2 - 16'(parse_s2.pad));

    // Order the checks that follow the ICRC
    check_s2.late_reason = EXC_QP0;
    if (parse_s2.qp0) begin
      check_s2.late_outcome = OUTCOME_EXCEPTION;
    end else if (parse_s2.qp1) begin
      check_s2.late_outcome = OUTCOME_EXCEPTION;
      check_s2.late_reason  = EXC_QP1;
    end else if (parse_s2.bth_bad) begin
      check_s2.late_outcome = OUTCOME_EXCEPTION;
      check_s2.late_reason  = EXC_BTH;
    end else if (parse_s2.opcode_bad) begin
      check_s2.late_outcome = OUTCOME_EXCEPTION;
      check_s2.late_reason  = EXC_OPCODE;
    end else if (unknown_qp_s2) begin
      check_s2.late_outcome = OUTCOME_EXCEPTION;
      check_s2.late_reason  = EXC_UNKNOWN_QP;
    end else if (parse_s2.request) begin
      check_s2.late_outcome = takes_request_s2 ? OUTCOME_RESPONDER : OUTCOME_DROP_STATE;
    end else begin
      check_s2.late_outcome = takes_response_s2 ? OUTCOME_TRACKER : OUTCOME_DROP_STATE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      check_s3 <= check_s2;
    end
  end

  // Apply the checks in rule order up to the ICRC
  assign payload_start_s3 = PayloadStartW'(BASE_HDR_BYTES) + PayloadStartW'(check_s3.ext_bytes);

  always_comb begin
    decide_s3 = '0;
    decide_s3.frame = check_s3.frame;
    decide_s3.fields = check_s3.fields;
    decide_s3.gen = check_s3.gen;
    decide_s3.payload_beat = payload_start_s3[BEAT_OFFSET_W];
    decide_s3.payload_offset = payload_start_s3[BEAT_OFFSET_W-1:0];
    decide_s3.payload_length = check_s3.payload_length;
    decide_s3.outcome = OUTCOME_EXCEPTION;
    decide_s3.reason = EXC_MALFORMED;
    if (check_s3.frame.mac_bad) begin
      decide_s3.outcome = OUTCOME_DROP_MAC;
    end else if (check_s3.frame.oversize) begin
      decide_s3.outcome = OUTCOME_DROP_BUF;
    end else if (check_s3.not_ipv4) begin
      decide_s3.reason = EXC_NOT_IPV4;
    end else if (check_s3.ip_header_bad) begin
      decide_s3.reason = EXC_IP_HEADER;
    end else if (check_s3.length_bad) begin
      decide_s3.reason = EXC_MALFORMED;
    end else if (!checksum_good_s3) begin
      decide_s3.outcome = OUTCOME_DROP_CSUM;
    end else if (check_s3.not_roce) begin
      decide_s3.reason = EXC_NOT_ROCE;
    end else if (check_s3.not_local) begin
      decide_s3.reason = EXC_NOT_LOCAL;
    end else if (check_s3.malformed) begin
      decide_s3.reason = EXC_MALFORMED;
    end else begin
      decide_s3.outcome = check_s3.late_outcome;
      decide_s3.reason = check_s3.late_reason;
      decide_s3.icrc_gated = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      decide_s4 <= decide_s3;
    end
  end

  // Prefetch the first beat of a likely exception frame
  assign classify_exc_candidate_valid_s4 = valid_s4 && (decide_s4.outcome == OUTCOME_EXCEPTION);
  assign classify_exc_candidate_start_s4 = decide_s4.frame.start;

  // Size the payload and build the headers
  assign payload_end_s4 = BeatsSumW'(decide_s4.payload_offset) +
      BeatsSumW'(decide_s4.payload_length) + BeatsSumW'(BEAT_BYTES - 1);

  always_comb begin
    final_s4 = '0;
    final_s4.frame = decide_s4.frame;
    final_s4.outcome = decide_s4.outcome;
    final_s4.reason = decide_s4.reason;
    final_s4.icrc_gated = decide_s4.icrc_gated;
    final_s4.last_bytes = (decide_s4.frame.bytes[BEAT_OFFSET_W-1:0] == '0) ?
        BEAT_COUNT_W'(BEAT_BYTES) : BEAT_COUNT_W'(decide_s4.frame.bytes[BEAT_OFFSET_W-1:0]);
    final_s4.payload_beat = decide_s4.payload_beat;
    final_s4.payload_offset = decide_s4.payload_offset;
    final_s4.payload_length = decide_s4.payload_length;
    final_s4.payload_beats = (decide_s4.payload_length == '0) ? '0 :
        FRAME_BEATS_W'(payload_end_s4[BeatsSumW-1:BEAT_OFFSET_W]);

    final_s4.req_hdr.qpn = decide_s4.fields.qpn;
    final_s4.req_hdr.gen = decide_s4.gen;
    final_s4.req_hdr.opcode = decide_s4.fields.opcode;
    final_s4.req_hdr.psn = decide_s4.fields.psn;
    final_s4.req_hdr.ack_req = decide_s4.fields.ack_req;
    if (opcode_carries_reth(decide_s4.fields.opcode)) begin
      final_s4.req_hdr.reth_va = ext_field(decide_s4.fields.ext, 0, 8);
      final_s4.req_hdr.reth_rkey = 32'(ext_field(decide_s4.fields.ext, 8, 4));
      final_s4.req_hdr.reth_length = len_t'(ext_field(decide_s4.fields.ext, 12, 4));
    end
    final_s4.req_hdr.payload_length = decide_s4.payload_length;
    final_s4.req_hdr.payload_offset = decide_s4.payload_offset;

    final_s4.rsp_hdr.qpn = decide_s4.fields.qpn;
    final_s4.rsp_hdr.gen = decide_s4.gen;
    final_s4.rsp_hdr.opcode = decide_s4.fields.opcode;
    final_s4.rsp_hdr.psn = decide_s4.fields.psn;
    if (opcode_carries_aeth(decide_s4.fields.opcode)) begin
      final_s4.rsp_hdr.syndrome = 8'(ext_field(decide_s4.fields.ext, 0, 1));
      final_s4.rsp_hdr.msn = msn_t'(ext_field(decide_s4.fields.ext, 1, 3));
    end
    final_s4.rsp_hdr.payload_length = decide_s4.payload_length;
    final_s4.rsp_hdr.payload_offset = decide_s4.payload_offset;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      final_s5 <= final_s4;
    end
  end

  // Check that the ICRC result lands in the verdict stage
  if (IcrcVerdictStage != ICRC_LATENCY) begin : g_bad_icrc_stage
    $error(
        "the ICRC verdict stage %0d differs from the ICRC latency %0d",
        IcrcVerdictStage,
        ICRC_LATENCY
    );
  end

  // Take the ICRC verdict
  // The flag keeps its value until the next result, which belongs to a later frame, so a
  // verdict that came before the last beat (Ethernet padding past the ICRC) is still there.
  assign icrc_good_s5 = ingress_classify_icrc_match;
  assign icrc_drop_s5 = final_s5.icrc_gated && !icrc_good_s5;

  // Release the frame
  assign tagged_s5 = valid_s5 && (final_s5.outcome != OUTCOME_DROP_MAC) &&
      (final_s5.outcome != OUTCOME_DROP_BUF);
  assign to_responder_s5 = tagged_s5 && !icrc_drop_s5 && (final_s5.outcome == OUTCOME_RESPONDER);
  assign to_tracker_s5 = tagged_s5 && !icrc_drop_s5 && (final_s5.outcome == OUTCOME_TRACKER);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_next_q <= '0;
    end else if (tagged_s5) begin
      arrival_next_q <= arrival_next_q + 1'b1;
    end
  end

  assign classify_all_arrival_next = arrival_next_q;

  assign classify_exc_frame_valid_s5 = tagged_s5 && !icrc_drop_s5 &&
      (final_s5.outcome == OUTCOME_EXCEPTION);
  assign classify_exc_frame_s5.start = final_s5.frame.start;
  assign classify_exc_frame_s5.beats = final_s5.frame.beats;
  assign classify_exc_frame_s5.last_bytes = final_s5.last_bytes;
  assign classify_exc_frame_s5.reason = final_s5.reason;

  assign classify_disp_self_valid_s5 = tagged_s5 && !to_responder_s5 && !to_tracker_s5;
  assign classify_disp_self_tag_s5 = arrival_next_q;

  assign classify_drain_record_valid_s5 = tagged_s5;
  assign classify_drain_record_s5.start = final_s5.frame.start;
  assign classify_drain_record_s5.beats = final_s5.frame.beats;
  assign classify_drain_record_s5.payload_beat = final_s5.payload_beat;
  assign classify_drain_record_s5.payload_beats = final_s5.payload_beats;
  assign classify_drain_record_s5.payload_offset = final_s5.payload_offset;
  assign classify_drain_record_s5.payload_length = final_s5.payload_length;
  assign classify_drain_record_s5.exc_copy = classify_exc_frame_valid_s5 && exc_classify_fit_s5;

  // Queue headers
  // A queue never holds more headers than there are tags in flight, so it cannot overflow.
  always_comb begin
    req_push_s5 = final_s5.req_hdr;
    req_push_s5.tag = arrival_next_q;
    rsp_push_s5 = final_s5.rsp_hdr;
    rsp_push_s5.tag = arrival_next_q;
  end

  rcz_fifo #(
      .WIDTH($bits(rx_req_hdr_t)),
      .DEPTH(DISP_SLOTS)
  ) u_req_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(to_responder_s5),
      .push_ready(req_push_ready),
      .push_data (req_push_s5),
      .pop_valid (rx_resp_req_valid),
      .pop_ready (resp_rx_req_ready),
      .pop_data  (rx_resp_req),
      .count     (req_count)
  );

  rcz_fifo #(
      .WIDTH($bits(rx_rsp_hdr_t)),
      .DEPTH(DISP_SLOTS)
  ) u_rsp_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(to_tracker_s5),
      .push_ready(rsp_push_ready),
      .push_data (rsp_push_s5),
      .pop_valid (rx_retx_hdr_valid),
      .pop_ready (retx_rx_hdr_ready),
      .pop_data  (rx_retx_hdr),
      .count     (rsp_count)
  );

  // Count drops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      classify_csr_mac_bad    <= 1'b0;
      classify_csr_buf_drop   <= 1'b0;
      classify_csr_csum_drop  <= 1'b0;
      classify_csr_icrc_drop  <= 1'b0;
      classify_csr_state_drop <= 1'b0;
    end else begin
      classify_csr_mac_bad <= valid_s5 && (final_s5.outcome == OUTCOME_DROP_MAC);
      classify_csr_buf_drop <= valid_s5 && (final_s5.outcome == OUTCOME_DROP_BUF);
      classify_csr_csum_drop <= valid_s5 && (final_s5.outcome == OUTCOME_DROP_CSUM);
      classify_csr_icrc_drop <= tagged_s5 && icrc_drop_s5;
      classify_csr_state_drop <= tagged_s5 && !icrc_drop_s5 &&
          (final_s5.outcome == OUTCOME_DROP_STATE);
    end
  end

endmodule
