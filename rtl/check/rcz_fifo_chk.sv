// FIFO checker

module rcz_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    // verilator lint_off SYNCASYNCNET
    // The design resets asynchronously on rst_n and the properties only use it to disable.
    input logic                       rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic                       push_valid,
    input logic                       push_ready,
    input logic [          WIDTH-1:0] push_data,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [          WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int CountWidth = $clog2(DEPTH + 1);

  logic push_fire;
  logic pop_fire;
  logic [WIDTH-1:0] expected[$];
  logic [WIDTH-1:0] expected_head;
  int expected_size;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  // Occupancy
  count_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(DEPTH));
  count_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 count == $past(
      count
  ) + CountWidth'($past(
      push_fire
  )) - CountWidth'($past(
      pop_fire
  )));
  push_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (count != CountWidth'(DEPTH)));
  pop_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (count != '0));

  // Head word holds until taken
  pop_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_data
  ));

  // Known control outputs
  known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push_ready, pop_valid, count}));

  // Data order against a queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop_fire && expected.size() != 0) begin
        void'(expected.pop_front());
      end
      if (push_fire) begin
        expected.push_back(push_data);
      end
    end
  end

  always_comb begin
    expected_size = expected.size();
    expected_head = (expected_size != 0) ? expected[0] : '0;
  end

  order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid |-> expected_size != 0 && pop_data == expected_head);

endmodule
