// Transmit frame former

module rcz_tx_former
  import rcz_pkg::*;
  import rcz_tx_pkg::*;
  import rcz_crc32_table_pkg::CRC32_W;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      seq_former_valid,
    input  tx_step_t                  seq_former_step,
    input  data_t                     seq_former_data,
    // verilator lint_off UNUSEDSIGNAL
    // Headers take only some fields of the frame and of the global configuration.
    input  tx_job_t                   seq_former_job,
    input  tx_hdr_t                   qpc_build_hdr,
    input  global_cfg_t               csr_build_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      epoch_former_stale,
    output logic                      former_arb_clean,
    output logic                      former_out_valid,
    output tx_beat_t                  former_out_beat,
    output data_t                     former_out_data,
    output logic        [        2:0] former_inflight,
    output logic                      former_out_icrc_valid,
    output logic        [CRC32_W-1:0] former_out_icrc
);

  localparam int Delay = 4;
  localparam int ChecksumStage = 2;

  // Step in the former
  logic                            kill;
  logic                            kill_frame_q;
  tx_hdr_t                         table_q;
  tx_hdr_t                         table_now;
  data_t                           rotated;
  data_t                           previous_q;
  data_t                           merged;
  keep_t                           from_current;
  data_t                           current_bits;
  keep_t                           header_mask;
  keep_t                           payload_mask;
  data_t                           header_bits;
  data_t                           payload_bits;
  wire_header_t                    header;
  logic         [   HDR_MAX_W-1:0] header_lanes;
  data_t                           header_beat;
  data_t                           beat_data;
  logic                            send;
  tx_beat_t                        beat;

  // ICRC and checksum
  logic                            icrc_feed;
  keep_t                           icrc_keep;
  logic                            icrc_last;
  logic                            icrc_valid;
  logic         [ICRC_LATENCY-1:0] icrc_drop_q;
  logic                            checksum_request_q;
  logic         [  IPV4_HDR_W-1:0] checksum_header_q;
  logic                            checksum_valid;
  logic         [            15:0] checksum_value;

  // Delay line
  logic         [       Delay-1:0] delay_valid_q;
  tx_beat_t                        delay_beat_q       [Delay];
  data_t                           delay_data_q       [Delay];

  // Outputs of the checksum and ICRC blocks that only a receiver needs
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            checksum_zero;
  logic                            icrc_match;
  /* verilator lint_on UNUSEDSIGNAL */

  // Drop every beat of a frame whose epoch check failed
  assign kill = seq_former_step.start ? epoch_former_stale : kill_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_frame_q <= 1'b0;
    end else if (seq_former_valid && seq_former_step.start) begin
      kill_frame_q <= epoch_former_stale;
    end
  end

  // Hold the table row for a frame whose first beat comes a cycle after its start
  assign table_now = (seq_former_valid && seq_former_step.start) ? qpc_build_hdr : table_q;

  always_ff @(posedge clk) begin
    if (seq_former_valid && seq_former_step.start) begin
      table_q <= qpc_build_hdr;
    end
  end

  // Finish the rotation and join the beat with the end of the previous one
  assign rotated = rotate_fine(seq_former_data, seq_former_step.fine);
  assign from_current = ~lane_mask(lanes_t'(seq_former_step.shift));
  assign current_bits = expand_lanes(from_current);
  assign merged = (rotated & current_bits) | (previous_q & ~current_bits);

  always_ff @(posedge clk) begin
    if (seq_former_valid && seq_former_step.pop) begin
      previous_q <= rotated;
    end
  end

  // Build the headers
  always_comb begin
    header = '0;
    header.eth_dst = table_now.dest_mac;
    header.eth_src = csr_build_cfg.local_mac;
    header.eth_type = ETHERTYPE_IPV4;
    header.ip_version_ihl = IPV4_VERSION_IHL;
    header.ip_tos = csr_build_cfg.ip_dscp_ecn;
    header.ip_length = 16'(seq_former_job.data_end) + 16'(ICRC_BYTES) - 16'(ETH_HDR_BYTES);
    header.ip_flags_fragment = IPV4_DONT_FRAGMENT;
    header.ip_ttl = csr_build_cfg.ip_ttl;
    header.ip_protocol = IP_PROTO_UDP;
    header.ip_src = csr_build_cfg.local_ip;
    header.ip_dst = table_now.dest_ip;
    header.udp_sport = table_now.udp_sport;
    header.udp_dport = ROCE_UDP_PORT;
    header.udp_length = 16'(seq_former_job.data_end) + 16'(ICRC_BYTES) -
        16'(ETH_HDR_BYTES + IPV4_HDR_BYTES);
    header.bth_opcode = seq_former_job.opcode;
    header.bth_flags = BTH_MIGREQ | {2'b00, seq_former_job.pad, 4'h0};
    header.bth_pkey = csr_build_cfg.pkey;
    header.bth_dest_qpn = table_now.dest_qpn;
    header.bth_ack = {seq_former_job.ack_req, 7'd0};
    header.bth_psn = seq_former_job.psn;
    header.ext = seq_former_job.ext;
  end

  assign header_lanes = header_lanes_of(header);

  // Take header lanes 64 and up in the second beat
  always_comb begin
    header_beat = '0;
    if (seq_former_step.first) begin
      header_beat = header_lanes[DATA_W-1:0];
    end else begin
      header_beat[HDR_MAX_W-DATA_W-1:0] = header_lanes[HDR_MAX_W-1:DATA_W];
    end
  end

  // Join header, payload and zero padding
  assign header_mask = lane_mask(seq_former_step.header_lanes);
  assign payload_mask = lane_mask(seq_former_step.payload_lanes) & ~header_mask;
  assign header_bits = expand_lanes(header_mask);
  assign payload_bits = expand_lanes(payload_mask);
  assign beat_data = (header_beat & header_bits) | (merged & payload_bits);

  // Describe the output beat
  assign send = seq_former_valid && seq_former_step.beat && !kill;

  always_comb begin
    beat = '0;
    beat.first = seq_former_step.first;
    beat.last = seq_former_step.last;
    beat.aborted = seq_former_step.aborted;
    beat.keep_lanes = seq_former_step.keep_lanes;
    beat.icrc_here = seq_former_step.icrc_here;
    beat.icrc_pos = seq_former_step.icrc_pos;
    beat.icrc_pop = seq_former_step.last && !seq_former_step.aborted;
    beat.request = seq_former_job.check_epoch;
    beat.report = seq_former_step.report;
    beat.fault = seq_former_step.fault;
    beat.qpn = seq_former_job.qpn;
    beat.gen = seq_former_job.gen;
    beat.psn = seq_former_job.psn;
    beat.job = seq_former_job.job;
  end

  assign former_arb_clean = seq_former_valid && seq_former_step.beat &&
      seq_former_step.count_clean && !kill;

  // Compute the ICRC over the frame without its ICRC field. An aborted frame is closed with its
  // abort beat, so the engine sees whole frames, and its result is dropped.
  assign icrc_feed = send && (seq_former_step.feed || seq_former_step.aborted);
  assign icrc_keep = seq_former_step.aborted ? '1 : lane_mask(seq_former_step.feed_lanes);
  assign icrc_last = seq_former_step.aborted || seq_former_step.feed_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      icrc_drop_q <= '0;
    end else begin
      icrc_drop_q <= {icrc_drop_q[ICRC_LATENCY-2:0], send && seq_former_step.aborted};
    end
  end

  assign former_out_icrc_valid = icrc_valid && !icrc_drop_q[ICRC_LATENCY-1];

  rcz_icrc #(
      .FRAME_HAS_ICRC(1'b0)
  ) u_icrc (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_valid(icrc_feed),
      .frame_data (beat_data),
      .frame_keep (icrc_keep),
      .frame_first(seq_former_step.first),
      .frame_last (icrc_last),
      .icrc_valid (icrc_valid),
      .icrc_value (former_out_icrc),
      .icrc_match (icrc_match)
  );

  // Compute the IPv4 checksum from the registered header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checksum_request_q <= 1'b0;
    end else begin
      checksum_request_q <= send && seq_former_step.first && !seq_former_step.aborted;
    end
  end

  always_ff @(posedge clk) begin
    if (send && seq_former_step.first) begin
      checksum_header_q <= header_lanes[8*IPV4_LANE+:IPV4_HDR_W];
    end
  end

  rcz_ipv4_csum u_checksum (
      .clk           (clk),
      .rst_n         (rst_n),
      .header_valid  (checksum_request_q),
      .header_check  (1'b0),
      .header_data   (checksum_header_q),
      .checksum_valid(checksum_valid),
      .checksum_value(checksum_value),
      .checksum_zero (checksum_zero)
  );

  // Delay the beats so that a frame's last beat reaches the head of the output queue together
  // with its ICRC. The checksum of a first beat arrives as the beat leaves stage 2.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[Delay-2:0], send};
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      delay_beat_q[0] <= beat;
      delay_data_q[0] <= beat_data;
    end
  end

  for (genvar stage = 1; stage < Delay; stage++) begin : g_delay
    always_ff @(posedge clk) begin
      if (delay_valid_q[stage-1]) begin
        delay_beat_q[stage] <= delay_beat_q[stage-1];
        delay_data_q[stage] <= delay_data_q[stage-1];
        if (stage == ChecksumStage + 1 && checksum_valid) begin
          delay_data_q[stage][8*IPV4_CHECKSUM_LANE+:8] <= checksum_value[15:8];
          delay_data_q[stage][8*(IPV4_CHECKSUM_LANE+1)+:8] <= checksum_value[7:0];
        end
      end
    end
  end

  assign former_out_valid = delay_valid_q[Delay-1];
  assign former_out_beat  = delay_beat_q[Delay-1];
  assign former_out_data  = delay_data_q[Delay-1];

  // Count beats between the sequencer and the output queue
  always_comb begin
    former_inflight = 3'(seq_former_valid && seq_former_step.beat);
    for (int stage = 0; stage < Delay; stage++) begin
      former_inflight = former_inflight + 3'(delay_valid_q[stage]);
    end
  end

endmodule
