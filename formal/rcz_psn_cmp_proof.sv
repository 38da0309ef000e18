// PSN function proof harness

module rcz_psn_cmp_proof (
    input logic        [               7:0] first_count,
    input logic signed [  rcz_pkg::PSN_W:0] step,
    input logic        [rcz_pkg::PSN_W-1:0] count,
    input logic        [rcz_pkg::PSN_W-1:0] offset,
    input logic        [rcz_pkg::PSN_W-1:0] size
);

  localparam int Space = 1 << rcz_pkg::PSN_W;
  localparam int Half = Space / 2;

  typedef rcz_pkg::psn_t psn_t;

  // The proof is meant for the reduced width
  if (rcz_pkg::PSN_W != 5) begin : g_bad_width
    $error("define RCZ_PSN_W to 5 for this proof");
  end

  int first_int;
  int second_int;
  int later_int;
  int sum_int;
  psn_t first_psn;
  psn_t second_psn;
  psn_t later_psn;
  rcz_pkg::psn_class_e class_expected;

  // Reduce an unbounded count into the PSN space
  function automatic psn_t wrap(input int value);
    return psn_t'(((value % Space) + Space) % Space);
  endfunction

  // Unwrapped counts and their PSNs
  always_comb begin
    first_int = int'(first_count);
    second_int = first_int + int'(step);
    later_int = first_int + int'(offset);
    sum_int = first_int + int'(count);
    first_psn = wrap(first_int);
    second_psn = wrap(second_int);
    later_psn = wrap(later_int);
    if (second_int == first_int) begin
      class_expected = rcz_pkg::PSN_EXPECTED;
    end else if (second_int < first_int) begin
      class_expected = rcz_pkg::PSN_DUPLICATE;
    end else begin
      class_expected = rcz_pkg::PSN_AHEAD;
    end
  end

  always_comb begin
    // Modular arithmetic holds everywhere
    assert (rcz_pkg::psn_add(first_psn, count) == wrap(sum_int));
    assert (rcz_pkg::psn_diff(second_psn, first_psn) == wrap(second_int - first_int));
    assert (rcz_pkg::psn_in_window(later_psn, first_psn, size) == (int'(offset) < int'(size)));

    // Order holds for counts less than half the space apart
    if (int'(step) > -Half && int'(step) < Half) begin
      assert (rcz_pkg::psn_lt(first_psn, second_psn) == (first_int < second_int));
      assert (rcz_pkg::psn_lt(second_psn, first_psn) == (second_int < first_int));
      assert (rcz_pkg::psn_le(first_psn, second_psn) == (first_int <= second_int));
      assert (rcz_pkg::psn_le(second_psn, first_psn) == (second_int <= first_int));
      assert (rcz_pkg::psn_classify(second_psn, first_psn) == class_expected);
    end
  end

endmodule
