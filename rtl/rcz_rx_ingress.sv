// Receive ingress and buffer write

module rcz_rx_ingress
  import rcz_pkg::*;
  import rcz_rx_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         mac_rx_tvalid,
    output logic                         mac_rx_tready,
    input  data_t                        mac_rx_tdata,
    input  keep_t                        mac_rx_tkeep,
    input  logic                         mac_rx_tlast,
    input  logic                         mac_rx_tuser,
    input  logic                         qpc_rx_init_busy,
    input  logic                         drain_ingress_free_valid,
    input  frame_beats_t                 drain_ingress_free_beats,
    output logic                         ingress_buffer_write_en,
    output buf_addr_t                    ingress_buffer_write_addr,
    output data_t                        ingress_buffer_write_data,
    output logic                         ingress_classify_end_valid_s1,
    output rx_frame_end_t                ingress_classify_end_s1,
    output logic          [HEADER_W-1:0] ingress_classify_header_s1,
    output logic                         ingress_classify_icrc_match
);

  // Beats are counted far enough to find the end of any IPv4 packet
  localparam int IndexW = 11;
  localparam int IpLastW = 17;
  localparam int IpLengthByte = ETH_HDR_BYTES + 2;
  localparam int UpperW = HEADER_W - DATA_W;

  logic                          tready_q;
  logic                          beat_fire;
  logic                          first_beat;
  logic                          in_frame_q;
  logic          [   IndexW-1:0] beat_index_q;
  logic                          oversize_q;
  logic                          over_limit;
  logic                          mac_bad_end;
  logic                          store;
  logic                          rewind;

  logic          [BUF_PTR_W-1:0] write_ptr_q;
  logic          [BUF_PTR_W-1:0] write_ptr_next;
  logic          [BUF_PTR_W-1:0] frame_start_q;
  logic          [BUF_PTR_W-1:0] free_ptr_q;
  logic          [BUF_PTR_W-1:0] free_ptr_next;
  logic          [BUF_PTR_W-1:0] used_next;

  logic          [         15:0] ip_length_first;
  logic          [  IpLastW-1:0] ip_last_first;
  logic          [   IndexW-1:0] end_beat_first;
  keep_t                         end_mask_first;
  logic          [   IndexW-1:0] end_beat_q;
  keep_t                         end_mask_q;
  logic          [   IndexW-1:0] end_beat_current;
  logic                          end_next_q;
  logic                          past_end_q;
  logic                          is_end;
  keep_t                         end_mask;
  logic                          icrc_frame_valid;
  logic                          icrc_frame_last;
  keep_t                         icrc_frame_keep;
  // verilator lint_off UNUSEDSIGNAL
  // The receive check needs only the match flag, which holds until the next result.
  logic                          icrc_valid;
  logic          [         31:0] icrc_value;
  // verilator lint_on UNUSEDSIGNAL

  beat_count_t                   keep_bytes;
  data_t                         keep_bits;
  logic                          end_valid_q;
  rx_frame_end_t                 end_q;
  logic          [ HEADER_W-1:0] header_q;
  logic                          write_en_q;
  buf_addr_t                     write_addr_q;
  data_t                         write_data_q;

  assign mac_rx_tready = tready_q;
  assign beat_fire = mac_rx_tvalid && tready_q;
  assign first_beat = !in_frame_q;
  assign over_limit = beat_index_q >= IndexW'(FRAME_BEATS_MAX);
  assign mac_bad_end = mac_rx_tlast && mac_rx_tuser;

  // Store beats of frames that can still be kept
  assign store = beat_fire && !oversize_q && !over_limit && !mac_bad_end;
  assign rewind = beat_fire && (over_limit || mac_bad_end);

  // Track frame position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q   <= 1'b0;
      beat_index_q <= '0;
      oversize_q   <= 1'b0;
    end else if (beat_fire) begin
      in_frame_q <= !mac_rx_tlast;
      oversize_q <= !mac_rx_tlast && (oversize_q || over_limit);
      if (mac_rx_tlast) begin
        beat_index_q <= '0;
      end else if (beat_index_q != '1) begin
        beat_index_q <= beat_index_q + 1'b1;
      end
    end
  end

  // Move the write pointer, back to the frame start for a dropped frame
  always_comb begin
    write_ptr_next = write_ptr_q;
    if (rewind) begin
      write_ptr_next = frame_start_q;
    end else if (store) begin
      write_ptr_next = write_ptr_q + 1'b1;
    end
  end

  assign free_ptr_next = free_ptr_q +
      (drain_ingress_free_valid ? BUF_PTR_W'(drain_ingress_free_beats) : '0);
  assign used_next = write_ptr_next - free_ptr_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q   <= '0;
      frame_start_q <= '0;
      free_ptr_q    <= '0;
      tready_q      <= 1'b0;
    end else begin
      write_ptr_q <= write_ptr_next;
      free_ptr_q  <= free_ptr_next;
      if (beat_fire && mac_rx_tlast) begin
        frame_start_q <= write_ptr_next;
      end
      tready_q <= !qpc_rx_init_busy && !used_next[BUF_PTR_W-1];
    end
  end

  // Find the last IPv4 byte, where the ICRC ends
  assign ip_length_first = {
    mac_rx_tdata[IpLengthByte*BYTE_W+:BYTE_W], mac_rx_tdata[(IpLengthByte+1)*BYTE_W+:BYTE_W]
  };
  assign ip_last_first = IpLastW'(ip_length_first) + IpLastW'(ETH_HDR_BYTES - 1);
  assign end_beat_first = ip_last_first[IpLastW-1:BEAT_OFFSET_W];
  assign end_mask_first = keep_through(ip_last_first[BEAT_OFFSET_W-1:0]);
  assign end_beat_current = first_beat ? end_beat_first : end_beat_q;
  assign is_end = first_beat ? (end_beat_first == '0) : end_next_q;
  assign end_mask = first_beat ? end_mask_first : end_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_beat_q <= '0;
      end_next_q <= 1'b0;
      past_end_q <= 1'b0;
    end else if (beat_fire) begin
      if (first_beat) begin
        end_beat_q <= end_beat_first;
      end
      end_next_q <= !mac_rx_tlast && ({1'b0, beat_index_q} + 1'b1 == {1'b0, end_beat_current});
      past_end_q <= !mac_rx_tlast && (past_end_q || is_end);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire && first_beat) begin
      end_mask_q <= end_mask_first;
    end
  end

  // Feed the ICRC up to the end of the IPv4 packet, skipping Ethernet padding
  assign icrc_frame_valid = beat_fire && !past_end_q;
  assign icrc_frame_last  = mac_rx_tlast || is_end;
  assign icrc_frame_keep  = mac_rx_tkeep & (is_end ? end_mask : '1);

  rcz_icrc #(
      .FRAME_HAS_ICRC(1'b1)
  ) u_icrc (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_valid(icrc_frame_valid),
      .frame_data (mac_rx_tdata),
      .frame_keep (icrc_frame_keep),
      .frame_first(first_beat),
      .frame_last (icrc_frame_last),
      .icrc_valid (icrc_valid),
      .icrc_value (icrc_value),
      .icrc_match (ingress_classify_icrc_match)
  );

  // Count bytes of the last beat
  always_comb begin
    keep_bytes = '0;
    for (int index = 0; index < KEEP_W; index++) begin
      if (mac_rx_tkeep[index]) begin
        keep_bytes = BEAT_COUNT_W'(index + 1);
      end
    end
  end

  assign keep_bits = expand_keep(mac_rx_tkeep);

  // Capture header bytes, zero past the frame end
  always_ff @(posedge clk) begin
    if (beat_fire && first_beat) begin
      header_q[DATA_W-1:0] <= mac_rx_tdata & keep_bits;
      header_q[HEADER_W-1:DATA_W] <= '0;
    end else if (beat_fire && beat_index_q == IndexW'(1)) begin
      header_q[HEADER_W-1:DATA_W] <= mac_rx_tdata[UpperW-1:0] & keep_bits[UpperW-1:0];
    end
  end

  // Report frame end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q <= 1'b0;
    end else begin
      end_valid_q <= beat_fire && mac_rx_tlast;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire && mac_rx_tlast) begin
      end_q.start <= frame_start_q[BUF_ADDR_W-1:0];
      end_q.beats <= FRAME_BEATS_W'(beat_index_q + 1'b1);
      end_q.bytes    <= {beat_index_q[FRAME_LEN_W-BEAT_OFFSET_W-1:0], BEAT_OFFSET_W'(0)} +
          FRAME_LEN_W'(keep_bytes);
      end_q.mac_bad <= mac_rx_tuser;
      end_q.oversize <= oversize_q || over_limit;
    end
  end

  assign ingress_classify_end_valid_s1 = end_valid_q;
  assign ingress_classify_end_s1 = end_q;
  assign ingress_classify_header_s1 = header_q;

  // Write stored beats one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_en_q <= 1'b0;
    end else begin
      write_en_q <= store;
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      write_addr_q <= write_ptr_q[BUF_ADDR_W-1:0];
      write_data_q <= mac_rx_tdata;
    end
  end

  assign ingress_buffer_write_en   = write_en_q;
  assign ingress_buffer_write_addr = write_addr_q;
  assign ingress_buffer_write_data = write_data_q;

endmodule
