// RoCEv2 ICRC engine

module rcz_icrc
  import rcz_pkg::DATA_W;
  import rcz_pkg::KEEP_W;
  import rcz_crc32_table_pkg::*;
#(
    parameter bit FRAME_HAS_ICRC = 1'b0
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               frame_valid,
    input  logic [ DATA_W-1:0] frame_data,
    input  logic [ KEEP_W-1:0] frame_keep,
    input  logic               frame_first,
    input  logic               frame_last,
    output logic               icrc_valid,
    output logic [CRC32_W-1:0] icrc_value,
    output logic               icrc_match
);

  // Cycles from a last beat at the ports to its result, which the bound checker reads
  localparam int ICRC_LATENCY = rcz_pkg::ICRC_LATENCY;

  // Register stages below: input beat, contribution, running state, coarse undo, result
  localparam int PIPELINE_STAGES = 5;

  localparam int BYTE_W = 8;
  localparam int ICRC_BYTES = CRC32_W / BYTE_W;
  localparam int BYTE_INDEX_W = $clog2(KEEP_W);
  localparam int UNDO_FINE_W = $clog2(CRC32_UNDO_FINE_STEPS);
  localparam int UNDO_COARSE_W = $clog2(CRC32_UNDO_COARSE_STEPS);
  localparam int UNDO_W = UNDO_COARSE_W + UNDO_FINE_W;
  localparam int TAIL_BYTES = ICRC_BYTES - 1;
  localparam int WINDOW_W = DATA_W + TAIL_BYTES * BYTE_W;

  // Byte offsets in the first beat
  localparam int PLACEHOLDER_BYTE = 10;
  localparam int IPV4_BYTE = 14;
  localparam int IPV4_TOS_BYTE = IPV4_BYTE + 1;
  localparam int IPV4_TTL_BYTE = IPV4_BYTE + 8;
  localparam int IPV4_CHECKSUM_BYTE = IPV4_BYTE + 10;
  localparam int UDP_BYTE = IPV4_BYTE + 20;
  localparam int UDP_CHECKSUM_BYTE = UDP_BYTE + 6;
  localparam int BTH_BYTE = UDP_BYTE + 8;
  localparam int BTH_RESERVED_BYTE = BTH_BYTE + 4;

  function automatic logic [DATA_W-1:0] expand_bytes(input logic [KEEP_W-1:0] mask);
    logic [DATA_W-1:0] bits;
    for (int index = 0; index < KEEP_W; index++) begin
      bits[index*BYTE_W+:BYTE_W] = {BYTE_W{mask[index]}};
    end
    return bits;
  endfunction

  // The register starts at zero instead of all ones, which turns the eight ones bytes of the
  // LRH placeholder into four zero bytes and four ones bytes. Leading zeros leave a zero-start
  // register unchanged, so the Ethernet header is replaced by zeros ending in four ones bytes.
  function automatic logic [KEEP_W-1:0] first_beat_ones();
    logic [KEEP_W-1:0] ones;
    ones = '0;
    ones[PLACEHOLDER_BYTE+:ICRC_BYTES] = '1;
    ones[IPV4_TOS_BYTE] = 1'b1;
    ones[IPV4_TTL_BYTE] = 1'b1;
    ones[IPV4_CHECKSUM_BYTE+:2] = '1;
    ones[UDP_CHECKSUM_BYTE+:2] = '1;
    ones[BTH_RESERVED_BYTE] = 1'b1;
    return ones;
  endfunction

  // Check the pipeline against the latency its users assume
  if (PIPELINE_STAGES != ICRC_LATENCY) begin : g_latency_error
    $error(
        "rcz_icrc: the pipeline has %0d stages, the package latency is %0d",
        PIPELINE_STAGES,
        ICRC_LATENCY
    );
  end

  // Check table width and depth
  if (DATA_W != rcz_crc32_table_pkg::CRC32_BEAT_W) begin : g_width_error
    $error("rcz_icrc: DATA_W differs from the beat width of the CRC tables");
  end
  if (CRC32_UNDO_COARSE_DEPTH != (1 << UNDO_COARSE_W) ||
      CRC32_UNDO_FINE_DEPTH != (1 << UNDO_FINE_W)) begin : g_depth_error
    $error("rcz_icrc: an undo table does not cover every value of its index");
  end

  localparam logic [DATA_W-1:0] FIRST_ONES = expand_bytes(first_beat_ones());
  localparam logic [DATA_W-1:0] FIRST_CLEAR = expand_bytes(
      KEEP_W'((64'd1 << PLACEHOLDER_BYTE) - 64'd1)
  );

  logic                     frame_valid_s1;
  logic [       DATA_W-1:0] frame_data_s1;
  logic [       KEEP_W-1:0] frame_keep_s1;
  logic                     frame_first_s1;
  logic                     frame_last_s1;
  logic [       DATA_W-1:0] masked_data_s1;
  logic [      CRC32_W-1:0] contribution_s1;
  logic [       KEEP_W-1:0] last_byte_onehot_s1;
  logic [ BYTE_INDEX_W-1:0] last_byte_index_s1;
  logic [ BYTE_INDEX_W-1:0] pad_bytes_s1;
  logic [       UNDO_W-1:0] undo_bytes_s1;
  logic [      CRC32_W-1:0] received_icrc_s1;

  logic                     valid_s2;
  logic                     first_s2;
  logic                     last_s2;
  logic [      CRC32_W-1:0] contribution_s2;
  logic [       UNDO_W-1:0] undo_bytes_s2;
  logic [      CRC32_W-1:0] received_icrc_s2;
  logic [      CRC32_W-1:0] fold_s2;

  logic [      CRC32_W-1:0] crc_state_s3;
  logic                     done_s3;
  logic [       UNDO_W-1:0] undo_bytes_s3;
  logic [      CRC32_W-1:0] received_icrc_s3;
  logic [UNDO_COARSE_W-1:0] undo_coarse_s3;
  logic [      CRC32_W-1:0] coarse_s3;

  logic                     done_s4;
  logic [      CRC32_W-1:0] coarse_s4;
  logic [  UNDO_FINE_W-1:0] undo_fine_s4;
  logic [      CRC32_W-1:0] received_icrc_s4;
  logic [      CRC32_W-1:0] final_state_s4;
  logic [      CRC32_W-1:0] icrc_value_s4;

  // Register input beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_s1 <= 1'b0;
      frame_first_s1 <= 1'b0;
      frame_last_s1  <= 1'b0;
    end else begin
      frame_valid_s1 <= frame_valid;
      if (frame_valid) begin
        frame_first_s1 <= frame_first;
        frame_last_s1  <= frame_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frame_valid) begin
      frame_data_s1 <= frame_data;
      frame_keep_s1 <= frame_keep;
    end
  end

  // Mask invariant fields and idle bytes
  always_comb begin
    masked_data_s1 = frame_data_s1;
    if (frame_first_s1) begin
      masked_data_s1 = (frame_data_s1 & ~FIRST_CLEAR) | FIRST_ONES;
    end
    masked_data_s1 = masked_data_s1 & expand_bytes(frame_keep_s1);
  end

  // Compute beat contribution
  always_comb begin
    for (int bit_index = 0; bit_index < CRC32_W; bit_index++) begin
      contribution_s1[bit_index] = ^(masked_data_s1 & CRC32_BEAT_TAPS[bit_index]);
    end
  end

  // Locate last valid byte
  always_comb begin
    last_byte_onehot_s1 = frame_keep_s1 & ~(frame_keep_s1 >> 1);
    last_byte_index_s1  = '0;
    for (int index = 0; index < KEEP_W; index++) begin
      last_byte_index_s1 |= last_byte_onehot_s1[index] ? BYTE_INDEX_W'(index) : '0;
    end
  end

  // The last beat runs through the loop padded with trailing zero bytes, which keeps the loop
  // one fixed matrix wide. Stages 3 and 4 remove the padding again with the inverse zero-byte
  // step, and in a receive frame also the four ICRC bytes, which turns the register into the
  // state before the ICRC xor the received ICRC.
  assign pad_bytes_s1  = ~last_byte_index_s1;
  assign undo_bytes_s1 = UNDO_W'(pad_bytes_s1) + (FRAME_HAS_ICRC ? UNDO_W'(ICRC_BYTES) : '0);

  if (FRAME_HAS_ICRC) begin : g_receive_word
    logic [TAIL_BYTES*BYTE_W-1:0] previous_tail_s1;
    logic [         WINDOW_W-1:0] window_s1;

    // Keep end of previous beat
    always_ff @(posedge clk) begin
      if (frame_valid_s1) begin
        previous_tail_s1 <= frame_data_s1[DATA_W-1-:TAIL_BYTES*BYTE_W];
      end
    end

    // Extract received ICRC
    assign window_s1 = {frame_data_s1, previous_tail_s1};
    assign received_icrc_s1 = CRC32_W'(window_s1 >> (BYTE_W * last_byte_index_s1));
  end else begin : g_no_receive_word
    assign received_icrc_s1 = '0;
  end

  // Register beat contribution
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      first_s2 <= 1'b0;
      last_s2  <= 1'b0;
    end else begin
      valid_s2 <= frame_valid_s1;
      if (frame_valid_s1) begin
        first_s2 <= frame_first_s1;
        last_s2  <= frame_last_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frame_valid_s1) begin
      contribution_s2  <= contribution_s1;
      undo_bytes_s2    <= undo_bytes_s1;
      received_icrc_s2 <= received_icrc_s1;
    end
  end

  // Fold beat into running state
  always_comb begin
    for (int bit_index = 0; bit_index < CRC32_W; bit_index++) begin
      fold_s2[bit_index] = ^(crc_state_s3 & CRC32_FOLD_TAPS[bit_index]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      crc_state_s3 <= first_s2 ? contribution_s2 : fold_s2 ^ contribution_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s3 <= 1'b0;
    end else begin
      done_s3 <= valid_s2 && last_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2 && last_s2) begin
      undo_bytes_s3    <= undo_bytes_s2;
      received_icrc_s3 <= received_icrc_s2;
    end
  end

  // Remove padding in steps of eight bytes
  assign undo_coarse_s3 = undo_bytes_s3[UNDO_W-1:UNDO_FINE_W];

  always_comb begin
    for (int bit_index = 0; bit_index < CRC32_W; bit_index++) begin
      coarse_s3[bit_index] = ^(crc_state_s3 & CRC32_UNDO_COARSE_TAPS[undo_coarse_s3][bit_index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_s4 <= 1'b0;
    end else begin
      done_s4 <= done_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (done_s3) begin
      coarse_s4        <= coarse_s3;
      undo_fine_s4     <= undo_bytes_s3[UNDO_FINE_W-1:0];
      received_icrc_s4 <= received_icrc_s3;
    end
  end

  // Remove remaining padding bytes
  always_comb begin
    for (int bit_index = 0; bit_index < CRC32_W; bit_index++) begin
      final_state_s4[bit_index] = ^(coarse_s4 & CRC32_UNDO_FINE_TAPS[undo_fine_s4][bit_index]);
    end
  end

  assign icrc_value_s4 = ~final_state_s4 ^ received_icrc_s4;

  // Register result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      icrc_valid <= 1'b0;
    end else begin
      icrc_valid <= done_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (done_s4) begin
      icrc_value <= icrc_value_s4;
    end
  end

  // A good receive frame leaves the register all ones once the ICRC bytes are removed
  if (FRAME_HAS_ICRC) begin : g_match
    always_ff @(posedge clk) begin
      if (done_s4) begin
        icrc_match <= &final_state_s4;
      end
    end
  end else begin : g_no_match
    assign icrc_match = 1'b0;
  end

endmodule
