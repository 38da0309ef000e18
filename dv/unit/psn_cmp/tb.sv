// PSN function testbench

module tb;

  localparam longint Space = longint'(1) << rcz_pkg::PSN_W;
  localparam longint Half = Space / 2;
  localparam int Cycles = 200000;

  typedef rcz_pkg::psn_t psn_t;

  logic clk;
  logic run;
  int   checks;

  longint first_count;
  longint step;
  longint offset;
  longint count;
  longint size;
  psn_t first_psn;
  psn_t second_psn;
  psn_t later_psn;
  psn_t count_psn;
  psn_t size_psn;
  rcz_pkg::psn_class_e class_expected;

  // Reduce an unwrapped count into the PSN space
  function automatic psn_t wrap(input longint value);
    return psn_t'(((value % Space) + Space) % Space);
  endfunction

  // Draw a distance, often near zero, half the space or the whole space
  function automatic longint draw_distance();
    case ($urandom_range(5))
      0: return longint'($urandom_range(3));
      1: return Half - 2 + longint'($urandom_range(4));
      2: return Space - 2 + longint'($urandom_range(1));
      default: return longint'($urandom) % Space;
    endcase
  endfunction

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Unwrapped counts and their PSNs
  always_comb begin
    first_psn = wrap(first_count);
    second_psn = wrap(first_count + step);
    later_psn = wrap(first_count + offset);
    count_psn = wrap(count);
    size_psn = wrap(size);
    if (step == 0) begin
      class_expected = rcz_pkg::PSN_EXPECTED;
    end else if (step < 0) begin
      class_expected = rcz_pkg::PSN_DUPLICATE;
    end else begin
      class_expected = rcz_pkg::PSN_AHEAD;
    end
  end

  // Modular arithmetic holds everywhere
  add_a :
  assert property (@(posedge clk) disable iff (!run)
    rcz_pkg::psn_add(first_psn, count_psn) == wrap(first_count + count));
  diff_a :
  assert property (@(posedge clk) disable iff (!run)
    rcz_pkg::psn_diff(second_psn, first_psn) == wrap(step));
  window_a :
  assert property (@(posedge clk) disable iff (!run)
    rcz_pkg::psn_in_window(later_psn, first_psn, size_psn) == (offset < size));

  // Order holds for counts less than half the space apart
  lt_a :
  assert property (@(posedge clk) disable iff (!run)
    (step > -Half && step < Half) |->
      rcz_pkg::psn_lt(first_psn, second_psn) == (step > 0)
      && rcz_pkg::psn_lt(second_psn, first_psn) == (step < 0));
  le_a :
  assert property (@(posedge clk) disable iff (!run)
    (step > -Half && step < Half) |->
      rcz_pkg::psn_le(first_psn, second_psn) == (step >= 0)
      && rcz_pkg::psn_le(second_psn, first_psn) == (step <= 0));
  classify_a :
  assert property (@(posedge clk) disable iff (!run)
    (step > -Half && step < Half) |->
      rcz_pkg::psn_classify(second_psn, first_psn) == class_expected);

  // Wrap and both halves are reached
  wrap_c : cover property (@(posedge clk) run && (first_psn > second_psn) && step > 0);
  behind_c : cover property (@(posedge clk) run && step < 0 && step > -Half);

  // Drive random counts
  initial begin
    run = 1'b0;
    checks = 0;
    first_count = 0;
    step = 0;
    offset = 0;
    count = 0;
    size = 0;
    repeat (2) @(negedge clk);
    run = 1'b1;
    $display("psn_cmp: %0d random cases at PSN width %0d", Cycles, rcz_pkg::PSN_W);
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      first_count = longint'($urandom) % (4 * Space);
      step = draw_distance();
      if ($urandom_range(1) == 1) begin
        step = -step;
      end
      offset = draw_distance();
      size = draw_distance();
      count = draw_distance();
      checks++;
      if (cycle % 50000 == 0) begin
        $display("psn_cmp: %0d cases driven", cycle);
      end
    end
    @(negedge clk);
    run = 1'b0;
    $display("psn_cmp: %0d cases checked", checks);
    $display("PASS");
    $finish;
  end

endmodule
