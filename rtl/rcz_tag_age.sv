// Age of tagged FIFO entries

module rcz_tag_age
  import rcz_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  tag_t                       arrival_next,
    input  logic [$clog2(DEPTH+1)-1:0] count,
    input  logic                       pop,
    output logic                       head_old
);

  localparam int CountWidth = $clog2(DEPTH + 1);

  logic                  tick_bit_q;
  logic                  tick;
  logic [CountWidth-1:0] seen_q;
  logic [CountWidth-1:0] old_q;
  logic [CountWidth-1:0] seen_left;
  logic [CountWidth-1:0] old_left;

  // Tick each time arrival_next crosses a multiple of TAG_SPAN
  assign tick = arrival_next[TAG_TICK_BIT] != tick_bit_q;

  // Entries leave from the head in push order, so those that have seen one tick and those that
  // have seen two each form a run from the head. An entry that has seen two ticks was pushed
  // more than TAG_SPAN arrivals ago, so its tag has drained whatever its number now names.
  assign seen_left = (pop && seen_q != '0) ? seen_q - 1'b1 : seen_q;
  assign old_left = (pop && old_q != '0) ? old_q - 1'b1 : old_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_bit_q <= 1'b0;
      seen_q <= '0;
      old_q <= '0;
    end else begin
      tick_bit_q <= arrival_next[TAG_TICK_BIT];
      if (tick) begin
        seen_q <= count - CountWidth'(pop);
        old_q  <= seen_left;
      end else begin
        seen_q <= seen_left;
        old_q  <= old_left;
      end
    end
  end

  assign head_old = old_q != '0;

endmodule
