// IPv4 header checksum

module rcz_ipv4_csum #(
    localparam int HEADER_BYTES = 20,
    localparam int HEADER_W = 8 * HEADER_BYTES,
    localparam int WORD_W = 16
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                header_valid,
    input  logic                header_check,
    input  logic [HEADER_W-1:0] header_data,
    output logic                checksum_valid,
    output logic [  WORD_W-1:0] checksum_value,
    output logic                checksum_zero
);

  localparam int WORDS = HEADER_BYTES / 2;
  localparam int CHECKSUM_WORD = 5;
  localparam int BYTE_W = 8;

  typedef logic [WORD_W-1:0] word_t;

  // Every carry vector wraps its top bit to bit 0, because 2^16 equals 1 in the one's
  // complement sum. The tree therefore stays 16 bits wide and needs no final carry fold.
  function automatic logic [2*WORD_W-1:0] compress(input word_t first, input word_t second,
                                                   input word_t third);
    word_t sum;
    word_t carry;
    sum   = first ^ second ^ third;
    carry = (first & second) | (first & third) | (second & third);
    return {sum, carry[WORD_W-2:0], carry[WORD_W-1]};
  endfunction

  word_t            words_s1          [WORDS];
  word_t            level1_s1         [    7];
  word_t            level2_s1         [    5];
  word_t            level3_s1         [    4];
  word_t            level4_s1         [    3];
  word_t            level5_s1         [    2];

  logic             valid_s2;
  word_t            sum_s2;
  word_t            carry_s2;
  logic  [WORD_W:0] total_s2;
  word_t            total_plus_one_s2;
  word_t            folded_s2;
  word_t            checksum_s2;

  // Split header into network-order words
  always_comb begin
    for (int index = 0; index < WORDS; index++) begin
      words_s1[index] = {
        header_data[2*index*BYTE_W+:BYTE_W], header_data[(2*index+1)*BYTE_W+:BYTE_W]
      };
    end
    if (!header_check) begin
      words_s1[CHECKSUM_WORD] = '0;
    end
  end

  // Reduce ten words to two
  always_comb begin
    {level1_s1[0], level1_s1[1]} = compress(words_s1[0], words_s1[1], words_s1[2]);
    {level1_s1[2], level1_s1[3]} = compress(words_s1[3], words_s1[4], words_s1[5]);
    {level1_s1[4], level1_s1[5]} = compress(words_s1[6], words_s1[7], words_s1[8]);
    level1_s1[6] = words_s1[9];

    {level2_s1[0], level2_s1[1]} = compress(level1_s1[0], level1_s1[1], level1_s1[2]);
    {level2_s1[2], level2_s1[3]} = compress(level1_s1[3], level1_s1[4], level1_s1[5]);
    level2_s1[4] = level1_s1[6];

    {level3_s1[0], level3_s1[1]} = compress(level2_s1[0], level2_s1[1], level2_s1[2]);
    level3_s1[2] = level2_s1[3];
    level3_s1[3] = level2_s1[4];

    {level4_s1[0], level4_s1[1]} = compress(level3_s1[0], level3_s1[1], level3_s1[2]);
    level4_s1[2] = level3_s1[3];

    {level5_s1[0], level5_s1[1]} = compress(level4_s1[0], level4_s1[1], level4_s1[2]);
  end

  // Register partial sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= header_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (header_valid) begin
      sum_s2   <= level5_s1[0];
      carry_s2 <= level5_s1[1];
    end
  end

  // Add with end-around carry
  assign total_s2 = {1'b0, sum_s2} + {1'b0, carry_s2};
  assign total_plus_one_s2 = sum_s2 + carry_s2 + 1'b1;
  assign folded_s2 = total_s2[WORD_W] ? total_plus_one_s2 : total_s2[WORD_W-1:0];
  assign checksum_s2 = ~folded_s2;

  // Register result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checksum_valid <= 1'b0;
    end else begin
      checksum_valid <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      checksum_value <= checksum_s2;
      checksum_zero  <= checksum_s2 == '0;
    end
  end

endmodule
